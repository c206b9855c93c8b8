# README material of the front-end branch (TAGE tables in RAM, front-end split, TAGE chase)

## Feature line (replaces the TAGE feature item)

- TAGE-class direction predictor, selected by `elm_cfg_t.BranchPredictor` (the
  `elm_core_app_tage` top; doc/tage.rst): bimodal base and four tagged components with
  geometric history lengths (5, 12, 27, 64) and a path history, 3-bit counters, useful bits
  with periodic graceful reset, allocation on a mispredict, alternate prediction for weak
  providers. Base table banked by parcel (flip-flops, read in F0); each tagged component one
  `elm_ram_1r1w` of 128 rows of eight entries with a one-entry write mask (two
  `fakeregfile_128x64` macros each in the ASAP7 view), read in F1 at a registered row. The
  provider, the counter read, the alternate prediction and the final direction travel with
  the branch (a prediction record written in F2 and copied at the checkpoint take): an update
  writes single entries through the write ports without a table read and takes no fetch cycle.
  Base direction in F1, the TAGE direction in F2, checked in F3; speculative history restored
  exactly on a mispredict, an F3 correction and a flush (`elm_tage` also takes a chased
  packet; the front end does not chase with TAGE, see the known issues). Unit testbench
  against a reference model written from the chapter (every prediction and every table entry
  compared after every update, chased packets included: `tage.unit`); the programs of the
  suite on the TAGE top (`app_tage.*`), compared with Spike where their `app.*` line is.
- Front end: `elm_frontend` split into `elm_fe_inflight` (request bookkeeping), `elm_fe_f3`
  (F2/F3 register, F3 scans) and `elm_fe_dir` (the configuration's direction predictor), no
  behaviour change: `app.perf_sort_hash` 57,905 cycles, `app.perf_mispredict` 46,337,
  `mgmt.perf_sort_hash` 76,491, as before.
- RAM wrapper: `elm_ram_1r1w` has an optional write mask (`MaskW` equal fields; the default
  and an unconnected `wmask_i` write the whole word; the macro view drives the macros' bit
  mask).

## Measured (TAGE; `app_tage.*` lines, window as in doc/tage.rst)

Replaces the TAGE table of the measured results (columns: the design before this change with
the tables banked by parcel in flip-flops; this design; for the record the same with the
restart chase switched on, not the design). `app_tage.<program>`, MPKI from `PERF
resume_buffer` mispredicts, IPC of the kernel window (perf programs) or the whole run:

| Program         | MPKI before | MPKI now | MPKI chase | IPC before | IPC now | IPC chase |
|-----------------|-------------|----------|------------|------------|---------|-----------|
| perf_sort_hash  | 32.27       | 32.26    | 32.60      | 1.123      | 1.123   | 1.171     |
| perf_mispredict | 47.87       | 47.55    | 47.55      | 0.811      | 0.814   | 0.869     |
| rand_1          | 72.00       | 72.00    | 73.00      | 0.337      | 0.337   | 0.336     |
| rand_2          | 72.91       | 72.91    | 72.91      | 0.325      | 0.325   | 0.325     |
| rand_3          | 72.40       | 72.40    | 72.05      | 0.320      | 0.320   | 0.320     |
| rand_4          | 69.84       | 69.84    | 69.84      | 0.302      | 0.302   | 0.302     |
| rand_5          | 63.59       | 63.59    | 63.59      | 0.317      | 0.317   | 0.317     |
| rand_6          | 71.96       | 71.96    | 71.59      | 0.300      | 0.300   | 0.300     |

gshare columns of the README table: unchanged by this branch (`app.perf_sort_hash` 57,905
cycles, IPC 1.192; `app.perf_mispredict` 46,337, IPC 0.928).

Timing of the front end with TAGE (new measured line, replaces the "not measured" line):
`make -f syn/syn.mk synth TOP=elm_frontend CFG=app_tage NUM_CORES=1` (slow corner, 2500 ps,
after `repair_design`, `sta_wc_rep_levels.rpt`): `elm_frontend` with TAGE meets 2500 ps,
WNS +293.1 ps, no failing end point (worst path `u_fetch_queue.head_q` to `dec_instr_o`, 32
levels, as with gshare); register to register +403.8 ps (the update's parcel register to
the write mask of a tagged RAM macro, 9 levels); 235,236 cells, 35,354.6 um2; eight
`fakeregfile_128x64` macros hold the tagged components; TAGE arrays still in flip-flops:
useful bits 8,192, base table 4,096, record table 2,176, history ring 512, checkpoint copies
728 + 520. 1 h 44 min wall, 56 min user CPU on the loaded machine (was: not finished after
40 minutes in ABC with the tables in flip-flops). Measured on the sources before the split
into `elm_fe_inflight`/`elm_fe_f3`/`elm_fe_dir` and before the chased-packet input of
`elm_tage` (tied off with TAGE). Physical chapter (not edited here, owned elsewhere): its
"Front end with TAGE" section can take this figure.

## Known-issues lines

REMOVE these lines of the current list (done here):
- "The restart chase is not built for the TAGE configuration ..." (first sentence; keep the
  rest of the line: "Chased and captured packets keep the predictions of the fetch that
  captured them ...; a packet with a return-stack operation is not chased.")
- "TAGE: the tables are banked by parcel to write single entries (the RAM wrapper has no write
  mask) ..." (the tagged tables are RAMs with a write mask now).
- "TAGE: the unit timing of `elm_frontend` with TAGE is not measured ..." (replaced below).

CHANGE:
- In "TAGE (doc/tage.rst): an F3 override costs an F3 correction ...", replace the sentence
  "Using the final direction in F1 removes both (figures above) but puts the tag compares and
  the provider choice into the next-fetch address path, whose timing is not measured." by:
  "With the tagged components read in F1 the final direction comes in F2 and cannot serve the
  F1 prediction (the F1 alternative measured on the earlier flip-flop tables is in
  doc/tage.rst)."
- In "TAGE: a branch without a prediction record does not update the predictor ...", the
  feature line's "written at F1" is now "written in F2" (the causes listed are unchanged).

ADD:
- TAGE: the restart chase is off in `elm_core_app_tage`. Switched on (a build with the front
  end's chase enable set for TAGE), it raised IPC on `app_tage.perf_sort_hash` (1.123 to
  1.171) and `app_tage.perf_mispredict` (0.814 to 0.869) but made `app_tage.kernel_sv39` 1.9
  times longer (57,666 to 109,812 cycles; 198 to 8,888 mispredicts, 8,710 restarts chased,
  8,746 of 11,148 updates without a prediction record). The branches of a chased packet have
  no record and do not train TAGE, and capture slots replay the directions of the fetch that
  captured them; the mechanism of the kernel's loss was not traced (doc/tage.rst, Measured).
- TAGE: the useful bits (8,192) stay in flip-flops with a 1,024-way read select per component
  in the update stage (each component's 2,048 bits are below the RAM wrapper's macro
  threshold); the periodic reset clears them in one cycle.
- RAM wrapper: the write-mask option of `elm_ram_1r1w` is simulated in its flop view by
  `tage.unit` only; `common.ram` and `common.ram_macro` (both pass) have no masked instance,
  so the macro view's mask wiring is not simulated.
- TAGE: after `repair_design` of `make -f syn/syn.mk synth TOP=elm_frontend CFG=app_tage
  NUM_CORES=1` 36 electrical violations remain (`sta_wc_rep_drv.rpt`): the eight write-mask
  bits of the tagged RAMs each drive 48 macro pins (the four components share the update's
  mask; 240 fF against 46 to 92 fF, slew up to 1.7 ns, on the worst register-to-register path
  of +403.8 ps), and the BTB's `u_btb.t1_set_q` (slew 618 ps against 320 ps). A mask per
  component (parcel mask AND its write enable, 12 pins a bit) is not built.
- TAGE: the synthesis figure above is of the sources before the front-end split and the
  chased-packet input of `elm_tage` (no logic change expected; not re-run on the final
  sources).

## Tests run on this branch (all PASS)

`python3 dv/suite/run_suite.py --build <build> --select 'tage|frontend|fe\.|app\.perf_sort_hash|
app\.perf_mispredict|mgmt\.perf_sort_hash|rand_1$|rand_vm_1|rvc' --jobs 2` (65 tests, with the
restart chase on for TAGE), then `--select 'app_tage\.'` (51 tests) on the final design;
`common.ram`, `common.ram_macro`, `app.isa_branch`, `app.kernel_sv39`; `make lint` and
`make elab`.
