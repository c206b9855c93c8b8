# README material from the `timing` branch

What the README should gain or change. Every figure names the target or test that measured it.

## Measured results (additions and changes)

- Load-to-use, DAXPY, sort-and-hash and FP load-to-use are unchanged by the changes of this
  branch, cycle for cycle (Application: the same PERF lines on the branch's base commit
  `d1034b0` and on its last commit; Management: the README's figures):
  `app.perf_load_use` mcycle 6191 (2563 instructions), `app.perf_fp_load_use` mcycle 5148,
  `PERF fp_load_use: n 1096 min 3 avg 3.00 max 3`, `app.perf_daxpy` mcycle 1852 (1.81 cycles
  per element), `app.perf_sort_hash` mcycle 57905, IPC 1.192. Management: `mgmt.perf_sort_hash`
  mcycle 76491, `mgmt.perf_fp_load_use` avg 3.03.

## Post-synthesis timing (additions)

Management units of this branch (`make -f syn/syn.mk synth TOP=<unit> CFG=mgmt NUM_CORES=1`,
slow corner, 2.5 ns, slack after `repair_design` from `sta_wc_rep_levels.rpt`, no failing end
point), RTL of commit `4501a41` (the wakeup and bypasses without the kill, the M0 select by
the injection valid, the mask helpers, the reported scrub); `elm_lsu` again with the wakeup
that does not wait for the row-crossing check (the branch's last commit):

| Unit | Slack | Cells | Worst path |
|---|---|---|---|
| `elm_lsu` | +460.1 ps | 87,664 | `br_update_i` to `complete_o`, input to register, 33 levels (+296.4 ps before) |
| `elm_lsu`, last commit | +345.1 ps | 87,478 | `br_update_i` to `complete_o`, 33 levels |
| `elm_exu` | +121.7 ps | 108,875 | `fp_int_raddr_i` to `fp_int_check_o`, input to output, 30 levels (+177.6 ps in `9fc27a4`) |
| `elm_issue` | +649.0 ps | 30,251 | `rob_head_i` to `cancel_o`, 18 levels |
| `elm_rename` | +950.8 ps | 30,878 | `dec_uop_i` to `dec_ready_o`, 15 levels |
| `elm_fp_issue` | +1127.6 ps | 19,189 | `br_update_i` to `fp_wakeup_o`, 8 levels |
| `elm_fp_exu` | +617.4 ps | 84,101 | `iss_uop_i` to `u_fp_rf.scrub_data_q`, 31 levels |

In `elm_exu` no path runs from `br_update_o` into the multiplier's first stage
(`u_mul.e2_pp_q`) any more, and `flush_i` to it has +1501.2 ps (+173.6 ps before); OpenROAD
`report_checks` on the repaired netlist of the unit.

Partial Management stitch of the same RTL (`make -f syn/syn.mk stitch-core CFG=mgmt
STITCH_STUB_UNITS="elm_decode elm_rob elm_commit elm_frontend elm_icache elm_biu elm_fpu
elm_dcache elm_mmu elm_safety"`: the six units above real, the others register stubs; after
`repair_design`): `elm_exu` > `elm_issue` -32.3 ps (54 levels; -148.6 ps in the whole stitch
of `9fc27a4`), `elm_exu` > `elm_fp_issue` -0.7 ps (-107.7 ps), `elm_commit` (stub) >
`elm_issue` +429.0 ps (+56.5 ps). The failing chain now starts at the base bypass of
`elm_exu` (write-back tag compare, `u_wb.wb_pdst_q`) and runs through the LSU's address add
and row-crossing check into the load wakeup, the issue cancel, rename's dispatch and the
queues' masks. With the wakeup that no longer waits for the address add and the row-crossing
check (the branch's last commit; `elm_lsu` of that commit, the other five units as above,
the same target): no failing pair between units; `elm_exu` > `elm_issue` +245.5 ps (45
levels, now `br_update_o` through the divider's write-slot request, the issue cancel and
rename's dispatch), `elm_exu` > `elm_fp_issue` +283.5 ps, `elm_exu` > `elm_lsu` +312.5 ps,
`elm_commit` (stub) > `elm_issue` +428.4 ps. The only failing end points of the partial
stitch are the nine of the reset net into the Debug Module (-3,765.2 ps, a known issue of
another change). Paths through the stubbed units are not timed whole, and the whole-core
stitch was not run on this branch.

## Known issues (changes)

- Replace the line on the two failing pairs between units of the Management stitch
  (`elm_exu` > `elm_issue` -148.6 ps, `elm_exu` > `elm_fp_issue` -107.7 ps, "not fixed"):
  the LSU's M0 load wakeup is no longer killed by the branch resolution or the flush of its
  cycle and no longer waits for the address add and the row-crossing check (a crossing
  load's first pass wakes and is cancelled in M2), `elm_exu`'s address-pipe M0 valid no
  longer carries that kill (the LSU kills its M0 access itself) and the LSU's M0 fields are
  selected by its registered injection valid (doc/lsu.rst, Kill and flush). In the partial
  stitch above no pair between the six real units fails (`elm_exu` > `elm_issue` +245.5 ps);
  the whole core was not stitched again on this branch, so its figure stays open.
- Replace the line on the port write-back buses' valid into the multiplier's first stage
  ("The bypass needs no kill ... was not changed"): `elm_exu_wb` now gives the bypasses
  (E1, M0 base and store data, the ECC bypass check) the bus without the kill (`byp_o`); the
  register-file write, the completion and `int_bus_o` keep it (doc/exu.rst, Kill and flush).
- Replace the line `test:app.dbg_ecc` (the silent scrub): the integer register file now
  scrubs only a read whose error is reported in the same cycle (a read of a uop whose flag
  counts, or the FP side's integer read, which `elm_exu` reports itself as corrected), so
  every scrub has an error record (doc/exu.rst, Register-file errors). `app.dbg_ecc` still
  fails, now for the debug reason of `test:mgmt.dbg_ecc` (keep the line, with this reason):
  traced in a copy with a display on `elm_exu`'s error report, scrub and ECC completion, the
  injected physical register 63 is read 56 times by the held address of an idle read port
  (port 2, rs1 of integer port 1), with no scrub and no report; the fed instruction then
  reads it on port 0 (rs1 of integer port 0): `err_o` reports a
  corrected error (syndrome 0x83) and the scrub is written in that cycle, and the ECC
  completion asks for a refetch of ROB entry 210 in the next cycle; the abstract command
  then never ends ("abstract command did not end"): the refetch at the ROB head in debug
  mode hangs as in `mgmt.dbg_ecc`, so the test never reads the record.
- Remove the line on the load-speculation mask helpers copied in eight modules: they are one
  pair of functions in `elm_pkg` (`elm_spec_age`, `elm_spec_hit`, over the widest mask),
  which the eight modules call through a width adapter each.
- New: the FP register file (`elm_fp_regfile`) still scrubs a single-bit error found by any
  checked read, also by a read port that no live FP uop uses, while `elm_fp_exu` reports
  only the errors of live uops: an FP register error can be corrected with no record
  (found by reading the RTL; no test shows it).
- New: two reads of the same bad integer register in consecutive cycles (before the scrub
  lands at the end of the cycle after the first read) both report, so a record's count
  counts detections, not faults; a held FP-side integer read address that reads a bad
  register gives a corrected record with no refetch.
