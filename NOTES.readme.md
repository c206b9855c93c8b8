# README notes of the split-lock lockstep work (for the README merge)

## Feature line (replaces the split-lock feature line from "Every output is compared" on)

- ... Every output is compared in ten groups (AXI AW, W, AR, response readies, snoop CR, CD,
  AC ready, DMI response and ready: valid-qualified whole structs in registered compare trees;
  uncorrected, fatal and safe-state levels in the reference domain); the corrected outputs of
  the two copies are combined into the port (one four-phase episode per corrected event) and
  the status port `ls_status_o` records which copy corrected (`corr_a`, `corr_b`,
  `corr_both`): a fault that ECC corrects in one copy without moving its outputs is no
  mismatch. A mismatch sets a sticky error and a record on `ls_status_o` and raises
  `fault_fatal_o` and `safe_state_req_o` of port set A through the common-cell synchronizer; a
  strap change outside reset is fatal; a one-shot self-test input makes every group differ
  (`lockstep.*`: programs in lock mode on both configurations with both cores compared with
  Spike, a register-file check-bit flip in the checker masked by ECC without a mismatch,
  data-bit flips reaching the fatal output within the bound, errors injected in both copies
  without a mismatch, the self-test, the isolation of port set A at the grant, the DMI groups
  under a debugger in lock mode, the mode change, reset under traffic, split mode with two
  programs on both configurations).
- Integer register-file ECC: a single-bit error in a check bit (the data as read is right) is
  reported and scrubbed without a refetch; a data-bit error refetches as before.

## Figures (replace the Lockstep figures paragraph)

Lockstep (`lockstep.*`): a check bit of the checker's register file flipped (`flip_chk`,
Management): corrected by the checker alone, no lockstep error, the port's corrected output
raised, `corr_b` in the record, both commit logs equal to Spike's (3,000 instructions). A data
bit flipped (`flip_rf1`): the checker's refetch moves its bus requests, first differing output
in the AR group 143 core cycles after the flip, fatal output and safe-state request 14 core
cycles later (bound 22); two bits (`flip_rf2`): 25 core cycles after the first differing fault
level (bound 28); a ROB flag (`flip_rob`): 14 (bound 22); 13 core cycles after the self-test
injection or a strap change; isolation (`iso`): port set A's valids low for 4,000 cycles after
the grant. In lock mode both cores' commit logs equal Spike's (`kernel_sv39`: 58,525 compared
cycles; Application 44,958). Application (`lockstep.app.*`): `flip_chk` as in Management; a data
bit flipped at cycle 3000 (`flip_rf1`) is seen only by a squashed read: record, no refetch, no
lockstep error, both logs equal to Spike's; `flip_rf2` 25 core cycles after the first
differing fault level (bound 28); `flip_rob` 15 (bound 22); self-test 13. DMI in lock mode
(`lockstep.mgmt.dbg_halt`): 3 halts, 2,961 DMI requests compared, 201 register values equal
to Spike's.

Post-synthesis timing of the split-lock top with its cores as register stubs
(`make -f syn/syn.mk synth-lockstep CFG=mgmt` and `CFG=app`, slow corner, 2.5 ns, before
placement, the same netlist in both configurations): 7,063 cells without the cores, WNS
+186.0 ps (the mode gating of port set B's reference-domain outputs, a crossing bound), no
failing end point; between the top's own core-domain registers (delay lines, compare trees,
record) +2106.9 ps; to the record port +1831.6 ps.

`make elab` now also elaborates `elm_lockstep_mgmt` (Yosys, `syn/elab.tcl` with `ELAB_TOP`): passed,
66 s of user CPU time, 1.5 GB (6.8 minutes of wall time on the loaded machine). The whole
`make elab` with it: 366 s of user CPU time, 21 minutes of wall time on the loaded machine.

## Known-issues lines (replace the Lockstep line)

- Lockstep (doc/lockstep.rst): the two-core tops are timed with their cores as register stubs
  (`make -f syn/syn.mk synth-lockstep`); two flat cores were not synthesized and no floorplan
  was made. `elm_lockstep_app` is not in `make elab`: its Yosys elaboration was stopped after
  26 minutes of wall time on the loaded machine (8.3 minutes of CPU time, 3.0 GB, still in its
  check pass), not a few minutes (`ELAB_LS_CONFIGS` in the Makefile).
- Lockstep, corrected faults of one copy: only a correction that leaves the copy's timing
  alone is masked (integer register file: a check-bit error, or any single-bit error seen only
  by a squashed uop; tests `lockstep.*.flip_chk`, `lockstep.app.flip_rf1`). A correction that
  refetches, refills or walks again (integer register-file data bit read by a live uop, FP
  register file including its check bits, I-cache, D-cache tag parity and clean-line double
  errors, TLB and walk cache) moves that copy's bus requests and is a lockstep fatal
  (`lockstep.mgmt.flip_rf1`); the D-cache's single data error at a load (corrected in line,
  scrubbed in the background) is not analysed to the cycle. Software that reads its safety
  records after a one-copy correction diverges (the records differ by copy).
- Lockstep: a fault level raised in the reference cycle of its acknowledge may be coalesced in
  one copy only (the checker's reference domain sees the event 0 or 1 edges later but its
  acknowledge always one edge later): a false lockstep fatal for the uncorrected, fatal and
  safe-state levels, never a missed one (not provoked by a test); comparing the cores'
  core-domain fault-class counts instead would remove it (needs a new elm_core output).
- Lockstep: state without a reset value (CSRs such as `sscratch`, `stvec`) differs between
  the copies after power-up; a read of it before its first write, by software or the debugger,
  is a lockstep mismatch (found by the DMI test on `rand_2` and `dbg_regs`; the test program
  `ls_dbg_csrs` writes that state first).
- Lockstep: the isolation at the grant drops port set A's valids, possibly before their
  handshake (an AXI rule broken; `lockstep.mgmt.iso` does not apply the memory model's
  protocol check after the grant, and core A, which takes the grant too, raised a valid in only
  2 of the 4,000 checked cycles). After a core's own fatal the two copies may step apart in the
  safe-state sequence (not tested). Port set A's interrupt lines pass two more flops than in the
  single-core top. In the fault tests the bench turns the assertions off at the first differing
  output (Verilator applies `$assertoff` to the whole model).
- Lockstep and register-file ECC: the `lockstep.app.*` lines ran on a model built before the
  last register-file fix (a check-bit error no longer holds back a CSR write; found by
  `safety.mgmt.ecc_race`, which failed with the first version: an `mepc` write was lost) and
  were not rerun on the final RTL; every `lockstep.mgmt.*` line passed on the final RTL. On the fixed RTL `safety.mgmt.rf_ecc`, `rf_inj_spike`, `ecc_race` and `fprf_ecc` passed. The Application single-core safety tests (`safety.app.rf_ecc`,
  `safety.app.rf_inj_spike`, `safety.app.ecc_race`) were not run on the change. The
  Application lockstep model was built before the bench's last changes (the transport model's
  reset, the DMI handshake count, two message texts), none of which the `lockstep.app.*`
  lines use.
- Debug Module: `req_ready` of the DMI is high while the Debug Module is in reset, so a
  request taken then is lost (the lockstep bench starts the transport model on the top's
  synchronized reset to avoid it); not changed.
