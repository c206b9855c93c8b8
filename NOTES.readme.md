# README notes from the timing work (for the integrator to merge)

## Feature and design lines

- CSR access registered in both directions (`elm_exu_csr`, `elm_csr_file`): the read request
  leaves from the CSR uop's I1 packet, the CSR file registers the read data and the illegal
  flag (the uop takes them in E1, as before), and the write request is registered at the end
  of E1 and performed in the next cycle; no path runs from `elm_exu` through the CSR file back
  into `elm_exu` in one cycle. No latency changes (same completion cycle).
- EXU: the load bypass select of the address pipes' base and of the store data (M0) is
  registered in I1 from the load wakeups, as for E1, so that `ld_wb_i`'s valid and tag no
  longer gate the base into the LSU's address add. `elm_exu` is split into `elm_exu_bypass`
  (E1 operand bypass), `elm_exu_csr` (CSR access) and `elm_exu_mem` (M0 of the address pipes
  and store data); `elm_exu.sv` is 598 lines.
- SDC: every synchronizer's first-to-second stage path is bounded to 500 ps (resolution time);
  the DMI ports are core-domain ports with the 500 ps budget (reason in doc/physical.rst).

## Figures

- `app.perf_daxpy`: 1866 cycles (1024 elements, 1.82 cycles per element) on this branch and on
  the release commit `b788015` alike (the README's 1863 is from an earlier commit);
  `app.perf_load_use` 6191, `app.perf_sort_hash` 59685 cycles, unchanged by these changes.
- Post-synthesis timing, commit `b788015` (`make -f syn/syn.mk synth-units CFG=mgmt SYN_JOBS=3
  NUM_CORES=1`, doc/physical.rst "Units and stitched timing of commit b788015"), Management
  units that finished: `elm_lsu` +336.4 ps after `repair_design` (85,864 cells, `br_update_i`
  to `complete_o`, 34 levels); as synthesized `elm_exu` +20.8 ps (109,163 cells,
  `fp_int_raddr_i` to `fp_int_check_o`, 31 levels, input to output) and `elm_dcache`
  +181.1 ps (114,610 cells). This branch's `elm_exu` (Management, CSR and M0 changes, `make -f
  syn/syn.mk synth TOP=elm_exu CFG=mgmt`): +154.5 ps after `repair_design` (110,217 cells,
  the same worst path). `elm_commit` (Management) after the CSR change
  (`make -f syn/syn.mk synth TOP=elm_commit CFG=mgmt`): +635.8 ps, `csr_rsp_o` from a
  register.
- Stitched timing, Management, partial (`make -f syn/syn.mk stitch-core CFG=mgmt
  STITCH_STUB_UNITS="<13 units>"`, `elm_exu`, `elm_dcache` and `elm_lsu` real, commit
  `b788015`): as synthesized WNS -39,149.5 ps at 6 end points, all in the glue (the
  unbuffered core reset into the Debug Module's registers); no path between units fails, the
  worst crossing `elm_exu` > `elm_lsu` > `elm_exu` > `elm_lsu` +196.7 ps at 47 levels (the
  load write-back into the M0 base bypass, removed by the M0 change), the load write-back
  into the E1 bypass +615.0 ps (it failed by 142.8 ps in the previous stitch), the load
  pipe's M2 across `elm_lsu` and `elm_dcache` +943.6 ps. After `repair_design`: WNS -8,173.1 ps, TNS -47,623.6 ps,
  the same 6 end points in the glue (before placement the repair only resizes), every
  crossing pair unchanged. A second run with `elm_fp_exu` real as well: no path between
  units fails; the FP side's read of the integer file (`elm_fp_exu` > `elm_exu` >
  `elm_fp_exu`) +720.4 ps at 37 levels, the load result into the FP side +532.3 ps.

## Known-issues lines (replace the README's timing lines that describe the previous runs)

- Timing across units has no whole-core figure for either configuration: of the synthesis of
  commit `b788015` (both `synth-units` runs started at the session's start, on a machine at
  load average 40 to 50, where every unit's Yosys ran twice, see the next line), three
  Management units (`elm_exu`, `elm_dcache`, `elm_lsu`) and no Application unit had netlists
  when the stitches were due. Management stitch with the other 13 as register stubs:
  figures above (doc/physical.rst); Application: no unit had a netlist at 19:40 UTC, so its stitch ran
  with all 16 units as stubs (`STITCH_STUB_UNITS`, `STITCH_REPAIR=0`): WNS +440.6 ps, only
  the glue and the ports timed, no figure of the core. Paths not timed across
  real units: the FP result loop and the FP kill (`elm_fpu`, `elm_fp_exu`), the mispredict
  redirect and commit flush into the I-cache RAM addresses (`elm_frontend`, `elm_icache`),
  the commit and PMP flush into the MMU, the CSR round trip (`elm_commit` a stub), and every
  path of the Application configuration.
- `synth-units` with `SYN_JOBS` above one ran Yosys twice per unit (the OpenROAD flow's rule
  for `1_2_yosys.v` and `1_2_yosys.sdc` has two targets and one recipe, which the parallel
  make ran once per target); `syn/syn.mk` now runs the flow's make with `-j1` (checked on
  `elm_decode`: one run). The runs of `b788015` were made before this fix.
- The CSR and M0 bypass changes were made after `b788015`: simulated (suite lines of both
  configurations, kernels' cycles unchanged) and synthesized as units (`elm_commit` and
  `elm_exu`, Management, both meet 2.5 ns); they have no stitched figure.
- `elm_exu`'s read port of the integer register file for the FP side (`fp_int_raddr_i` to
  `fp_int_check_o`: the 48-entry read select and the SECDED check of the read) is the unit's
  worst path, +20.8 ps as synthesized (Management, input to output, 31 levels); in the core
  it runs from `elm_fp_exu` through `elm_exu` back into `elm_fp_exu` and was timed only with
  `elm_fp_exu` as a stub (+626.2 ps from the stub's register). Not changed (the FP side's
  interface timing would change).
- The port write-back buses' valid, which includes the kill by the flush and the branch
  resolution, selects the E1 bypass into the multiplier's first stage (`elm_exu`: `flush_i`
  to `u_mul.e2_pp_q` +173.6 ps in the unit with the 500 ps input budget, `br_update_o` to
  `u_mul.e2_pp_q` +507.3 ps register to register, 40 levels). The bypass needs no kill (a
  killed producer's consumer is killed by the same resolution or flush); taking it off needs
  an unkilled valid out of `elm_exu_wb`, which was not changed.
- The Debug Module's `core_unavail_i` is the core reset (`!rst_core_n` in `elm_core`), so the
  reset synchronizer's output net, unbuffered before placement and loaded by every reset pin
  of the core, is a data path into six Debug Module registers: the only failing end points of
  the partial Management stitch (-8,173.1 ps after `repair_design`). A register of its own
  for the status would take it off the reset net; not made (untested cycle change for the
  debug tests).
- Hold (the fast corner) is not timed by `stitch-core`; the stitched figures are setup at the
  slow corner only.
- Layouts of commit `b788015` (`make -f syn/syn.mk pnr-unit-<unit> NUM_CORES=2`, smallest
  Management units first, read by `make -f syn/syn.mk pnr-report`): none finished. `elm_biu`
  ended by a termination signal right after synthesis (not retried); `elm_fp_issue` was in
  global routing at 19:55 UTC (clock tree synthesis took 90 minutes of wall time for 109 s of
  CPU); `elm_commit`, `elm_safety`, `elm_rob`, `elm_rename` not started. The only layout
  figure is the previous release's `elm_decode` (doc/physical.rst).
- The README's DAXPY figure (1863 cycles) is older than `b788015`: `app.perf_daxpy` gives
  1866 cycles (1.82 cycles per element) on `b788015` and on this branch.
- `dv/mutants/mutants.tsv`: the rows for `rtl/exu/elm_exu.sv` and `rtl/commit/elm_csr_file.sv`
  (M03, M06, M11, M14, M17, M21, M22, M23, M24, M27, M28, M30, M61) and `rtl/mmu/elm_mmu.sv`
  (M51) name lines that no longer hold their old text (already so before this work; the EXU
  split moves more lines); the run refuses such a mutant.

## README paragraph "Post-synthesis timing" (replace its last sentences)

Management units of commit `b788015` (`make -f syn/syn.mk synth-units CFG=mgmt`; three of 16
finished in this session, doc/physical.rst): `elm_lsu` +336.4 ps after `repair_design`,
`elm_exu` +20.8 ps and `elm_dcache` +181.1 ps as synthesized. The Application figures above
are of earlier commits (no Application unit of `b788015` finished). Timing across units:
`make -f syn/syn.mk stitch-core CFG=<cfg>`, partial runs only (known issues).

## Replace the README's known-issues line on the Gray-coded counts with

- The fault-class counts cross bit by bit in Gray code: `syn/elm_core.sdc` bounds every
  crossing path by `set_max_delay -ignore_clock_latency 2500` (one core period; OpenSTA has
  no bus-skew constraint). Checked on a synthesized `elm_safety` (Management, `make -f
  syn/syn.mk synth TOP=elm_safety CFG=mgmt`): the nine bits reach their first stages 97 to
  116 ps after the core edge (19 ps of skew, +2344.2 ps against the bound), every
  synchronizer's first-to-second stage path 93.5 ps against its 500 ps bound; not checked on
  a stitched core or after placement.

## Replace the README's timing known-issues lines (the Management stitch of the previous
## release's first commit, "Timing closure of this release is not measured", the Application
## `elm_dcache` line and the previous release's Application stitch) with the lines above.
