# README notes (CI and suite runner)

## "Build and test" section

Test command (replaces the `-j4` one; `.ci/run` runs it):

```
make -j8 --output-sync=target lint elab test formal
```

`-j8`: the four lint parts, `elab`, `test` and `formal` are seven make jobs; with `-j4` the
test and formal targets waited until lint parts had finished. `make test` schedules its own
work on `nproc` places (`TEST_JOBS`).

Replace the paragraph "On the 8-core machine of this release the whole command ... took 1312 s;
the model builds ... take the first 13 minutes of it" with:

> `make test` (379 tests, all passed) took 1610 s wall on the 8-core machine while it was
> shared with other work (load average 40 to 53), with 4332 s of CPU time: 1910 s in the six
> model builds and the LSU unit build, 2422 s in the tests (1433 s of it in the 47 unit tests,
> mostly their testbench builds; 912 s in the 299 programs on the core models). Divided over
> 8 cores, the CPU time of `make test` is 540 s; `make lint` took 204 s of CPU time and
> `make formal` about 210 s (doc/signoff.rst); `make elab` was not measured. That run did not
> yet compile Verilator's run-time library through ccache. The wall time of the whole command
> on an unshared machine was not measured here: the CI run of this release gives it (the
> previous release took 1312 s).

Replace the `make test` bullet's "the model builds run side by side first" with:

> a test starts as soon as the model builds it needs are done (derived from its command),
> the longest work first; each line gives the test's wall and CPU time, and the run ends with
> the 15 slowest tests and the CPU time of the builds and of the tests (doc/testbench.rst,
> section Running the suite).

## What changed (for the release notes)

- `dv/suite/run_suite.py`: one scheduler for build steps and tests on `nproc` places; a test
  waits only for its own build steps (`--cfg`, `--tb lockstep`, or a `#needs` line in
  `tests.txt`); longest first by the CPU time of the last run (`dv/suite/durations.txt`,
  generated); `--select` builds only the models the selection needs; a timed-out test's whole
  process group is killed; build steps have their own time-out (3,600 s); the models compile
  Verilator's run-time library through ccache when it is installed (`dv/suite/objcache.sh`,
  cache in the build folder; `.ci/run` installs the Debian package `ccache`): it is compiled
  once per run instead of once per model and unit testbench (the common-cell unit tests went
  from 15 to 19 s of CPU time to 3 to 8 s each).
- Top-level models are built with `OPT_FAST=-O1` instead of Verilator's `-Os`
  (`DV_OPT_FAST` in `dv/tests/tests.mk`): Management model 271 s to 226 s of build CPU time,
  Application model 600 s (`-Os`, built alone) to 372 s (`-O1`, in the suite run), at the same
  simulation speed (`mgmt.kernel_sv39`: 4.6 s and 4.1 s of simulation CPU time).
- `tage.unit`: the two random-program runs take 20,000 packets instead of 30,000
  (`TAGE_RANDOM_PACKETS`); each still passes two useful-bit resets, one of each phase.

## Known issues

None added: the run of `make test` above passed all 379 tests.
