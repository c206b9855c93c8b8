# README changes from the debug branch (load/store and icount triggers)

## Feature lines (replace the "Sdtrig execute triggers" line)

- Sdtrig triggers (Application 4, Management 2; doc/debug.rst): tselect, tdata1 (mcontrol6
  and icount), tdata2, tdata3, tinfo. mcontrol6 execute, load and store address triggers:
  equal, NAPOT, greater-or-equal and less-than, chaining, M/S/U enables, hit bit, action 0
  (breakpoint, cause 3, tval the pc or the access's address) and action 1 (debug entry,
  cause 2); execute triggers matched on the pc at the ROB head, load and store triggers in
  M1 of the LSU's address pipes (`elm_lsu_trig`, the trigger state on a new registered LSU
  port): an access matches when any of its bytes does, before translation (no DTLB lookup,
  cache, queue or bus access), once per access (misaligned split accesses, AMOs, device
  accesses); icount triggers count retired, trapping and debug-entering instructions of the
  enabled modes and fire before the next one (breakpoint with tval 0 or debug entry); an
  action-0 trigger does not match or count in M-mode with mstatus.MIE clear, nor in S-mode
  with sstatus.SIE clear while medeleg delegates breakpoints (as on Spike). Tests, both
  configurations, compared with Spike on every retired instruction: `dbg_trig` (execute),
  `dbg_trig_ls` (loads, stores, NAPOT, chained GE/LT, any-byte matches, split accesses,
  AMOs, LR/SC, device region, the MIE rule, S and U mode, the S-mode rule with
  delegation), `dbg_icount` (M, S, U, an ECALL counted, pending across a mode change, the
  MIE rule), `rand_trig_<seed>` (random programs
  from `gen_random_test.py` with execute, load, store and chained triggers armed, action 0),
  `dbg_trigger_ls` (load and store triggers with action 1 through the Debug Module, the
  registers read at each halt compared with Spike's state).
- Debug halts: `dbg_devld` (halts with a device load outstanding: debug entry waits for it,
  a halt latency of at least 100 cycles checked in the log), `dbg_halt_vm` (halts of a random
  S/U-mode program under Sv39), `dbg_wdog` (40000 cycles halted with a watchdog limit of
  500 reference cycles: no fault), `dbg_ecc` (an integer register-file error injected and
  taken by fed instructions in debug mode; fails, known issue below).

## Known-issues lines (replace the two "Debug" lines)

- Debug (doc/debug.rst): data-value, size and mask matches, trigger types 2, 4 and 5 and
  tcontrol are not built (the M-mode re-entry rule is the mstatus.MIE one, as on Spike); an
  execute trigger compares the pc only, not every byte of the instruction (load and store
  triggers match any byte of the access, as Spike does); no program buffer (postexec and
  autoexecprogbuf not supported), no quick access, no system bus access, Access Memory with
  aamvirtual 1 not supported; dcsr.stoptime reads 0 (time comes from outside the block); no
  test observes a halt request meeting a page walk in flight (`dbg_halt_vm` halts a program
  under Sv39, but no probe shows that a walk was in flight; the entry waits for the walk by
  design).
- Debug, `test:app.dbg_ecc` and `test:mgmt.dbg_ecc`: an integer register-file error taken
  by an instruction the Debug Module feeds hangs the abstract command ("abstract command did
  not end"): the corrected single-bit error refetches its reader, but in debug mode fetch is
  held and the Debug Module waits for the retirement of the instruction it fed, which is
  never fed again (read from elm_trap_ctrl: a refetch at the head in debug mode neither
  retires nor reports done or an exception to the Debug Module). The fix (the commit unit reports the refetch of a fed instruction and the
  Debug Module feeds it again) is not built, so the error record of an array error taken in
  debug mode is not checked by a passing test.
- Debug differences from Spike, by reasoning (no test shows them): hit0 of a load or store
  trigger is set only when its chain fires (Spike also sets it on a member whose later chain
  members did not match); SC looks for store triggers whether or not it holds a reservation
  (Spike only when it stores); an instruction that writes mstatus.MIE is counted by an
  action-0 icount trigger in M-mode with the new MIE value (Spike uses the old one); with two
  icount triggers firing at once, or pending with a non-zero count, the order of count and
  fire follows the specification's text, not checked against Spike.
- Debug weaknesses: execute triggers are matched on the pc at the ROB head and abstract
  commands run as instructions fed in front of decode (the chapter gives the reasons); while
  an execute trigger or an icount trigger is armed for the current mode, retirement is one
  instruction per cycle; a halt request waits for an instruction at the ROB head, so with
  fetch stalled forever (a bus that never answers) the hart never halts; a load or store
  trigger keeps the DTLB lookup of its access off through a combinational M1 term (the
  match result gates the lookup request in the same cycle; the LSU meets 2.5 ns with it,
  Timing below).

## Figures (physical results; doc/debug.rst, Timing)

- `make -f syn/syn.mk synth TOP=elm_lsu CFG=mgmt NUM_CORES=1`: 88,618 cells, 11,147.8 um2,
  worst slack +296.4 ps, register to register +696.5 ps after repair_design, no failing
  endpoint (taken before the S-mode rule of action 0 was added to the trigger match).
- `make -f syn/syn.mk synth TOP=elm_commit CFG=mgmt NUM_CORES=1`: 24,741 cells, 3,216.8 um2,
  worst slack +660.0 ps, register to register +1333.9 ps after repair_design, no failing
  endpoint.
- Application versions of both and a stitched core with them were not run.

## Checks run on the final tree of the branch

- `make lint` and `make elab` (both configurations: ELAB PASS) passed.
- `run_suite.py --select` of every debug and trigger test of this branch and the existing
  `dbg_*` lines, `rand_1`-`rand_3`, `isa_ldst`, `isa_amo`, `isa_misaligned_cross`,
  `vm_basic`, `csr_trap`, `trap_priv`, Application and Management: all pass but
  `app.dbg_ecc` and `mgmt.dbg_ecc` (known issue above). The LSU unit testbench (the new
  trigger port tied off): `lsu.app` passed on the final tree, `lsu.mgmt` on the tree before
  the S-mode rule.
