# README notes of this branch (debug run control closure)

What the README should gain or change; every figure names the test or make target that
measured it.

## Features (lines to add or change)

- Debug run control: a fed instruction that the commit unit must refetch (a corrected
  register-file error of its source) is flushed with the feed address and reported to the
  Debug Module (`refeed` of `elm_dbg_rsp_t`), which feeds it again; an array error taken in
  debug mode keeps its error record (`mgmt.dbg_ecc`).
- Sdtrig `tcontrol` (mte, mpte; trap entry into M saves mte in mpte and clears it, MRET
  restores it; action-0 triggers do not fire in M-mode while mte is 0) behind the new
  configuration field `Cfg.Tcontrol`, off in the Application and Management configurations
  (the reference model has no tcontrol and uses the mstatus.MIE rule, which every trigger
  test compares with), on in the test configuration `mgmt_tc` (tb_elm_core CfgSel 3,
  `make -f dv/tests/tests.mk dv-build-mgmt_tc`): `mgmt_tc.dbg_tcontrol`, self-checking from
  the specification.
- Tests: `app.dbg_halt_walk`, `mgmt.dbg_halt_walk` (12 halts of an S-mode loop that walks on
  every access; the testbench's `elm_dbg_probe` counts halt requests that met a busy walker,
  `COVER dbg_halt_walk`, required non-zero; registers compared with Spike at each halt),
  `mgmt_tc.dbg_tcontrol`; `dm.unit` now also refeeds one in eight fed instructions.
- The CSR file's trap setup and handling CSRs (mtvec, stvec, mscratch, sscratch, mepc, sepc,
  mcause, scause, mtval, stval) are a module of their own, `elm_trap_csrs` (no behaviour
  change); `elm_csr_file` is 649 lines (519 without comments and blank lines).

- Configuration table: a row "Sdtrig tcontrol (`Cfg.Tcontrol`) | no | no" under the
  Sdtrig triggers row.

## Known issues: lines to remove

- "The Debug Module's `core_unavail_i` is the core reset (`!rst_core_n` in `elm_core`) ...
  not made (untested cycle change for the debug tests)": fixed. `core_unavail_i` is now
  `dm_core_unavail_q`, a register of `elm_core` on `clk_i`, set asynchronously by the core
  reset and cleared at the first clock edge after its release (doc/debug.rst, Clocks and
  resets): the core reset net reaches reset pins only. The stitched Management timing was not
  measured again on this branch.
- "Debug, `test:mgmt.dbg_ecc`: ...": fixed (the refeed above); `mgmt.dbg_ecc` passes and
  checks the error record written while the hart is halted.
- In the "Debug (doc/debug.rst): ..." line: drop "tcontrol" from the list of what is not
  built (it is built behind `Cfg.Tcontrol`, off in both shipped configurations: see the line
  below) and drop "no test observes a halt request meeting a page walk in flight ..." (now
  `dbg_halt_walk`).

## Known issues: lines to change or add

- Replace the `test:app.dbg_ecc` line's tail: with the refeed the abstract commands of
  `app.dbg_ecc` end and every value read back is the one written, and the test now fails at
  "no integer register-file error record after the injection": the Application register
  file scrubs the injected error through an idle read port with no record (the existing
  reason of this line, owned by the execution unit), so the record check finds none.
- Debug, by decision: `tcontrol` is built behind `Cfg.Tcontrol`, off in the Application and
  Management configurations, because the reference model has no tcontrol (0x7A5 is an illegal
  instruction there) and applies the mstatus.MIE rule (checked with a small program on the
  installed Spike); with tcontrol on, mte resets to 0 and no action-0 trigger would fire in
  M-mode until software sets it, so every M-mode case of the trigger tests compared with
  Spike would differ. The test configuration `mgmt_tc` has it (`mgmt_tc.dbg_tcontrol`).
- Testbench, `mgmt_tc.dbg_tcontrol` runs at `--seed 2`: at seed 1 its model stops at the
  first clock edge on an assertion of the D-cache load pipe (`a_par_way_onehot`) before any
  reset reached it. The core reset synchronizer's input is gated by two Debug Module
  registers (ndmreset, hartreset) behind the Debug Module's own reset synchronizer; with
  Verilator's random initial values the synchronizer flops can start with their reset input
  already low and so see no falling edge, and the core's flops and assertions are then
  enabled with random state until the first clock edge applies the reset (silicon's
  level-sensitive resets do not have this). Any configuration may meet it at another seed
  or hierarchy: the Management model with the same program at seed 2 stops at the first
  reference-clock edge on `elm_safety_ref` `a_pend_low` in the same way. A testbench reset
  that needs no edge (or assertions disabled until the first clock edge after reset) is not
  built.
- `make test` gains a model build (`@build.mgmt_tc`, 532 s wall, 237 s CPU on the loaded
  machine) for the one tcontrol test.

## Figures (doc/debug.rst, Timing), Management, slow corner, 2.5 ns, after repair_design

- `make -f syn/syn.mk synth TOP=elm_commit CFG=mgmt NUM_CORES=1 SYN_BUILD=<folder>`: 24,815
  cells, 3,221.8 um2, WNS +646.2 ps (`csr_rd_req_i` to `safety_csr_wr_o`, 18 levels, input
  to output), register to register +1347.1 ps, no failing endpoint (167 s user time).
- `make -f syn/syn.mk synth TOP=elm_dm CFG=mgmt NUM_CORES=1 SYN_BUILD=<folder>`: 2,208 cells,
  279.3 um2, WNS +1548.9 ps (`dmi_req_i` to `data_q`, input to register), register to
  register +1955.4 ps, no failing endpoint (26 s user time).
- The halt-meets-walk cover (`COVER dbg_halt_walk`): 4 of 12 halt requests in
  `app.dbg_halt_walk`, 7 of 12 in `mgmt.dbg_halt_walk`.

## What was run

`python3 dv/suite/run_suite.py --select 'dbg|trig|icount|lockstep\.mgmt\.dbg|^(app|mgmt)\.(rand_1|csr_[a-z_]*|isa_[a-z_]*|irq_[a-z_]*|kernel_sv39|vm_basic|priv_su|trap_priv)$|^dm\.unit' --jobs 2`
on the final tree: 102 passed, 1 known failure (`app.dbg_ecc`, above); `make lint` and
`make elab` pass. Not run: the rest of the suite, the lockstep Application tests, the
mutation, coverage and formal targets, the stitched core timing.
