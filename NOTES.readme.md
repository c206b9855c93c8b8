# README notes: sign-off closure (coverage, mutants) and the release 1.0 statement

## Release 1.0 statement (draft for the top of the README; the figures are to be checked)

Elmwood 1.0 is the first release of the core as a whole: the Application and Management
configurations of the RV64GC out-of-order core (M, S, U, Sv39, PMP, non-blocking L1 caches,
end-to-end fault detection and the safety unit), with the Application-with-TAGE
configuration, the split-lock two-core top and debug run control as features of which the
README says what works. The release contains the RTL (`rtl/`), the testbench with the Spike
commit comparison, the unit testbenches, the coverage models, the formal checks and the
mutation table (`dv/`), the specification (`doc/`), the synthesis and layout settings
(`syn/`), the lint settings (`lint/`) and the safety unit's register header and driver
(`sw/`).

Its sign-off is the eight checks of doc/signoff.rst, each one make target. The figures below
come from the runs named; a check that is not met or was not run is in the known issues.

- `make lint`: passed (1285 s wall on the shared machine at a load average of about 45).
- `make elab`: passed (`ELAB PASS` for both configurations, 2502 s wall on the loaded machine).
- `make test`: the whole suite, `N passed, N failed` (the release's run of the test
  command; the whole `.ci/run` took 1312 s on the 8-core machine in the previous figures).
- `make formal`: 20 complete proofs, 2 bounded checks (depths 12 and 8) (last run; not run
  again for this statement).
- `make coverage`: not passed as one run (known issues); the part of its 108-line
  selection that ran (59 runs, all passing) gave lines 94.9 %, branches 90.5 %, 326 of 465
  bins; not a result of the target.
- `make mutants`: not passed as one run (known issues); one whole run (72 min 34 s wall,
  `MUTANT_BUILDS=2 MUTANT_SIMS=1`): 54 killed, 2 waived (M13, M41), 6 survived; M47, M53, M54
  and M58 are killed since by their new or changed tests, M51 and M60 survive.
- `make synth`, `make pnr`: unit syntheses and the stitched core timing of the physical
  chapter; whole-core flat synthesis and the layout of more than `elm_decode` not done
  (known issues).

## Lines for "Build and test" (replace the `make coverage`, `make mutants` item)

- `make coverage`: line, branch and functional coverage with its report
  (`build/coverage/report.txt`; `COV_SELECT` a regular expression on suite names or
  `@dv/cov/selection.txt`, the test plan's selection of 108 suite lines; `COV_JOBS` runs at
  once, `COV_BUILD_JOBS` build threads). Exclusions with reasons in `dv/cov/exclusions.txt`:
  RTL source rules, and `bin` rules for covergroup bins that cannot occur (a removed bin that
  is hit fails the target, so does a rule that matches no bin).
- `make mutants`: the mutation table `dv/mutants/mutants.tsv` (62 deliberate test bugs, each
  applied to a copy under the build folder); every row is checked against the tree before
  anything is built (a row that no longer applies fails the run at once, `DOES NOT APPLY`);
  unit testbench first, the core only if the mutant survives; `MUTANT_BUILDS` builds and
  `MUTANT_SIMS` test runs at once; the copies share one compiler cache (`ccache`, when it is
  installed).

## Lines for "Measured results" (sign-off paragraph)

Sign-off closure of this release (doc/signoff.rst, test plan section Coverage): `make lint`
passed (1285 s wall) and `make elab` passed (2502 s wall), both on the shared machine at a
load average of about 45. Coverage: the six integer hazard bins are hit by the new
`cov_hazard_multi` (several consumers of one multiply or divide result held back by the issue
rules; both configurations, Spike-compared), 60 FP hazard bins below each producer's latency
and 8 trap bins of undelegable interrupts entering S are removed with their arguments
(`bin` rules of `dv/cov/exclusions.txt`: a removed bin that is hit fails the target), and
`cov_fp_hazard_dist` and `cov_wb_full` hit every other FP hazard bin and the MSHR and
write-back buffer full bins (each run alone on the coverage models of both configurations).
Mutants: one whole `make mutants` (`MUTANT_BUILDS=2 MUTANT_SIMS=1`, a shared compiler
cache) took 72 min 34 s wall and ended with 54 killed, 2 waived and 6 survivors of the 62;
the new `mut_fwd_miss` (M42), `mut_resume_hits` (M58), `safety.app.mut_rec_ovf` (M54), the
existing `safety.mgmt.rf_ecc` (M53) and the new checks of `dcache.app` (M46, M47) and
`mmu.app` (M52) kill their mutants.

## Known-issues lines (replace the two lines on `make coverage` and `make mutants`)

- `make coverage` has not passed as one run: on the shared machine (load average 40 to 55)
  the 108-line selection (`COV_SELECT=@dv/cov/selection.txt`) did not finish within the
  release's time: a run with `COV_JOBS=2` had done 12 of its 20 unit testbenches after 35
  minutes; the report step with 4 jobs on the same models had finished 59 runs (all passing)
  after 50 minutes, and those give lines 94.9 %, branches 90.5 %, 326 of 465 bins (68
  removed as impossible), which is part of the selection only. Not measured on the
  selection: the new covergroups' bins (`cg_fp_hazard`, `cg_occupancy_fp_mem`,
  `cg_mshr_snoop`, the trap crosses from S and U), except that `cov_hazard_multi`,
  `cov_fp_hazard_dist` and `cov_wb_full` hit their bins when run alone; `cg_mshr_snoop` (MSHR
  state by snoop type, 19 bins) was never closed: the selection's coherence lines use
  `+snoop_no_inv` outside the agent's lines and no test times a snoop against each MSHR
  state. The wall time of the whole selection is not measured. Not in CI.
- `make mutants` has not passed as one run: its one whole run on this release (72 min 34 s
  wall on the shared machine) ended with 54 killed, 2 waived (M13, M41) and 6 survivors.
  M47, M53, M54 and M58 survived their old tests and are killed by their new or changed ones
  (`dcache.app`, `safety.mgmt.rf_ecc`, `safety.app.mut_rec_ovf`, `mgmt.mut_resume_hits`),
  shown in separate runs; M51 (the MMU's round-robin priority held: which waiting slot is
  served first) and M60 (the I-cache way predictor updated in every cycle: wrong predictions
  cost replays) change performance only and no test bounds them. Not in CI.
- Mutant M41 is waived as performance only (the M2 store-set wait behind the memory queue's
  store-set hold); it is the second waiver the requirements allow (M13 the first), so M51
  and M60, also performance only, cannot be waived and need tests that bound the MMU's
  service order and the I-cache's way prediction.
