# README material from this branch (coverage)

## Sign-off paragraph: the coverage sentence

Replace "`make coverage` itself did not pass as one run (known issues)" with:

`make coverage` passed as one run: `make -j2 coverage COV_SELECT=@dv/cov/selection.txt
COV_JOBS=3 COV_BUILD_JOBS=2` (116 suite lines: 96 top-level programs, 20 unit testbenches;
started on commit 2076fb6; its report step read the suite list of 1f9f27b, one line added
outside the selection, and the exclusions of ab5c396, which only narrows the FP load rule of
`dv/cov/exclusions.txt` and changes documentation) gave lines 9551/9960 = 95.9 %, branches
3538/3839 = 92.2 %, 477 of 477 covergroup bins hit with 56 removed by their arguments, the 3
cover properties hit, in 1 h 36 min 11 s wall (build step about 15 min, runs 4,767 s with 3
jobs, 2,661 s of CPU time) on the shared 8-core machine at a load average of 22 to 26. The
new `cov_mshr_snoop` closes `cg_mshr_snoop` (the first 105 runs, without it, hit 18 of the
19 bins; it adds the invalidate of a line whose refill read is not sent), `cov_trap_deleg`, `cov_irq_su_m` and
`cov_pf_s` close the 11 trap crosses of S and U the other lines left (test plan, section
Coverage).

## Known issues

Remove the `make coverage` line (it passed as one run, figures above). Add in its place:

- `make coverage` is not part of the test command, and its 15-minute aim is not met on the
  shared machine: the 116-line selection took 1 h 36 min wall at a load average of 22 to 26
  (2,661 s of CPU time in its runs, about 15 minutes on 3 idle cores; not measured idle).
- The FP load rule of `cg_fp_hazard` in `dv/cov/exclusions.txt` removed distances 1 to 5
  from before the speculative FP load wakeup; the measured run hit distances 3 to 5 (11 bins)
  and the rule now removes 1 and 2 only, with the argument of the speculative wakeup in M0
  (test plan, section Coverage).

Add:

- `test:mgmt.coh_amo_progress` fails (watchdog: no tohost write after 160000 core cycles): on
  the Management core an AMOADD to a line of the second agent's region does not complete
  while the snoop BFM (`+snoop_mshr_pct=50`) aims snoops at every MSHR state of the line, two
  of its three ops invalidating; the same program without snoops passes. An invalidating
  snoop of a line whose refill read is out frees the MSHR without a fill, and an atomic
  waiting on it allocates again (doc/dcache.rst, section Snoop channel); nothing bounds the
  repeats (the LR reservation has a hold bound, atomics have none). Found with the coverage
  test's BFM option; the cause is read from the chapter, not traced in a waveform, and the
  Application core was not run on this program.
- The Management core's `cov_mshr_snoop` run does not reach the MSHR state "refill read not
  sent" with a timed snoop (15 of the 19 `cg_mshr_snoop` bins): its two MSHRs' reads are taken
  by the BIU in the cycle after allocation. The bins merge across the configurations and the
  Application run hits all 19.

## Feature and how-to lines

- Snoop BFM: `+snoop_mshr_pct=P` aims snoops at the D-cache MSHR lines the coherence probe
  publishes (refill read not sent; sent, no beat in; some beats in), the states in turn and
  per state the ops in turn (doc/testbench.rst).
- `dv/cov/cov.mk`: `COV_OPT` (evaluation code) and `COV_OPT_SLOW` (construction code, run
  once) set the C++ optimization of the coverage models apart; both default to `-O0`.
- Coverage closure tests (suite list, both configurations): `cov_mshr_snoop`
  (`cg_mshr_snoop`), `cov_trap_deleg` (cause 19 and an ECALL from S delegated to S),
  `cov_irq_su_m` (SSIP, STIP and SEIP from S and U to M) and `cov_pf_s` (page faults from S
  to M); the coverage selection `dv/cov/selection.txt` has 116 lines.
- The `make coverage` line of the how-to list: `@dv/cov/selection.txt`, the test plan's
  selection of 116 suite lines (was 108).
