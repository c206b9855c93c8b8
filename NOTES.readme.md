# README notes: mutation testing

## Verification paragraph (replaces the "Mutants: one whole `make mutants` ..." sentences)

Mutants: one whole `make mutants` (`MUTANT_BUILDS=2 MUTANT_SIMS=2`, `nice -n 5`, a shared
compiler cache, the shared machine at a load average of 22 to 28) on commit 36ccef5 took 1 h 57
min 53 s wall and ended with 60 killed, 2 waived (M13, M41), 0 survived, 0 error; `PASS
mutants` (doc/signoff.rst, section Mutation testing). Two tests were added for the two
performance-only mutants that no test bounded: the MMU unit testbench (`mmu.app`, `mmu.mgmt`,
`mmu.app_s2`) now checks every grant of the L2 TLB, the walkers and the fill stage against a
model of the round-robin service order of the MMU chapter (M51), and `mgmt.mut_icache_wp`
bounds the I-cache's way mispredictions, counted by a new testbench probe (`PERF icache_way`),
to the 0 that the L1 instruction cache chapter's predictor rules give for its program (M60; 0
on the unmutated Management core, 35 way mispredictions in 4779 hits with the mutant).

## Feature lines (verification list)

- `make mutants`: the mutation table `dv/mutants/mutants.tsv` (62 deliberate test bugs, each
  applied to a copy under the build folder); every row is checked against the tree before
  anything is built (a row that no longer applies fails the run at once, `DOES NOT APPLY`);
  unit testbench first, the core only if the mutant survives; `MUTANT_BUILDS` builds and
  `MUTANT_SIMS` test runs at once; the copies share one compiler cache (`ccache`, when it is
  installed). Passes: one whole run on the shared machine took 1 h 57 min 53 s wall
  (doc/signoff.rst, section Mutation testing). Not in the test command.
- Testbench probe `elm_icache_probe` (bound into every `elm_icache_lookup`): `PERF
  icache_way: hits <n> way_mispredicts <m>`; with `+icache_wp_bound=<b>` also `PERF
  icache_way_bound: <b> within|exceeded`, which `mgmt.mut_icache_wp` requires.

## Known issues

Remove the line "`make mutants` has not passed as one run: ..." (it now passes as one run on
this branch's tree; the new first line below keeps the caveat of a merge).

Replace the M41 line by:

- Mutant M41 is waived as performance only (the M2 store-set wait behind the memory queue's
  store-set hold); it is the second waiver the requirements allow (M13 the first).

Add:

- `make mutants` rows were run on this branch's tree: RTL lines that the table names
  (integer execution, issue, memory queue, LSU, front end, commit, trap control) may move
  when other work is merged; the runner then fails with `DOES NOT APPLY` naming the rows,
  and the rows must be moved and run again.
- `mgmt.mut_icache_wp` bounds the way mispredictions at 0 from its program's layout (the
  start-up code, `main` and the FP start-up code kept out of the blocks' I-cache sets): a
  change of `dv/sw/crt0.S` or of the linker script that moves the FP start-up code into sets
  8 to 24 can make the bound wrong without a design change; the program's header gives the
  sets. Only the Management configuration runs it (no Application line).
