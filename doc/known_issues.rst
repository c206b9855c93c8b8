Known issues
============

Each line is a missed target, a feature not built or not run, a failing test or a weakness,
with its reason. The suite runner reads this list: a suite line named in it as
``test:<name>`` is a known failure and does not fail ``make test``; it is reported when it
passes, so that its line can be removed. Measured figures and their commands are in the
chapter Measured results.

Missed targets
--------------

- IPC 1.192 against the target of 1.6 on the sort-and-hash kernel (``app.perf_sort_hash``,
  57905 cycles), after the two attempts of this release at the mispredict loop (both kept):
  target entries filled from packets captured from the fetch stream (59671 cycles, from 59685:
  the entry is only allocated for a weakly-not-taken counter, which almost none of the 1,033
  resolved-taken mispredicts has), and the restart chase from the capture slots (57905).
  Measured loop (``PERF misp_loop``): 25.70 cycles against the budget's 17 (26.79 before):
  restart to the first D0 instruction 1.69, to the critical load's rename 10.02 (the chase
  stops at a packet into which an instruction straddles, so the load's packet is still
  fetched), the load's address chain 3.51, issue to wakeup 2.45 with LSU replays in 283 loops,
  branch issue to redirect 4.04. Earlier releases' attempts: resume-buffer target entries
  prefetched in idle fetch cycles (kept), fall-through entries at any parcel (kept). Not
  built: a capture slot keyed by address and straddle state (estimated 2 to 3 cycles on the
  resolved-taken loops), the LSU replays, the I-cache refetch restart and way-mispredict cost.
- TAGE: the restart chase is off in ``elm_core_app_tage``. Switched on (a build with the front
  end's chase enable set for TAGE), it raised IPC on ``app_tage.perf_sort_hash`` (1.123 to
  1.171) and ``app_tage.perf_mispredict`` (0.814 to 0.869) but made ``app_tage.kernel_sv39`` 1.9
  times longer (57,666 to 109,812 cycles; 198 to 8,888 mispredicts, 8,710 restarts chased, 8,746
  of 11,148 updates without a prediction record): the branches of a chased packet have no record
  and do not train TAGE, and capture slots replay the directions of the fetch that captured
  them; the mechanism of the kernel's loss was not traced (TAGE direction predictor, section
  Measured).
- Chased and captured packets keep
  the predictions of the fetch that captured them (gshare row of that fetch, not the restored
  history); a packet with a return-stack operation is not chased.
- Streaming loads at 10.14 B/cycle against the target of 12 B/cycle, after two attempts of
  this release (9.23 before: the fill line buffer with the demand reservation held only while
  a demand miss waits, 7002 cycles; next-page prefetching, 6461 cycles). Bound: the kernel's
  own dispatch takes 5506 cycles with no load-miss stall (``PERF cpi_stack`` base and narrow
  cycles: 18 instructions per line, four per cycle, narrower groups at the taken branch), 11.9
  B/cycle at most; 8 MSHRs held 38.2 cycles per line carry at most 13.4 B/cycle; 889 cycles of
  load-miss stall remain, with all eight MSHRs busy for 1076 cycles. The 3.4 cycles between
  MSHR allocation and the AR handshake were measured as 1.0 address register, 1.0 read-data
  input register and 1.4 of waiting behind other lines on the read channel; the two registers
  stay (the bus unit's registered AXI signals). The Management prefetcher (4-entry table)
  does not train on the kernel's 8 load PCs (1.25 B/cycle).
- Branch resolution to correct-path rename exceeds 8 cycles when the correct-path target
  misses in the I-cache (up to 53 cycles in the programs against the random-latency memory
  model, 142 behind a fetch whose response times out in ``safety.mgmt.timeout``); on hits it
  is 4 to 7 (3 with a resume-buffer hit).
- Application units of ``d1034b0`` that fail 2.5 ns alone after ``repair_design`` (``make -f
  syn/syn.mk synth-core-units CFG=app``, Physical design and timing, section Application units
  of d1034b0): ``elm_lsu`` -419.2 ps, TNS -32,301.2 ps, 123 failing end points (``br_update_i``
  to the completion register ``complete_o``, 49 levels; register to register -29.6 ps from
  ``u_ldq.head_o``); ``elm_dcache`` -539.9 ps, TNS -2,439.2 ps, 9 failing end points
  (``u_ctrl.u_rmw.w_valid_o`` to the load pipe's ``hist_v_q``: 15 levels, of which one
  ``NAND2x1`` drives 57 loads, the data RAM macros' enables among them, with 1,811.8 ps, which
  ``repair_design`` did not buffer; and ``resv_clear_i`` to ``st_ready_o`` -218.8 ps, 40 levels,
  input to output). Their synthesis on the release's RTL did not finish within the release. Two
  attempts at the Application clock were made over the releases (the split units, the registered
  CSR access, the M0 select, the kill taken off the load wakeup); these misses are listed with
  their best figures.
- Timing across units, Application, all 16 unit netlists of ``d1034b0`` (``make -f syn/syn.mk
  synth-core-units CFG=app``, as synthesized; Physical design and timing, section Stitched cores
  of this release): WNS -238,105.3 ps, 7,692 failing end points; without the reset net into the
  Debug Module (fixed since) and the MMU's unbuffered fill net (fixed by ``repair_design``), 21
  pairs between units fail, the worst the commit flush and the branch resolution through the
  address pipe's M0 into the D-cache data macros' address (``elm_commit`` > ``elm_dcache``
  -1,233.4 ps, ``elm_exu`` > ``elm_dcache`` -1,113.6 ps, 38 to 39 levels), the branch resolution
  through the divider's write-slot request, the issue cancel and rename's dispatch (``elm_exu``
  > ``elm_issue`` -824.0 ps, 67 levels; +247.6 ps in the Management stitch), and into the LSU's
  completion (``elm_exu`` > ``elm_lsu`` -536.4 ps). The release's kill and wakeup changes (which
  cleared the Management pairs) were not synthesized in the Application configuration; the cuts
  left to make are rename's dispatch without the same-cycle issue cancel, the D-cache request
  address without the M0 kill, and the LSU completion's kill from a register. The stitch after
  ``repair_design`` did not finish within the release. Listed after the attempts of this and the
  earlier releases.
- ``synth-units`` with ``SYN_JOBS`` above one ran Yosys twice per unit (the OpenROAD flow's rule
  for ``1_2_yosys.v`` and ``1_2_yosys.sdc`` has two targets and one recipe, which the parallel
  make ran once per target); ``syn/syn.mk`` now runs the flow's make with ``-j1`` (checked on
  ``elm_decode``: one run). The runs of ``b788015`` were made before this fix.
- ``elm_exu``'s read port of the integer register file for the FP side (``fp_int_raddr_i`` to
  ``fp_int_check_o``: the 48-entry read select and the SECDED check of the read) is the unit's
  worst path (Management ``d0d7ccd``: +121.7 ps after ``repair_design``, input to output, 30
  levels); in the stitched core its paths pass. Not changed.
- Hold of the stitched core is checked with ideal clocks before clock-tree synthesis
  (``stitch-core``, both corners): it shows only paths shorter than a hold time, none of a clock
  tree's skew; hold sign-off needs the layouts (Management ``d0d7ccd``, as synthesized: +37.1 ps
  at the slow corner, +7.5 ps at the fast corner, no failing end point; the worst a flop
  straight into a BTB macro's write data against its 50 ps hold time).
- Layouts of commit ``d1034b0`` (``make -f syn/syn.mk pnr-unit-<unit> NUM_CORES=2``, one after
  the other from the release's start, smallest Management units first, read by ``make -f
  syn/syn.mk pnr-report``; Physical design and timing, section Layout): none finished.
  ``elm_biu``'s first attempt stopped at pin placement (3,594 port bits need 345 um of die
  perimeter, 291 um at 40 % utilization); ``syn/config.mk`` now lays it out at 25 %, and its
  second attempt was not started. ``elm_safety`` was stopped in detailed routing after about 3
  hours on the loaded machine, to free its 7.5 GB for the release's other runs (global routing
  34 minutes, the router's first pass 62 minutes, 6,733 violations left for its repair
  iterations; after global routing setup +351.1 ps and hold +26.2 ps, not a routed figure).
  ``elm_commit``, ``elm_fp_issue``, ``elm_rob``, ``elm_rename`` not started. The only routed
  layout is still the previous release's ``elm_decode``.

Not built or not run
--------------------

- ``make coverage`` is not part of the test command, and its 15-minute aim is not met on the
  shared machine: the 116-line selection took 1 h 36 min wall at a load average of 22 to 26
  (2,661 s of CPU time in its runs, about 15 minutes on 3 idle cores; not measured idle).
- The FP load rule of ``cg_fp_hazard`` in ``dv/cov/exclusions.txt`` removed distances 1 to 5
  from before the speculative FP load wakeup; the measured run hit distances 3 to 5 (11
  bins), and the rule now removes 1 and 2 only, with the argument of the speculative wakeup
  in M0 (test plan, section Coverage); the narrowed rule was committed while the runs of
  the one ``make coverage`` run went on, and its report step used it.
- The Management core's ``cov_mshr_snoop`` run does not reach the MSHR state "refill read not
  sent" with a timed snoop (15 of the 19 ``cg_mshr_snoop`` bins): its two MSHRs' reads are
  taken by the BIU in the cycle after allocation. The bins merge across the configurations
  and the Application run hits all 19.
- Mutant M41 is waived as performance only (the M2 store-set wait behind the memory queue's
  store-set hold); it is the second waiver the requirements allow (M13 the first).
- ``make mutants`` passed as one run on the tree before the last RTL changes of this release
  (the load wakeup without the kill, the mask helpers in ``elm_pkg``, the front-end split, the
  D-cache's atomic progress): 17 rows (M01, M03, M04, M06, M09, M11, M12, M14, M15, M17, M21,
  M22, M27, M30, M41, M42, M43) were moved to their lines' new places afterwards, with their
  text unchanged; the ``elm_exu_wb`` rows (M03 to M22) now act on a bus whose bypass copy has
  no kill. Those 17 rows were run again on the release's RTL (16 killed, M41 waived); the
  whole table was not (``make mutants`` as one run is of the earlier tree).
- ``mgmt.mut_icache_wp`` bounds the way mispredictions at 0 from its program's layout (the
  start-up code, ``main`` and the FP start-up code kept out of the blocks' I-cache sets): a
  change of ``dv/sw/crt0.S`` or of the linker script that moves the FP start-up code into sets
  8 to 24 can make the bound wrong without a design change. Only the Management
  configuration runs it (no Application line).
- ``make formal``: the safety error records (depth 12) and the BIU's AXI4 master rules (depth
  8) are bounded checks, not proofs (PDR did not close in 10 and 15 minutes); the records'
  saturating count is not reached within the bound (its rule is checked on the increment
  only); the BIU check assumes a B only after every owed W beat (stronger than AXI) and word
  requests of at most 8 bytes aligned to their size.
- Whole-core synthesis in one flat run was not completed for either configuration; the core is
  timed from its unit netlists (``stitch-core``; chapter Physical design and timing). ``make
  pnr``: only ``elm_decode`` is laid out (previous release); this release's layouts of the
  smaller Management units did not finish (Physical design and timing, section Layout), and the
  netlist simulations of the release check were not run.
- Debug (Debug run control chapter): data-value, size and mask matches and trigger types 2, 4
  and 5 are not built; an execute trigger compares the pc only, not every byte of the
  instruction (load and store triggers match any byte of the access, as Spike does); no program
  buffer (postexec and autoexecprogbuf not supported), no quick access, no system bus access,
  Access Memory with aamvirtual 1 not supported; dcsr.stoptime reads 0 (time comes from outside
  the block).
- Debug, by decision: ``tcontrol`` is built behind ``Cfg.Tcontrol``, off in the Application and
  Management configurations (their M-mode re-entry rule is the mstatus.MIE one), because the
  reference model has no tcontrol (0x7A5 is an illegal instruction on the installed Spike)
  and applies the mstatus.MIE rule; with tcontrol on, mte resets to 0 and no action-0 trigger
  fires in M-mode until software sets it, so every M-mode case of the trigger tests compared
  with Spike would differ. The test configuration ``mgmt_tc`` has it (``mgmt_tc.dbg_tcontrol``,
  self-checking from the specification); ``make test`` builds one more model for it
  (``@build.mgmt_tc``).
- Testbench: ``mgmt_tc.dbg_tcontrol`` runs at ``--seed 2``: at seed 1 its model stops at the
  first clock edge on an assertion of the D-cache load pipe (``a_par_way_onehot``) before any
  reset reached it. The core reset synchronizer's input is gated by two Debug Module
  registers (ndmreset, hartreset) behind the Debug Module's own reset synchronizer; with
  Verilator's random initial values the synchronizer flops can start with their reset input
  already low and so see no falling edge, and the core's flops and assertions are then
  enabled with random state until the first clock edge applies the reset (silicon's
  level-sensitive resets do not have this). Another configuration may meet it at another
  seed (the Management model with the same program at seed 2 stops at the first
  reference-clock edge on ``elm_safety_ref`` ``a_pend_low``). A testbench reset that needs no
  edge, or assertions disabled until the first clock edge after reset, is not built.
- Safety: the FP register file (``elm_fp_regfile``) still scrubs a single-bit error found by
  any checked read, also by a read port that no live FP uop uses, while ``elm_fp_exu`` reports
  only the errors of live uops: an FP register error can be corrected with no record (found
  by reading the RTL; no test shows it). The integer register file scrubs only a read whose
  error is reported in the same cycle (``app.dbg_ecc``).
- Safety: two reads of the same bad integer register in consecutive cycles (before the scrub
  lands at the end of the cycle after the first read) both report, so a record's count
  counts detections, not faults; a held FP-side integer read address that reads a bad
  register gives a corrected record with no refetch.
- Debug differences from Spike, by reasoning (no test shows them): hit0 of a load or store
  trigger is set only when its chain fires (Spike also sets it on a member whose later chain
  members did not match); SC looks for store triggers whether or not it holds a reservation
  (Spike only when it stores); an instruction that writes mstatus.MIE is counted by an
  action-0 icount trigger in M-mode with the new MIE value (Spike uses the old one); with two
  icount triggers firing at once, or pending with a non-zero count, the order of count and
  fire follows the specification's text, not checked against Spike.
- Debug weaknesses: execute triggers are matched on the pc at the ROB head and abstract commands
  run as instructions fed in front of decode (the chapter gives the reasons); while an execute
  trigger or an icount trigger is armed for the current mode, retirement is one instruction per
  cycle; a halt request waits for an instruction at the ROB head, so with fetch stalled forever
  (a bus that never answers) the hart never halts; a load or store trigger keeps the DTLB lookup
  of its access off through a combinational M1 term (the match result gates the lookup request
  in the same cycle; the Management LSU meets 2.5 ns with it: chapter Physical design and
  timing).
- Lockstep (Split-lock dual-core lockstep chapter): the two-core tops are timed with their cores
  as register stubs (``make -f syn/syn.mk synth-lockstep``); two flat cores were not synthesized
  and no floorplan was made. ``elm_lockstep_app`` is not in ``make elab``: its Yosys elaboration
  was stopped after 26 minutes of wall time on the loaded machine (8.3 minutes of CPU time, 3.0
  GB, still in its check pass), not a few minutes (``ELAB_LS_CONFIGS`` in the Makefile).
- Lockstep, corrected faults of one copy: only a correction that leaves the copy's timing
  alone is masked (integer register file: a check-bit error, or any single-bit error seen only
  by a squashed uop; tests ``lockstep.*.flip_chk``, ``lockstep.app.flip_rf1``). A correction that
  refetches, refills or walks again (integer register-file data bit read by a live uop, FP
  register file including its check bits, I-cache, D-cache tag parity and clean-line double
  errors, TLB and walk cache) moves that copy's bus requests and is a lockstep fatal
  (``lockstep.mgmt.flip_rf1``); the D-cache's single data error at a load (corrected in line,
  scrubbed in the background) is not analysed to the cycle. Software that reads its safety
  records after a one-copy correction diverges (the records differ by copy).
- Lockstep: a fault level raised in the reference cycle of its acknowledge may be coalesced in
  one copy only (the checker's reference domain sees the event 0 or 1 edges later but its
  acknowledge always one edge later): a false lockstep fatal for the uncorrected, fatal and
  safe-state levels, never a missed one (not provoked by a test); comparing the cores'
  core-domain fault-class counts instead would remove it (needs a new elm_core output).
- Lockstep: state without a reset value (CSRs such as ``sscratch``, ``stvec``) differs between
  the copies after power-up; a read of it before its first write, by software or the debugger,
  is a lockstep mismatch (found by the DMI test on ``rand_2`` and ``dbg_regs``; the test program
  ``ls_dbg_csrs`` writes that state first).
- Lockstep: the isolation at the grant drops port set A's valids, possibly before their
  handshake (an AXI rule broken; ``lockstep.mgmt.iso`` does not apply the memory model's
  protocol check after the grant, and core A, which takes the grant too, raised a valid in only
  2 of the 4,000 checked cycles). After a core's own fatal the two copies may step apart in the
  safe-state sequence (not tested). Port set A's interrupt lines pass two more flops than in the
  single-core top. In the fault tests the bench turns the assertions off at the first differing
  output (Verilator applies ``$assertoff`` to the whole model).
- Debug Module: ``req_ready`` of the DMI is high while the Debug Module is in reset, so a
  request taken then is lost (the lockstep bench starts the transport model on the top's
  synchronized reset to avoid it); not changed.
- TAGE (TAGE direction predictor chapter): an F3 override costs an F3 correction, and a branch
  that only TAGE predicts taken gets no resume-buffer entry (entries are allocated by the F1
  prediction, the base table's): resume-buffer hits 4 of 2,059 mispredicts on
  ``app_tage.perf_mispredict`` (948 of 2,014 with gshare) and 583 of 2,228 on
  ``app_tage.perf_sort_hash`` (1,073 of 2,224): TAGE stays slower than gshare on both kernels.
  With the tagged components read in F1 the final direction comes in F2 and cannot serve the F1
  prediction (the F1 alternative measured on the earlier flip-flop tables is in the TAGE
  direction predictor chapter). No loop predictor or statistical corrector.
- TAGE: the front end's synthesis figure (+293.1 ps, chapter Physical design and timing, section
  Front end with TAGE) is of the sources before the front-end split and the chased-packet input
  of ``elm_tage`` (no logic change expected; not run again on the final sources). After
  ``repair_design`` 36 electrical violations remain (``sta_wc_rep_drv.rpt``): the eight
  write-mask bits of the tagged RAMs each drive 48 macro pins (the four components share the
  update's mask; 240 fF against 46 to 92 fF, slew up to 1.7 ns, on the worst
  register-to-register path of +403.8 ps), and the BTB's ``u_btb.t1_set_q`` (slew 618 ps against
  320 ps). A mask per component (12 pins a bit) is not built.
- TAGE: the useful bits (8,192) stay in flip-flops with a 1,024-way read select per component
  in the update stage (each component's 2,048 bits are below the RAM wrapper's macro
  threshold); the periodic reset clears them in one cycle.
- RAM wrapper: the write-mask option of ``elm_ram_1r1w`` is simulated in its flop view by
  ``tage.unit`` only; ``common.ram`` and ``common.ram_macro`` have no masked instance, so the
  macro view's mask wiring is not simulated.
- TAGE: a branch without a prediction record does not update the predictor: the branches of
  a packet resumed from the resume buffer (960 of 8,197 updates on ``perf_mispredict`` with the
  final direction in F1), of a packet that F3 corrects after F1 gave it no history bit (a
  branch the BTB does not know yet), and of a packet whose record a packet 32 history
  positions younger replaced before the branch's checkpoint was taken (``PERF tage: ...
  no_record``).
- ``elm_core_app_tage`` is in ``make lint`` but not in ``make elab`` (``make elab`` passes for the
  Application and Management tops). Programs of the suite still
  not run on the TAGE top: the perf kernels other than ``perf_sort_hash``, ``perf_mispredict``,
  ``perf_load_use``, ``perf_stream`` and ``perf_daxpy``; ``rand_su_3..4``, ``rand_vm_2..3``,
  ``rand_vmp_2..4``, ``rand_amo_*``, the bus-error, reset, back-pressure and latency variants,
  the debug, mutation and coverage-closure programs other than ``cov_vm_faults``, the
  coherence programs other than ``rand_3_snoop`` and ``coh_pf_snoop_queue``, the safety programs
  other than ``dc_inj_spike``, ``isa_misaligned_fault`` and ``vm_misaligned_fault``.
- The JAL and branch far-target fault has no Spike-compared test: no configuration can run
  code within a JAL's reach of the top of the 40-bit space (no memory region there, and Sv39
  addresses stay 2^38 from it), and the runner's Spike memory map is fixed.
- Next-page prefetching: the DTLB's lookup port has no miss-free lookup, so a prefetch lookup
  that misses makes the DTLB ask the MMU for the entry like a demand miss (an identity fill
  or a walk without A/D update; a demand miss right after waits for it), and a parity error
  found by a prefetch lookup is recorded as the DTLB's corrected error (a ``probe_i`` qualifier
  on ``elm_tlb`` would remove this; not built). Next-page prefetching is tested in the
  Application configuration only (the Management prefetcher does not train on the loop); the
  D-cache unit testbenches tie its port off.
- A bit injected into an L2 TLB, walk-cache or micro-TLB tag field can leave an entry that
  no lookup matches, which is never reported.
- ``vm_misaligned_fault`` and ``isa_misaligned_fault`` are self-checking, not compared with
  Spike (Spike traps on every misaligned access).
- The top-level memory checker bounds a load's perform time by its dispatch, not by the
  cycle it performed, so a stale value inside that window is caught only through the order
  of same-address loads; it does not model core stores into the agent's lines (the programs
  have none).
- The rename unit testbench generates no FP registers (the FP class is checked by the
  top-level programs only).

Failing tests
-------------

A suite line named here as ``test:<name>`` fails today; the suite reports it as a known issue
(``KNOWN``) and it does not fail ``make test``.

- ``test:app.target_ipc``: IPC on the sort-and-hash kernel below the requirement's 1.6
  (``TARGET ipc 1.192 >= 1.6 MISSED``; section Missed targets).
- ``test:app.target_stream``: streaming loads against the 30-cycle memory model below the
  requirement's 12 B/cycle (``TARGET bytes_per_cycle 10.143 >= 12 MISSED``; section Missed
  targets).

Weaknesses
----------

- Hardware A/D update: the D bit is set when the store translates at the ROB head, before it
  retires (the privileged specification allows it: the store is no longer speculative and
  the update sequence may be interrupted), so an interrupt taken in that window leaves D set
  for a store not performed; fetches set A speculatively (allowed for A; the architecture
  asks for updates at the ROB head only). A misaligned store that sets D on its first page
  and faults on its second is not tested.
- An uncorrectable ECC error on a PTE read becomes an access fault of the walk, not cause 19;
  an access fault answer of a micro-TLB miss is used by the first lookup only, so a fetch
  whose lookup is dropped walks again (the page-fault answer is kept).
- D-cache: the fill hold of an atomic's line is bounded (32 cycles after the last beat): a
  fill that waits longer (the fill line buffer busy with a line whose dirty victim has no
  free write-back entry, an entry freed only by a B response the L2 may hold behind the
  snoop) is dropped by the snoop as before, and the atomic's progress is then left to its
  next refill (how often the bound expires is not measured). The first-lookup priority is
  not taken while a committed store to the same row waits in the merge buffer (stores go
  first), so a snoop may take the line again before the lookup (reasoned, not seen in a
  test).
- A committed store whose refill returns a bus error twice is dropped (reported with an
  uncorrected record and the bus-error interrupt): data loss on a repeated bus error.
- A tag parity error in a dirty D-cache line loses the line (uncorrected record, as the
  architecture's error table says); a flipped state bit of a clean line reads as Dirty and
  is reported as uncorrected; a double-bit error flag covers a 16-byte row, so a load of the
  row's good word takes cause 19 too. Tag injection ignores the double-bit setting (one
  parity bit cannot see two flips).
- The DTLB reports one parity event per cycle: when both address pipes find a bad entry in
  the same cycle, the second entry is invalidated and walked again without its own record.
- A response that never comes keeps its AXI ID quarantined until reset; with every ID
  quarantined the BIU stops and the watchdog raises fatal.
- The fault-class counts cross bit by bit in Gray code: ``syn/elm_core.sdc`` bounds every
  crossing path by ``set_max_delay -ignore_clock_latency 2500`` (one core period; OpenSTA has
  no bus-skew constraint). Checked on a synthesized ``elm_safety`` (Management, ``make -f
  syn/syn.mk synth TOP=elm_safety CFG=mgmt``): the nine bits reach their first stages 97 to
  116 ps after the core edge (19 ps of skew, +2344.2 ps against the bound), every
  synchronizer's first-to-second stage path 93.5 ps against its 500 ps bound; not checked on
  a stitched core or after placement.
- A squashed younger instruction can consume an armed injection (software re-arms); a device
  load with an ECC-flagged base register may reach the bus before the refetch (not tested);
  a flagged store-data operand completes in the ROB one cycle after the data leaves (the
  store cannot retire in between; not tested on its own).
- ``mcycle`` stops while the core clock is gated in WFI; ``fault_fatal_o`` now rises again for
  a later fatal event (after its acknowledge), which no test exercises.
- D-cache: the tag array (24 Kbit in the Application configuration) is held in flops, not
  behind the RAM wrapper: it is read by both load pipes and the controller in the same
  cycle, and the architecture keeps multi-ported structures in flops (one-port macros would
  need three copies). The D-cache does not forward from the merge buffer: a load to a
  set and bank with a store in the merge buffer waits for it.
- The Application SSIT (7,168 bits) is in flops, in two banks of 3,584 bits: four reads and
  two writes per cycle rule out a one-read one-write RAM. A uop whose SSIT entry is valid
  but whose set has no store in flight loses one cycle after allocation when it was ready.
- MMU: a DTLB port that misses on a third page while both miss slots are taken replays; an
  L2 TLB fill takes two of its lookup slots (one-port RAM); a micro-TLB 4 KB entry is removed
  by an SFENCE.VMA of any address in its 1 GB region (it may be the splinter of a superpage,
  which the entry does not record; a superset the specification allows); the L2 TLB holds
  1024 4 KB entries and, in arrays of their own, 128 2 MB and 16 1 GB entries (the
  requirements' 1024 entries are the 4 KB array; Management 64, 8, 8) so that every page size
  is looked up in one cycle; ``mmu.mgmt``'s random phase was lengthened from 60,000 to 80,000
  cycles with its thresholds unchanged (with the new timing, seed 2 reached 286 of the 300
  translated answers its cover asks for); SFENCE.VMA flushes more of the L2 TLB than it must
  and the whole walk cache; an
  identity (Bare or M-mode) micro-TLB miss takes about 5 cycles through the MMU; PMP NA4 is
  not selectable with the 4 KB grain (it reads as NAPOT, as the privileged specification
  allows).
- I-cache: a wrong way prediction costs three cycles instead of one re-read.
- Square root takes one bit per cycle and neither divide nor square root ends early.
- A run of FP-to-integer results takes the multiplier/divider port's write slot every cycle,
  holding off that port's single-cycle uops and new multiplies meanwhile (in Management, with
  one integer port, every single-cycle uop): ``mgmt.perf_fp_to_int`` reaches 1.46 cycles per
  result, not 1.
- ``elm_fp_exu`` with the FP load bypass select and the load-cancel drop, and ``elm_issue`` with
  the FP store data's masks, have no Application synthesis figure of this release's change
  (Management: ``elm_issue`` +617.8 ps, ``elm_fp_exu`` +671.4 ps; Application ``elm_fp_issue``
  +1025.4 ps).
- Misaligned loads that cross a row use their pipe slot twice; bytes of one half that come
  from two different stores wait for the store buffer to drain; every SC and AMO refetches
  the younger instructions, LR is ordered as an acquire, and the reservation is cleared on
  every commit flush.
- menvcfg/senvcfg.FIOM is writable where Spike keeps it zero (checked by ``irq_s`` only); the
  counters have no per-mode filtering and no overflow interrupt.
- Events 12 and 13 of the counters count line refills requested on the bus, prefetches
  included (event 20 counts the D-cache prefetches alone).
- A resume-buffer target entry that is never prefetched stays reserved until the next
  I-cache flush.
- Module size against the guideline of about 600 lines of logic per module:
  ``elm_frontend.sv`` 757 lines (607 of logic, after the split into ``elm_fe_inflight``,
  ``elm_fe_f3`` and ``elm_fe_dir``), ``elm_dcache_ctrl.sv`` about 705 lines (the atomic
  forward-progress priority added to it), ``elm_mem_iq.sv`` 670 lines; ``elm_csr_file.sv`` is 657
  lines (519 of logic, after the trap CSRs moved to ``elm_trap_csrs``); ``elm_core`` is the
  top-level interconnect of the units (longer).
- Repeated code that ``duplicates --change --base d1034b0`` lists for this release: the Sv39
  page-table set-up, SFENCE and trap-handler sequences of the new assembly programs
  (``cov_pf_s``, ``cov_trap_deleg``, ``dbg_halt_walk``, ``coh_amo_progress``, ``cov_mshr_snoop``,
  ``dbg_tcontrol``) repeat those of earlier programs (a shared include would serve them), the
  test configuration's instance in ``tb_elm_core`` is a copy of the Management one with its
  own configuration, and the dispatch-after-kill assertion is written in both ``elm_issue``
  and ``elm_fp_issue``. Not changed.
- ``elm_issue``'s FP load wakeup registers (``ldf1_pdst_q``, ``ldf2_pdst_q``) duplicate the
  integer ones (``ld1_pdst_q``, ``ld2_pdst_q``); left for synthesis to merge.
- The coherence and D-cache probes of the testbench read internal net names of the D-cache,
  LSU and I-cache; renaming those nets breaks the testbench build.
