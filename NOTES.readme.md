# README notes of this branch (speculative FP load wakeup, FP-to-integer write rate)

## Feature lines (Issue and FPU bullets)

- Issue bullet: "speculative wakeup behind integer loads with replay on a miss" becomes
  "speculative wakeup behind integer and FP loads with replay on a miss (FP queue entries,
  the memory queue's FP store data and the rename FP busy table included)".
- FPU bullet, add: "FP loads wake their consumers speculatively in M0 as integer loads do
  (FP load to consumer select 3 cycles, the load data bypassed into EX by a select registered
  in I1); FP-to-integer results written one per cycle through the multiplier/divider port's
  write slot (consecutive grants, eight-entry buffer)".

## Measured results (figures of this branch, the tests named)

- Table row "DAXPY, double, L1-resident, unrolled 4": measured becomes "1.81 (1852 cycles,
  1024 elements)" (`app.perf_daxpy`; 1866 cycles on this branch's parent with the same model
  build flow).
- Management sentence under the table: "DAXPY 5.57 cycles per element" becomes "DAXPY 4.84
  cycles per element" (`mgmt.perf_daxpy`, 4956 cycles).
- Other figures, add: "FP load to first consumer, select to select: 3 cycles for all 1096
  first consumers of `app.perf_fp_load_use` (`PERF fp_load_use: n 1096 min 3 avg 3.00 max 3`;
  Management avg 3.03, max 4); a chase through FLD and FMV.X.D takes 10.05 cycles per step
  (13.05 before). FP-to-integer results: 1.02 cycles per result over 2048 independent uops
  (`app.perf_fp_to_int`, 2082 cycles; 2.02 before), 1.46 in Management (`mgmt.perf_fp_to_int`,
  its one integer port shares the slot with the loop's integer uops)."
- Unchanged by this branch (re-measured): `app.perf_load_use` 6191 cycles (3.02),
  `app.perf_sort_hash` 59685 cycles (IPC 1.156), `app.perf_stream_mem30` 6461 cycles
  (10.14 B/cycle).
- Physical figures: `elm_fp_issue` (Application, `make -f syn/syn.mk synth TOP=elm_fp_issue
  CFG=app NUM_CORES=1`): 50,117 cells, 7,193.5 um2, WNS +1025.4 ps after `repair_design`
  (TNS 0), worst path `ld_wakeup_i` to `fp_cancel_o` (10 levels, input to output).
  `make -f syn/syn.mk synth TOP=elm_issue CFG=app NUM_CORES=1` was started after it and had
  not finished by the end of this work: no figure for `elm_issue`.

## Known issues

- Delete the line "FP loads wake their consumers when the data is written, not speculatively
  (about 2 cycles more FP load-to-use); FP-to-integer results retire at most one every two
  cycles (shared write slot): ... neither was made." (both are built on this branch).
- Keep its last sentence as a line of its own: "Square root takes one bit per cycle and
  neither divide nor square root ends early."
- Add: "A run of FP-to-integer results takes the multiplier/divider port's write slot every
  cycle, holding off that port's single-cycle uops and new multiplies meanwhile (in
  Management, with one integer port, every single-cycle uop): `mgmt.perf_fp_to_int` reaches
  1.46 cycles per result, not 1."
- Add: "`elm_fp_exu` with the FP load bypass select and the load-cancel drop, and `elm_issue`
  with the FP store data's masks, have no synthesis figure of this change (only
  `elm_fp_issue` finished; the `elm_issue` run had not)."

## Tests added (dv/suite/tests.txt block "Speculative FP load wakeup and FP-to-integer write rate")

`app.perf_fp_load_use`, `mgmt.perf_fp_load_use`, `app.perf_fp_to_int`, `mgmt.perf_fp_to_int`,
`app.fp_load_replay`, `mgmt.fp_load_replay`, `app.fp_load_replay_lat40`; all pass. The
testbench's FP probe (`dv/tb/elm_fp_probe.sv`, bound into every core) prints
`PERF fp_load_use`, `PERF fp_to_int` and the cover points `fp_load_cancel`,
`fp_spec_replay`, `fp_flush_in_shadow` in every core test.
