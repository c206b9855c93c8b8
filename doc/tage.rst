TAGE direction predictor
========================

A configuration whose ``BranchPredictor`` field is ``BpTage`` (``ElmCfgApplicationTage``, top
``elm_core_app_tage``) predicts conditional branches with ``elm_tage`` in place of
``elm_gshare``: a bimodal base table and four tagged components indexed by geometric lengths
of the global history and by a path history, after the TAGE predictor of A. Seznec and P.
Michaud ("A case for (partially) TAgged GEometric history length branch prediction", Journal
of Instruction-Level Parallelism, 2006). The BTB, the return stack, the resume buffer and the
fetch-address logic are those of the front-end chapter and work unchanged. The Application
and Management configurations of release 1 keep gshare. There is no loop predictor and no
statistical corrector: the base table and the tagged components are the whole predictor.

This chapter is the specification of the predictor: the RTL (``rtl/frontend/elm_tage*.sv``)
and the reference model of its unit testbench (``dv/unit/tage``) are both written from it.

Modules
-------

================== ============================================================================
Module             Function
================== ============================================================================
elm_tage_pkg       sizes, history lengths, the index, tag and fold functions, the choice of
                   provider and alternate, the counter arithmetic
elm_tage           top: reset sweep, F0 index and tag, the tables (base table banked by
                   parcel, one RAM per tagged component), F1 base and F2 final predictions,
                   prediction records and their checkpoint copies
elm_tage_hist      speculative global and path history, history ring, checkpoint copies,
                   restore on a flush, a mispredict, an F3 correction and a chased packet
elm_tage_update    update from the prediction record without a table read: entry writes,
                   useful bits, alternate-use counter, allocation, periodic useful-bit reset
================== ============================================================================

Sizes and storage
-----------------

================================ ==============================================================
Item                             Application with TAGE
================================ ==============================================================
base table                       256 rows x 8 parcels, 2-bit counters (4,096 bits)
tagged components T1 to T4       128 rows x 8 parcels each; entry: 9-bit tag and 3-bit counter
                                 (4 x 128 x 96 bits = 49,152 bits), one RAM per component
useful bits                      2 bits per tagged entry, in flops (4 x 1,024 x 2 = 8,192 bits)
history lengths T1 to T4         5, 12, 27, 64 conditional branches (ratio about 2.3)
path history                     16 bits (one per history bit), used up to the length of each
                                 component
total predictor storage          61,440 bits (60 Kbit); beside it 512 bits of history ring,
                                 8 x 80 bits of history checkpoint copies, the record table
                                 (32 x 68 bits = 2,176 bits), 8 x 65 bits of record
                                 checkpoint copies and the 4-bit alternate counter
================================ ==============================================================

The tables hold one entry per parcel in a row, as the gshare rows do: a row is indexed by the
16-byte packet, and the entry of parcel ``p`` predicts the conditional branch whose last parcel
is ``p``. One read of a row gives the predictions of every branch of the packet.

Bank and port plan (every table an ``elm_ram_1r1w``, one read and one write port):

* Base table: eight banks, one per parcel, of 256 x 2 bits, in flip-flops (4,096 bits, not
  above the RAM wrapper's macro threshold). Read port: the F0 lookup, data in F1. Write port:
  the update (the bank of the branch's parcel) and the reset sweep.
* T1 to T4: one RAM per component of 128 rows x 96 bits (eight 12-bit entries) with a write
  mask of one entry (``MaskW`` 8); in the ASAP7 view two ``fakeregfile_128x64`` macros each,
  eight in all. Read port: the F1 lookup at the row registered in F0, data in F2. Write port:
  the update (one entry, by the write mask) and the reset sweep (whole rows).
* Record table: 32 x 68 bits in flip-flops. Read port: the checkpoint take. Write port: the
  F2 record write, the invalidations and the reset sweep.

Each RAM has one read and one write port, so lookups (read ports only) and updates (write ports
only) never conflict and no update queue is needed: at most one conditional branch resolves per
cycle and its update writes at most one entry of each table. The tagged components have one RAM
each with a row of eight entries, so that the lookup reads one word per component and the update
writes one entry of it through the write mask: the tagged entries, 49,152 of the 61,440 bits,
are the eight macros, with no read select in logic beyond the wrapper's hold register. The
useful bits stay in flip-flops (2,048 per component, half the macro threshold; the update reads
them in U1 at a registered row), so the periodic useful-bit reset clears them in one cycle and
needs no background sweep.

Histories
---------

The global history ``h`` is the sequence of conditional-branch directions in the order of the
front end's history (the branches of a packet up to its taken instruction, as counted by F1 and
corrected by F3, exactly the bits that gshare's 12-bit history receives); ``h[0]`` is the most
recent. Each history bit has a path bit: bit 4 of the address of the packet whose branch it
is (the packet holding the branch's last parcel); ``p[0]`` is the most recent. A packet's
lookup history is the history before its own branches.

``fold(x, L, w)`` is the XOR of the ``w``-bit chunks of ``x[L-1:0]`` (chunk ``c`` is
``x[c*w +: w]``, the last one zero-extended). With ``a`` the packet address, ``L_t`` the
length of component ``t`` (1 to 4) and ``P_t = min(L_t, 16)``:

* base row: ``a[11:4]``;
* row of ``T_t`` (7 bits): ``a[10:4] ^ a[17:11] ^ fold(h, L_t, 7) ^ fold(p, P_t, 7)``;
* tag of ``T_t`` (9 bits): ``a[19:11] ^ fold(h, L_t, 9) ^ (fold(h, L_t, 8) << 1)``.

Prediction
----------

For parcel ``q`` of the packet, component ``t`` hits when the entry's tag equals the packet's
tag of ``T_t``. The provider is the hitting component with the longest history; the alternate
prediction is the direction of the next hitting component below it, else the base counter's
MSB. The provider's direction is its counter's MSB (counters 0 to 7, taken from 4). The
provider is newly allocated-like (weak) when its counter is 3 or 4. The final direction is:
the base counter's MSB when no component hits; the alternate prediction when the provider is
weak and the MSB of the 4-bit alternate-use counter ``use_alt`` is set; else the provider's
direction.

Pipelining:

* F0: the row and tag of each component and the base row from the fetch address and the lookup
  history; one read of every base bank. The component rows and tags and the MSB of
  ``use_alt`` are registered.
* F1: the base direction of each parcel goes to the F1 prediction (the next-fetch address path
  sees only the base table's read data, as with gshare). One read of every tagged component at
  the registered row: the RAM address comes from a register, not from the next-fetch address
  path. ``elm_tage`` also gives, per parcel, the base counter weakly not taken (1), used for
  the target prefetch of the front-end chapter. The base row read is registered for F2.
* F2: from the components' read data, the registered tags and base row: the final direction of
  each parcel (tag compares, provider, alternate) and the final direction weakly not taken
  (not taken, from a provider counter of 3 or 4, or from a base counter of 1 without a
  provider); the prediction record (next section) is written. The final directions wait for
  the packet's I-cache response in a FIFO of the front end beside its request bookkeeping
  (``elm_fe_dir``): pushed in F2, popped by the response, falling through when the response
  comes in the packet's F2 cycle (the earliest), dropped with the bookkeeping on a kill.
* F3: the F3 scan uses the final directions; where they differ from the F1 prediction of a
  branch that decides the packet's path, F3 redirects fetch (the F3 correction of the front-end
  chapter). The override therefore costs the F3 correction's bubble (two cycles more than an F1
  redirect) on those packets.

Speculative history and its repair
----------------------------------

``elm_tage_hist`` keeps the history as a ring of 256 entries (direction and path bit) written
at a position counter ``head`` (8 bits), and the last 64 directions and 16 path bits in two
shift registers for the lookup. A packet's history position (the ``head`` of its lookup) is
what the front end carries for it in the front-end state's history field in this
configuration (the field is opaque to the back end): in the request bookkeeping, the fetch
queue, the checkpoint and the resume-buffer packet. Updates follow the front end's history
exactly:

* F1 predicted packet: its ``n`` history bits (zeros, the last one 1 when the taken
  instruction is a conditional branch) are written at ``head``; ``head`` advances by ``n``.
  The lookup of the request accepted in that cycle has the packet's BTB-known branches
  shifted in as not taken, or, when the front end's next-fetch predictor gave that request
  (front-end chapter, Next fetch), the entry's count with its taken bit last
  (``f1_fwd_t_br_i``), which equals ``n`` and the taken bit when F1 agrees (a request next to
  a disagreeing F1 is dropped). The unit testbench ties the forwarded taken bit to zero.
* F3 correction: the bits of the F3 packet (``n_br``, ``taken_is_br``) are written at the F3
  packet's position, ``head`` is that position plus ``n_br``; the shift registers are reloaded
  from the ring at the packet's position and shifted.
* Chased packet (the restart chase of the front-end chapter: a packet queued from a capture
  slot without a lookup; ``elm_tage`` takes it; the front end chases in this configuration
  since the stale-slot rule of the front-end chapter, see Measured): its ``n_br`` bits (``taken_is_br`` last) are written at ``head``,
  ``head`` advances by ``n_br`` and the shift registers are shifted; the lookup of the request
  of that cycle (fetch behind the chased packet) has them. The packet's history field is the
  ``head`` before them. No F1 prediction or F3 correction is in a chase cycle (the chase drops
  F1 to F3).
* Checkpoint taken: the 64 directions and 16 path bits below the branch's packet position are
  copied from the ring into the checkpoint's copy.
* Mispredict: from the checkpoint copy, ``br_before`` zeros and the branch's resolved
  direction (conditional branches only) are shifted in, then on a resume-buffer hit the
  resumed packet's bits; ``head`` becomes the position after them; the ring gets the same bits.
* Flush: history and ring cleared, ``head`` zero (as gshare's history is cleared).

The ring holds every position a live packet may still read: at most 12 packets are between F1
and rename (fetch-queue entries and the stages around them), 96 history bits, plus the 80
bits below the oldest, fewer than 256. A branch in the back end keeps its checkpoint copy and
needs no ring entry.

Prediction record
-----------------

The lookup's provider and alternate travel with the branch to its update, so that the update
reads no table. The record of parcel ``q`` of a packet, formed in F2 from the rows read: ``hit``
(some component hits), ``prov`` (the provider, 2 bits), ``ctr`` (the provider's counter, else
the base counter), ``alt`` (the alternate prediction) and ``final`` (the final direction): 8
bits, 64 per packet.

* F1 predicted packet: in its F2 cycle its record is written into the record table (32
  entries, ``elm_ram_1r1w``) at index ``pos[4:0]`` of its history position ``pos``, with
  ``pos[7:5]`` and a valid bit. A packet with an F3 correction in its F1 cycle writes none (the
  correction drops it, and may have invalidated the entry of its position in that cycle).
* The entry at a position is invalidated (valid bit 0) on a mispredict with a resume-buffer hit,
  at the resumed packet's position (the resumed packet was not looked up with its history), for
  a chased packet at its position (likewise), and on an F3 correction of a packet to which F1
  gave no history bit (no conditional branch the BTB knows up to its F1 taken instruction), at
  its position: a younger packet at the same position may already have written its own record
  there. An invalidation takes the write port before an F2 write in the same cycle (that F2
  packet is dropped by the mispredict or the correction).
* Checkpoint take: the entry of the branch's packet (its history field) is read; the next cycle
  the checkpoint's copy holds the packet's 64 record bits and is valid when the entry is valid
  and its ``pos[7:5]`` equal the packet's (an entry replaced by a packet 32 positions younger
  is not taken). A branch does not resolve in the cycle after its checkpoint take.
* The resolving branch reads the record of its last parcel from its checkpoint's copy.

A packet's record is written (F2) before any of its branches reaches rename and stays until a
packet at the same position replaces it: at most 12 packets are between F1 and rename, and
positions advance by one per history bit, so a replacement before the take needs more than
32 history bits in those packets; it is detected by the position check.

Update
------

Every resolved conditional branch (``br_update_i`` with ``cf == CfBranch``, not in a flush
cycle) with a valid record updates the predictor with its resolved direction ``taken``, the
address of its last parcel, the lookup history of its packet (its checkpoint copy) and its
record; a branch without a valid record does not update (and is not counted for the
useful-bit reset). U0 (the resolution cycle): its base row, component rows and tags are
computed and registered with the record. U1: from the record (``pd`` the MSB of ``ctr``, weak
when ``ctr`` is 3 or 4) and the useful bits as they are in U1, it writes:

1. With a provider: the provider's entry gets the packet's tag and ``ctr`` moved toward
   ``taken`` (saturating at 0 and 7). When the provider is weak and ``pd`` differs from
   ``alt``, ``use_alt`` moves up when ``alt`` equals ``taken``, else down (saturating at 0
   and 15). When ``pd`` differs from ``alt``, the provider's useful bits move up when ``pd``
   equals ``taken``, else down (saturating at 0 and 3).
2. Without a provider: the base counter becomes ``ctr`` moved toward ``taken`` (saturating at 0
   and 3).
3. Allocation when ``final`` differs from ``taken`` and the provider (none counts as 0) is
   below T4: among the components above the provider, the lowest one whose entry has useful
   bits 0 gets the entry: tag of the packet, counter 4 when ``taken`` else 3, useful bits 0.
   When none has useful bits 0, the useful bits of all of them are decremented.
4. Useful-bit reset: the updates are counted (13 bits); at every 8,192nd update, after its own
   writes, the most significant useful bit of every tagged entry is cleared, at the next
   8,192nd the least significant one, alternately.

The writes take effect at the end of U1: a lookup whose F0 is in U0 reads the entries before the
update; one whose F0 is in U1 reads the base counter before it and the tagged entries (read in
F1) after it. The counters written are those read at the lookup moved by one: an update that
follows another to the same entry before the first one was seen by a lookup of the branch writes
over it (the usual behaviour of an update from carried prediction data). One branch resolves per
cycle at most, so one update per cycle needs no queue, and the tables' read ports serve only the
lookups: an update never takes a fetch cycle (the tagged entry is written through the write mask
of its component's RAM, without a read of the row).

Reset
-----

After reset the tables are written one row per cycle (256 cycles, fetch stopped; a tagged row
with all eight entries at once): base counters 2 (weakly taken), tagged entries tag 0 and
counter 4; the record-table entries are
invalidated and the checkpoint copies marked invalid; the useful bits are cleared, ``use_alt``
is 8 and the update count 0.

Verification
------------

``dv/unit/tage`` drives ``elm_tage`` with random branch streams and with streams recorded from
Spike logs of top-level programs, and compares, against a reference model written from this
chapter, the predictions of every parcel of every packet looked up and every table entry,
useful bit and the alternate counter after every update; the model forms the record of each
lookup from its own tables and updates from it, with the record rules above (no record for a
packet that F3 corrects after F1 gave it no history bit). The testbench plays the front end's
stages: the base directions are read in F1, the final ones in F2, the F3 correction and the
checkpoint takes follow from the cycle after F2 (the reference model itself has no timing and
was not changed when the tagged read moved to F1). Mispredicts, flushes, F3 corrections and
chased packets are driven so that the history repair is checked through the predictions;
resolutions in back-to-back cycles run next to lookups. At the top level the ``app_tage.*``
lines of the suite run programs on ``elm_core_app_tage`` compared with Spike.

Measured
--------

Mispredicts per 1,000 instructions (all mispredicts of the window, ``PERF resume_buffer``) and
IPC, gshare (``app.*`` lines) against TAGE (``app_tage.*`` lines) of ``make test``. Window:
the kernel between the two reads of ``mcycle`` for the perf programs (``PERF <test>``), the
whole run for the random programs (cycles of ``PERF cpi_stack``, instructions retired by
Spike). Both columns were measured on this design (the TAGE model was built from the RTL of
this chapter before the weakly-not-taken output and the record counts of the probe were
added).

================= ============ ============ ========== ==========
Program           MPKI gshare  MPKI TAGE    IPC gshare IPC TAGE
================= ============ ============ ========== ==========
perf_sort_hash    32.23        32.29        1.156      1.122
perf_mispredict   46.83        47.87        0.880      0.811
rand_1            71.33        72.00        0.331      0.337
rand_2            71.26        72.91        0.316      0.325
rand_3            65.44        72.40        0.315      0.320
rand_4            69.14        69.49        0.295      0.302
rand_5            61.29        63.92        0.313      0.317
rand_6            71.59        72.32        0.291      0.299
================= ============ ============ ========== ==========

The directions of these programs are mostly data-dependent (hashed and random values), so
TAGE removes few mispredicts. With the update from the carried record no update takes a
fetch cycle: the cycles without a fetch request in the kernel window (``idle_fetch`` of
``PERF resume_buffer``) are 5 on perf_mispredict (8,191 with the update read of the previous
design, 8 with gshare) and 2,335 on perf_sort_hash (16,668 before, 2,456 with gshare). TAGE's
IPC stays below gshare's on the kernels because resume-buffer hits fall (perf_sort_hash: 583
of 2,228 mispredicts against 1,073 of 2,224; perf_mispredict: 4 of 2,059 against 948 of
2,014): entries are allocated by the F1 prediction (the base table here), an F3 override
drops the entry of its packet, and a branch that only TAGE predicts taken gets none.

The alternative of using the final direction in F1 (the tag compares and the provider choice
in the next-fetch address path, no override) was run on a copy of the design with the tables
banked by parcel in flip-flops: perf_sort_hash MPKI 31.82, IPC 1.167, 992 resume-buffer hits
of 2,196 mispredicts, 22 F3 corrections (3,069 with the base direction in F1); perf_mispredict
MPKI 47.87, IPC 0.870, 960 hits of 2,059, 11 F3 corrections; rand_1 to rand_6 IPC 0.337,
0.327, 0.319, 0.303, 0.320, 0.299. With the tagged components in RAM read in F1 the final
direction comes in F2, so this alternative is not open to the design.

Tables in RAM and the restart chase (``app_tage.*`` lines with the window above, one run
each): "banked" is the design before the tagged components moved into RAM (tables banked by
parcel in flip-flops, lookup of every table in F0), "RAM" this chapter's design (the tagged
components read in F1), "RAM + chase" the same with the front end's restart chase switched on
for TAGE (a build of the front end with its chase enable set; not the design).

================= ======= ======= ======= ====== ====== ======
Program           MPKI    MPKI    MPKI    IPC    IPC    IPC
                  banked  RAM     RAM +   banked RAM    RAM +
                                  chase                 chase
================= ======= ======= ======= ====== ====== ======
perf_sort_hash    32.27   32.26   32.60   1.123  1.123  1.171
perf_mispredict   47.87   47.55   47.55   0.811  0.814  0.869
rand_1            72.00   72.00   73.00   0.337  0.337  0.336
rand_2            72.91   72.91   72.91   0.325  0.325  0.325
rand_3            72.40   72.40   72.05   0.320  0.320  0.320
rand_4            69.84   69.84   69.84   0.302  0.302  0.302
rand_5            63.59   63.59   63.59   0.317  0.317  0.317
rand_6            71.96   71.96   71.59   0.300  0.300  0.300
================= ======= ======= ======= ====== ====== ======

Kernel cycles: perf_sort_hash 61,473, 61,473 and 58,956; perf_mispredict 53,017, 52,839 and
49,477. The read of the tagged components one stage later changes nothing on the kernels'
paths (the final direction is used in F3 either way); the chase serves 1,889 restarts with
3,087 chased packets on perf_sort_hash (2,041 and 4,080 on perf_mispredict), but the branches
of a chased packet have no prediction record and do not train (``no_record`` of ``PERF tage``:
2,789 of 15,312 updates on perf_sort_hash, from 529; 2,043 of 8,197 on perf_mispredict, from
4). The random programs have few chase steps (2 to 4). On the Sv39 kernel
(``app_tage.kernel_sv39``) the chase made the run 1.9 times longer: 109,812 cycles against
57,666, 8,888 mispredicts against 198, 8,710 restarts chased, 8,746 of 11,148 updates without
a record (gshare on the same kernel: 179 mispredicts, 2 restarts chased, ``app.kernel_sv39``).
The capture slots replay the directions of the fetch that captured them and are refreshed
only where a chase ends; with TAGE nearly every mispredict there was chased and mispredicted
again, which is consistent with a replayed stale direction whose branch never trains; the
mechanism was not traced then. It is the one the front-end unit testbench later found with
gshare (front-end chapter, Capture slots and the restart chase): a restart chased the slot of
the mispredicted branch's own packet, which predicts the branch the way it mispredicted, so the
mispredict repeated at every restart. With the restart skipping such a slot (and the next-fetch
predictor and the straddle chase of the same sources), the chase switched on for TAGE gives
``app_tage.kernel_sv39`` 196 mispredicts, 4 chased restarts and 57,199 cycles of the CPI
stack's window, as with the chase off (196 mispredicts, 57,199 cycles);
``app_tage.perf_sort_hash`` 59,626 cycles, IPC 1.157, MPKI 33.98 (chase off: 60,485, 1.141,
33.02); ``app_tage.perf_mispredict`` 45,417 cycles, IPC 0.947, MPKI 47.64 (chase off: 52,630,
0.817, 47.69). The chase is therefore on with TAGE (``ChaseEn`` of the front end's
``elm_rb_capture`` instance); measured with ``python3 dv/suite/run_suite.py --jobs 3
--build-threads 2 --build-jobs 1 --select '^app_tage\.'`` on a model of these sources, every
``app_tage`` test of the suite passing.

Timing
------

The next-fetch address path sees the base table only, as with gshare: the F0 address selects
the base banks' read word (flip-flops) and is hashed into the component rows and tags, which
end at registers. The tagged RAMs take their read address from those registers in F1 and
their write port from the U1 registers; their read data go through the tag compares and the
provider choice in F2 into the direction FIFO and the record table.

``make -f syn/syn.mk synth TOP=elm_frontend CFG=app_tage NUM_CORES=1`` (slow corner, 2500 ps,
``sta_wc_rep_levels.rpt``, after ``repair_design``), run on the sources of this design with the
tagged components in RAM, before the front end was split into ``elm_fe_inflight``,
``elm_fe_f3`` and ``elm_fe_dir`` and before ``elm_tage`` took the chased-packet input (the
split moves logic between modules without changing it; the chase input is tied off with TAGE):
the unit meets 2500 ps. WNS +293.1 ps, TNS 0, no failing end point; the worst path is
``u_fetch_queue.head_q`` to ``dec_instr_o`` (32 levels, register to output, the same path as
the gshare front end's); register to register +403.8 ps, from the update's registered parcel
(``u_update.slot_o``) to the write mask of T1's macro (9 levels); input to register +513.2
ps, input to output +613.5 ps. 235,236 cells, 35,354.6 um2, ten ``fakeregfile_128x64`` (eight
of them the tagged components) and 32 ``fakeregfile_32x46`` macros; 30,236 flip-flops in the
unit, of which the TAGE arrays held in flip-flops are the useful bits (8,192), the base table
(4,096), the record table (2,176), the history ring (512), the history checkpoint copies
(728) and the record checkpoint copies (520). The run took 1 h 44 min wall time and 56 min
of user CPU time on a machine loaded about three times over (most of it in Yosys' ABC
mapping).

``repair_design`` left 36 electrical violations (``sta_wc_rep_drv.rpt``), among them the eight
write-mask bits of the tagged RAMs: the update's mask is the same for the four components, so
each bit drives 48 macro pins (240 fF against a limit of 46 to 92 fF, a slew of 1.7 ns on
the worst; it is the register-to-register path above). Giving each component its own mask
(the parcel mask AND its write enable) would cut that to 12 pins; not done here (it would need
another synthesis run to be measured). The others are the BTB's set register ``u_btb.t1_set_q``
(slew 618 ps against 320 ps) and its loads.
