# README changes from the TAGE work

## Feature line (replaces the TAGE feature line)

- TAGE-class direction predictor, selected by `elm_cfg_t.BranchPredictor` (the
  `elm_core_app_tage` top; doc/tage.rst): bimodal base and four tagged components with
  geometric history lengths (5, 12, 27, 64) and a path history, 3-bit counters, useful bits
  with periodic graceful reset, allocation on a mispredict, alternate prediction for weak
  providers; tables banked by parcel. The provider, the counter read, the alternate prediction
  and the final direction travel with the branch (a prediction record written at F1 and copied
  at the checkpoint take): an update writes single entries without a table read, beside the
  lookups, and takes no fetch cycle. Base direction in F1, the TAGE direction checked in F3.
  Unit testbench against a reference model written from the chapter (every prediction and
  every table entry compared after every update: `tage.unit`); 51 programs of the suite on the
  TAGE top (`app_tage.*`), compared with Spike where their `app.*` line is.

## Measured results (replaces the TAGE paragraph)

TAGE against gshare (Application sizes; `app_tage.*` and `app.*` lines, both re-run on this
design; the gshare figures are unchanged from the previous measurement). Mispredicts per thousand instructions (`PERF resume_buffer`
mispredicts; kernel window of `PERF <test>` for the perf programs, Spike's retired count for
the random ones) and IPC (kernel `mcycle`, or `PERF cpi_stack` cycles):

| Program         | MPKI gshare | MPKI TAGE | IPC gshare | IPC TAGE |
|-----------------|-------------|-----------|------------|----------|
| perf_sort_hash  | 32.23       | 32.29     | 1.156      | 1.122    |
| perf_mispredict | 46.83       | 47.87     | 0.880      | 0.811    |
| rand_1          | 71.33       | 72.00     | 0.331      | 0.337    |
| rand_2          | 71.26       | 72.91     | 0.316      | 0.325    |
| rand_3          | 65.44       | 72.40     | 0.315      | 0.320    |
| rand_4          | 69.14       | 69.49     | 0.295      | 0.302    |
| rand_5          | 61.29       | 63.92     | 0.313      | 0.317    |
| rand_6          | 71.59       | 72.32     | 0.291      | 0.299    |

The update read is gone: cycles without a fetch request in the kernel window (`idle_fetch`
of `PERF resume_buffer`) are 5 on `app_tage.perf_mispredict` (8,191 before, 8 with gshare)
and 2,335 on `app_tage.perf_sort_hash` (16,668 before, 2,456 with gshare). TAGE stays below
gshare on the kernels through the resume buffer (known issues). With the final TAGE direction
used in F1 instead (a copy of this design, the front end's `elm_tage` instance connected
that way; not the design, its timing is not measured): `perf_sort_hash` MPKI 31.82, IPC 1.167;
`perf_mispredict` 47.87, 0.870; resume-buffer hits 992 of 2,196 and 960 of 2,059.

## Known issues (replace the TAGE known-issues line)

- TAGE (doc/tage.rst): an F3 override costs an F3 correction, and a branch that only TAGE
  predicts taken gets no resume-buffer entry (entries are allocated by the F1 prediction, the
  base table's): resume-buffer hits 4 of 2,059 mispredicts on `app_tage.perf_mispredict`
  (948 of 2,014 with gshare) and 583 of 2,228 on `app_tage.perf_sort_hash` (1,073 of 2,224):
  TAGE stays slower than gshare on both kernels. Using the final direction in F1 removes both
  (figures above) but puts the tag compares and the provider choice into the next-fetch
  address path, whose timing is not measured. No loop predictor or statistical corrector.
- TAGE: the unit timing of `elm_frontend` with TAGE is not measured: `make -f syn/syn.mk
  synth TOP=elm_frontend CFG=app_tage NUM_CORES=1` had not finished (ABC mapping) when this
  release was made.
- TAGE: a branch without a prediction record does not update the predictor: the branches of
  a packet resumed from the resume buffer (960 of 8,197 updates on `perf_mispredict` with the
  final direction in F1), of a packet that F3 corrects after F1 gave it no history bit (a
  branch the BTB does not know yet), and of a packet whose record a packet 32 history
  positions younger replaced before the branch's checkpoint was taken (`PERF tage: ...
  no_record`).
- TAGE: the tables are banked by parcel to write single entries (the RAM wrapper has no write
  mask); each bank (256 x 2 or 128 x 12 bits) is below the wrapper's macro threshold, so the
  53,248 table bits are flip-flops in the ASAP7 view (the row-wide tagged tables were fakeram
  macros before).
- `elm_core_app_tage` is in `make lint` but not in `make elab` (`make elab` passes for the
  Application and Management tops). Programs of the suite still
  not run on the TAGE top: the perf kernels other than `perf_sort_hash`, `perf_mispredict`,
  `perf_load_use`, `perf_stream` and `perf_daxpy`; `rand_su_3..4`, `rand_vm_2..3`,
  `rand_vmp_2..4`, `rand_amo_*`, the bus-error, reset, back-pressure and latency variants,
  the debug, mutation and coverage-closure programs other than `cov_vm_faults`, the
  coherence programs other than `rand_3_snoop` and `coh_pf_snoop_queue`, the safety programs
  other than `dc_inj_spike`, `isa_misaligned_fault` and `vm_misaligned_fault`.
- The `app_tage.*` programs were run on the model built from the first TAGE commit of this
  work; the later commit adds only an output port of `elm_tage` that the front end does not
  use and two counters of the testbench probe.
