# README material: atomic forward progress under invalidating snoops (D-cache)

## Feature line (D-cache / coherence)
- Atomic forward progress under snoops: an invalidating snoop of the line whose sent refill an
  atomic (AMO, LR, SC, CAS, PTE read) waits on is held until the fill, at most 32 cycles once
  all beats are in (counted with the LR hold in one total of 128 cycles), and the atomic's
  first lookup after that fill goes before the snoop, so the atomic performs on the filled line
  before the snoop takes it (D-cache chapter, section Atomic forward progress).
  `mgmt.coh_amo_progress` and `app.coh_amo_progress` (64 AMOADDs to lines of the second
  agent's region under MSHR-timed snoops, two of three ops invalidating) pass.

## Figures (with the test that measured them)
- `mgmt.coh_amo_progress`: passes in 117,251 cycles (watchdog 160,000), 4,539 MSHR-timed
  snoops, memory checker 64 AMOs and 3,025 agent writes with 0 errors, 0 of 64,712 bytes of the
  final image differing. Before the change the same line ended at the watchdog: the first AMO's
  line took 1,439 invalidating snoops from cycle 87,560 to 160,000, each dropping its refill
  after the last beat, and was never filled.
- `app.coh_amo_progress`: passes in 46,822 cycles (watchdog 160,000), 1,416 MSHR-timed
  snoops, memory checker 64 AMOs and 943 agent writes with 0 errors, 0 of 40,504 bytes of the
  final image differing. Not run against the design before the change.

## Known issues (lines to drop or add)
- Drop the known-issues line of `test:mgmt.coh_amo_progress` (it passes now).
- The fill hold of an atomic's line is bounded (32 cycles after the last beat): a fill that
  waits longer (the fill line buffer busy with a line whose dirty victim has no free
  write-back entry, an entry freed only by a B response the L2 may hold behind the snoop) is
  dropped by the snoop as before, and the atomic's progress is then left to its next refill
  (not measured how often the bound expires in `coh_amo_progress` or elsewhere).
- The first-lookup priority of an atomic after its fill is not taken while a committed store
  to the same row waits in the merge buffer (stores go first); a snoop may then take the
  line again before the lookup. Reasoned, not seen in a test.

## Unit timing
- `elm_dcache` (Management) after this change, `make -f syn/syn.mk synth TOP=elm_dcache CFG=mgmt
  NUM_CORES=1` (ASAP7, slow corner, 2.5 ns), after repair_design (sta_wc_rep_levels.rpt):
  WNS +118.9 ps, TNS 0, 0 failing endpoints; reg2reg +525.5 ps, in2reg +249.0 ps, reg2out
  +396.3 ps, in2out +118.9 ps (worst path `resv_clear_i` -> `inj_done_o[1]`, 30 levels);
  114,275 cells, 18,275.2 um2. The branch also carries other changes since the figures of the
  physical chapter, so the difference to them is not this change's alone.
