# README notes of this branch (debug run control closure)

What the README should gain or change; figures name the test or make target that measured
them.

## Known issues: lines to remove

- The known-issues line "The Debug Module's `core_unavail_i` is the core reset
  (`!rst_core_n` in `elm_core`) ... not made (untested cycle change for the debug tests)":
  fixed. `core_unavail_i` is now `dm_core_unavail_q`, a register of `elm_core` on `clk_i`,
  set asynchronously by the core reset and cleared at the first clock edge after its release
  (doc/debug.rst, Clocks and resets): the core reset net reaches reset pins only. The debug
  tests of both configurations and `lockstep.mgmt.dbg_halt` pass with it
  (`python3 dv/suite/run_suite.py --select '^(app|mgmt)\.dbg|lockstep\.mgmt\.dbg'`: 35
  passed, 2 known failures, `app.dbg_ecc` and `mgmt.dbg_ecc`, before the refeed fix below).
  The stitched Management timing was not measured again here (the whole-core synthesis
  takes it from this commit).
