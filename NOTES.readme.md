# Notes for README.md (front end: mispredict-loop attempts)

## Measured results (table rows to change)

| Figure | Target | Result | Measured by |
|---|---|---|---|
| IPC, L1-resident sort-and-hash kernel | >= 1.6 | 1.192 (57905 cycles, 69010 instructions; miss) | `app.perf_sort_hash` |
| Branch resolution to correct-path rename | <= 8 cycles | refetch: 4 to 6, mean 4.01 (1058 mispredicts); resume-buffer hit: 3 (958) (`perf_sort_hash`: refetch 4 to 7, mean 4.30, 1161; hit 3, 996) | `app.perf_mispredict`, `app.perf_sort_hash` |
| DAXPY, double, L1-resident, unrolled 4 | <= 2.0 cycles/element | 1.82 (1866 cycles, 1024 elements) | `app.perf_daxpy` |
| Load-to-use | 3 cycles | 3.02 cycles per dependent load (6191 cycles / 2048 loads), unchanged | `app.perf_load_use` |

Management configuration, IPC on the sort-and-hash kernel: 0.902 (76491 cycles; before 0.884,
78103) (`mgmt.perf_sort_hash`). Resume-buffer hits on `app.perf_sort_hash`: 1064 of 2255
mispredicts; 1845 restarts served by the restart chase, 2801 chased packets (`PERF
restart_capture`). Mispredict loop of `app.perf_sort_hash` (`PERF misp_loop`, 1777 loops whose
branch waited for a load): 25.70 cycles from one redirect to the next (before 26.79): redirect
to the first D0 instruction 1.69, to its rename 1.00, to the critical load's rename 10.02, to
dispatch 1.01, to issue 5.51 (operand wait 3.51), to wakeup 2.45, to branch issue 2.04,
resolution 1, redirect 1.

`app.perf_mispredict`: 46337 cycles, IPC 0.928 (before 48884, 0.880); Management
`mgmt.perf_mispredict` 57231 cycles, IPC 0.751 (before 58748). `mgmt.perf_load_use` 6174,
`mgmt.perf_daxpy` 5710 cycles with this change (no figure before it was measured here).

## Feature lines

- Front end: capture slots (`elm_rb_capture`, one per resume-buffer entry) hold packets taken
  from the fetch stream at a watched address; a mispredict's restart is served from them one
  packet per cycle from the cycle after the mispredict ("restart chase", gshare
  configurations), and a weakly-not-taken branch's target entry is filled from them without an
  I-cache request (doc/frontend.rst, Capture slots and the restart chase).

## Known-issues lines

- IPC 1.192 against the target of 1.6 on the sort-and-hash kernel (`app.perf_sort_hash`,
  57905 cycles), after the two attempts of this release at the mispredict loop (both kept):
  target entries filled from packets captured from the fetch stream (59671 cycles, from 59685:
  the entry is only allocated for a weakly-not-taken counter, which almost none of the 1,033
  resolved-taken mispredicts has), and the restart chase from the capture slots (57905).
  Measured loop (`PERF misp_loop`): 25.70 cycles against the budget's 17: restart to the first
  D0 instruction 1.69, to the critical load's rename 10.02 (the chase stops at a packet into
  which an instruction straddles, so the load's packet is still fetched), the load's address
  chain 3.51, issue to wakeup 2.45 with LSU replays in 283 loops, branch issue to redirect 4.04.
  Not built: a capture slot keyed by address and straddle state (estimated 2 to 3 cycles on
  the resolved-taken loops), the LSU replays, the I-cache refetch restart and way-mispredict
  cost.
- The restart chase is not built for the TAGE configuration (`elm_core_app_tage`): the TAGE
  history is not told of a chased packet; the capture fill of target entries is.
- Chased and captured target packets keep the predictions of the fetch that captured them
  (gshare row of that fetch, not the restored history); a packet with a return-stack
  operation is not chased.
- `app_tage.perf_sort_hash` IPC 1.057 (65301 cycles, 2284 mispredicts) against 1.064 (2194
  mispredicts, the TAGE chapter's figures, not rerun here) before the capture fill of target
  entries: with TAGE 519 target entries are
  allocated, 424 filled from captured packets and 81 hit, and the mispredicts rose by 90 (the
  captured packets carry the directions of the fetch that captured them). Not looked into
  further; gating the capture fill off for TAGE was not built or measured.
  `app_tage.perf_mispredict` is unchanged (53554 cycles, IPC 0.803). Both PASS.
- `elm_frontend.sv` is 923 lines (829 before), over the 600-line guideline; the capture and
  chase logic is in `elm_rb_capture`, its wiring and the chased-packet state updates in the top.

## Physical (doc/physical.rst, front-end line)

`make -f syn/syn.mk synth TOP=elm_frontend CFG=app NUM_CORES=1`: 99615 cells, 19063.3 um2;
WNS +294.9 ps as synthesized and after repair_design (0 failing end points), worst path
`u_fetch_queue.head_q` to `dec_instr_o` (32 levels, reg2out); reg2reg +466.5 ps
(`last_parcel_q` to the gshare lookup RAM address, 34 levels); in2reg +542.6 ps, in2out
+780.4 ps. Before this change: 83992 cells, +307.9 ps after repair.
