# README material from the physical-design branch

## Measured results (timing and area paragraph)

- Stitched timing now at both corners (`make -f syn/syn.mk stitch-core CFG=<cfg>`: setup and
  hold at the slow corner WC and the fast corner BC, hold with ideal clocks before clock-tree
  synthesis; doc/physical.rst, Fast corner of the stitched timing). Management, all 16 unit
  netlists of `9fc27a4` (`make -f syn/syn.mk stitch-core CFG=mgmt
  STITCH_UNITS_DIR=<synth-units folder of 9fc27a4>`), after `repair_design`: WC setup WNS
  -19,104.5 ps (201 failing end points, the same as the single-corner run), WC hold +37.1 ps,
  BC setup -6,526.3 ps (9 failing end points, all the unbuffered core reset net into the Debug
  Module; every path between units meets at BC), BC hold +7.5 ps (no failing end point; the
  worst a flop straight into a BTB macro's write data against its 50 ps hold time).
- Area (doc/physical.rst, Area and arrays; `make -f syn/syn.mk synth-units CFG=mgmt` of
  `9fc27a4`, the glue of `stitch-core`, arrays from the netlist of `make elab`): the
  Management core is 841,594 cells, 99,807 flip-flops and 116,490.0 um2 (115 macros,
  7,678.8 um2); 23,014 bits of arrays outside the RAM wrappers and 17,696 bits of RAM-wrapper
  arrays are flip-flops, none above 4,096 bits. Application (`make elab`): 54,926 bits of
  arrays outside the wrappers, five above 4,096 bits (the two register files and the three
  issue-queue payloads, each read and written by more ports than a macro has), 14,112 bits of
  wrapper arrays in flops, 824,832 bits in 63 macro arrays.

## Known issues: lines to replace

Replace the line "Hold (the fast corner) is not timed by `stitch-core`; the stitched figures
are setup at the slow corner only." with:

- Hold of the stitched core is checked with ideal clocks before clock-tree synthesis
  (`stitch-core`, both corners): it shows only paths shorter than a hold time, none of a clock
  tree's skew; hold sign-off needs the layouts (Management `9fc27a4`: +37.1 ps at WC, +7.5 ps
  at BC, no failing end point).

In the line "Timing across units, Management, all 16 unit netlists of `9fc27a4` ...", replace
the closing sentence "The fast corner of the stitch was not timed." with: "At the fast corner
(after `repair_design`) setup fails only on the same reset net (9 end points, -6,526.3 ps) and
hold meets (+7.5 ps)."

The layout line ("Layouts of commit `b788015` ...") is replaced by the lines of the Layout
section below.

## Layout (make pnr-unit-<unit>, read by make pnr-report)

Replace the known-issues line "Layouts of commit `b788015` ..." with:

- Layouts of commit `d1034b0` (`make -f syn/syn.mk pnr-unit-<unit> NUM_CORES=2`, one after
  the other from the release's start, smallest Management units first, read by `make -f
  syn/syn.mk pnr-report`; doc/physical.rst, Layout): none finished. `elm_biu`'s first attempt
  stopped at pin placement (3,594 port bits need 345 um of die perimeter, 291 um at 40 %
  utilization); `syn/config.mk` now lays it out at 25 %, and its second attempt had not
  started. `elm_safety` was in detailed routing after 2 h 30 min (global routing 34 minutes
  and the router's first pass 62 minutes on the loaded machine, 6,733 violations left for
  its repair iterations; after global routing setup +351.1 ps and hold +26.2 ps, no
  violation, not a routed figure). `elm_commit`, `elm_fp_issue`, `elm_rob`, `elm_rename` not
  started. The only routed layout is still the previous release's `elm_decode`.

## Application units of d1034b0 (timing paragraph)

- Application units of `d1034b0` (`make -f syn/syn.mk synth-core-units CFG=app`, the
  `synth-units` part; doc/physical.rst, Application units of d1034b0): all 16 finished
  (2,179,554 cells, 207,471 flip-flops, 308,338.7 um2 without the glue); `elm_lsu` and
  `elm_dcache` fail alone (known issues), the other 14 meet 2.5 ns after
  `repair_design` with no failing end point; the tightest of those
  `elm_issue` +68.2 ps (`rob_head_i` to `cancel_o`, input to output, 29 levels),
  `elm_exu` +76.7 ps (`ld_wb_i` into the ECC completion register, 43 levels, with the 500 ps
  input budget), `elm_fpu` +175.1 ps, `elm_frontend` +294.9 ps, `elm_safety` +370.8 ps (the
  synchronizer bound); `elm_mmu` misses as synthesized (-1,544.1 ps, an `INVx1` of fanout 72
  between the L2 TLB fill register and the TLB macros' write data) and meets after repair
  (+622.0 ps).

Known-issues lines to add:

- Application `elm_lsu` (`d1034b0`, `make -f syn/syn.mk synth TOP=elm_lsu CFG=app` as part of
  `synth-units`) fails 2.5 ns alone after `repair_design`: -419.2 ps, TNS -32,301.2 ps, 123
  failing end points; `br_update_i` to the completion register `complete_o`, 49 levels (the path
  was not analysed further), register to register -29.6 ps from
  `u_ldq.head_o`. Not changed.
- Application `elm_dcache` (`d1034b0`, the same run) fails 2.5 ns alone after
  `repair_design`: -539.9 ps, TNS -2,439.2 ps, 9 failing end points; `u_ctrl.u_rmw.w_valid_o`
  to the load pipe's `hist_v_q`, 13 to 15 levels for a 2,983 ps arrival (a slow net, not
  analysed), and `resv_clear_i` to `st_ready_o` -218.8 ps (40 levels, input to output). Not
  changed.

- The Application core has no stitched timing of `d1034b0` at either corner: its
  `synth-core-units` run (started 21:31 UTC) finished its 16 units at 00:23 UTC and its
  slow-corner `stitch-core` had only just started when the release was made; the fast-corner
  stitch was not run on those netlists; no failing path across the Application units has a
  figure of this RTL.
