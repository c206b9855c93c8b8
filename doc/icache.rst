L1 instruction cache
====================

Function
--------

``elm_icache`` (``rtl/icache/``) holds instructions for the front end. It is virtually
indexed and physically tagged, with 64-byte lines, a way predictor, predecode bits stored per
16-bit parcel, parity on tags and data, refill slots with next-line prefetch, and the ITLB
(``elm_tlb``, see the MMU chapter). Submodules: ``elm_icache_arrays`` (tag and data RAMs),
``elm_icache_lookup`` (the F2 stage: F2 registers, tag compare, way and parity checks,
decision, response and parity error event), ``elm_icache_miss`` (refill slots, prefetch, BIU
request), ``elm_icache_pq`` (pending queue and replay pointer). ``elm_icache_pkg`` holds the
data-row layout and its parity function, used by the F2 check and by the line fill.
``elm_icache`` itself keeps the array-port arbitration, the F1 register, the ITLB, the line
fill with its fault injection and victim choice, the valid bits and the way predictor, the
snoop engine and the tag-probe pipeline, and FENCE.I.

============================  =====================  =====================
Structure                     Application            Management
============================  =====================  =====================
Capacity, ways, sets          32 KB, 4, 128          8 KB, 2, 64
Set index                     VA[12:6]               VA[11:6]
Candidate sets of a PA line   2 (VA bit 12 unknown)  1
Tag RAM per way               128 x 45 (PPN+parity)  64 x 45
Data RAM per way and row      128 x 164              64 x 164
Valid bits (flops)            512                    128
Way predictor (flops)         128 x 2 bits           64 x 1 bit
Refill slots                  ``Cfg.IcacheMisses``   ``Cfg.IcacheMisses``
Pending queue                 4 entries              4 entries
ITLB                          16 entries             4 entries
============================  =====================  =====================

A data row is 164 bits: 128 data bits, 8 predecode parcels of 4 bits (``elm_pdc_t``) and
4 even-parity bits, each over 32 data bits and the predecode of the same two parcels. A tag
is the physical page number (PA[55:12], which includes PA bit 12 because the index uses VA
bit 12) with one parity bit. Every array is an ``elm_ram_1p``; each way has one data RAM
per row of the line (address bits [5:4]), so a fill writes a whole line of one way in one
cycle and a fetch enables only one bank of one way. Each RAM has its own address select and
write enable, driven by its own request term (a tag RAM: the fill of its way, else the read;
a data bank: its read select, else the fill), so that no net drives the macros of more than
one RAM (see the physical chapter: one shared select drove all 208 macro address pins of the
Application configuration). The valid bits and the way predictor are flops.

Pipeline
--------

F0
   Request (``ic_req_valid_i``/``ic_req_ready_o``), or a re-issued request from the pending
   queue. The way predictor (flops, indexed by the set) selects the way whose bank is read;
   all tag RAMs are read. The request enters the pending queue.
F1
   RAM access. ITLB lookup from the F1 address register. At the end of F1 the tags, the data
   row and the valid bits of the set are registered into F2.
F2
   ``elm_icache_lookup``: tag compare against the ITLB physical page number, parity checks,
   way check, decision and response (``ic_rsp_valid_o``, ``elm_ic_rsp_t``), two cycles after
   the request on a hit. Its outputs to ``elm_icache`` are the decision (response, hold,
   replay, and ``kill_o`` that drops F1 and F0), the slot allocation, the invalidation mask
   and way-predictor update of the F2 set, and the F2 address and physical line for the
   miss slots.

Responses are in request order and never back-pressured. On hits the cache returns one
16-byte packet per cycle (measured: 59,011 responses in 60,000 cycles in the Application
configuration with a 4 KB loop, the rest being the cold misses).

The F2 decision, in priority order: ITLB miss (``hit = 0``): replay. Page fault: fault
response with ``ExcInstrPage``. Access fault or a non-cacheable region: fault response with
``ExcInstrAccess``. Hit in the predicted way with good data parity: response. Hit in another
way: the way predictor is updated and the request is replayed (the re-read of the right
way). Otherwise a miss: if a refill slot holds the line, the packet is forwarded from it when
its row and the next row have arrived (the predecode of parcel 7 needs the first parcel of
the next row; for the last row of the line it is not needed), else the request holds in F2;
if no slot holds the line, a free slot is allocated and the request holds; with no free slot
the request replays.

Replay and hold
~~~~~~~~~~~~~~~

Every accepted request stays in a four-entry pending queue until answered; the request in F2
is always the queue head. When F2 holds or replays, the requests in F1 and the one issued in
F0 in the same cycle are dropped, and the queue re-issues them in order (a hold re-issues
from the entry after the head, a replay from the head). While re-issuing or holding,
``ic_req_ready_o`` is low. ``ic_req_ready_o`` depends only on flops: it is also low while
the array port is taken by a line fill, a snoop probe or a prefetch probe, and when the
queue is full. Cost: a wrong way prediction or an ITLB miss costs three cycles; a miss
answered from a slot is followed by a two-cycle gap before the next request reaches F2.

The queue and its replay pointer are ``elm_icache_pq`` (parameter ``Depth`` = 4, checked at
elaboration to be a power of two and at least 2). Its inputs are the push of an accepted
request with its address, ``ic_flush_i``, and the F2 decision (``pop_i`` for a response,
``hold_i``, ``replay_i``); its outputs, all from flops, are ``full_o``, ``replay_o`` (a
re-issue is in progress), ``rep_pend_o`` and ``rep_vaddr_o`` (the next entry to re-issue)
and the head address for the F2 ordering check. ``elm_icache`` decides the array port and
returns ``rep_go_i`` in the cycle the re-issued address enters F0; the pointer advances in
the same cycle. A hold or replay in that cycle takes priority and moves the pointer back to
the head (replay) or the entry after it (hold). A flush empties the queue and ends a replay;
a request accepted in the flush cycle becomes entry 0.

Array port
~~~~~~~~~~

One access per cycle, in priority order: line write of a complete refill, snoop tag probe,
prefetch tag probe, re-issued request, new request.

Misses, refill and prefetch
---------------------------

Each refill slot holds the physical line, the set index, the critical row, a line buffer of
four rows, per-row valid and bus-error bits and a ``no_fill`` flag. A slot sends one
``BiuRdLine`` request (critical row first, WRAP, tag = slot index, ``instr`` = 1, ``priv``
from the current privilege) through a request register. Beats are written into the line
buffer by their row index. After the last beat a slot with no error and no ``no_fill`` spends
one cycle in FillWait, in which the line is written (tag, four data rows with predecode and
parity computed from the line buffer, valid bit, way predictor entry); the victim is the
first invalid way, else a round-robin way. Every slot then stays one cycle in Drain, still
matching lookups, because a request whose arrays were read just before the write reaches F2
one cycle after it.

Next-line prefetch: when a demand miss allocates a slot and a second slot is free, no
prefetch is active and the next line is in the same 4 KB page (so its physical address is
the demand line plus 64), the second slot takes the next line. It first reads the tags of
its set on the array port and compares them two cycles later; when the line is present (or a
tag has a parity error) the prefetch is dropped, else the slot requests the line. This keeps
every line in at most one way of a set.

A bus error (``biu_rsp.err``) on a beat makes the forwarded response of that row a fault
(``ExcInstrAccess``); the line is not written.

Coherence and flushes
---------------------

``ic_flush_i`` drops every request accepted before it: the pending queue, F1, F2 and any hold
or replay are cleared, and no response appears for them. A request accepted in the flush
cycle itself is kept and answered. Refill slots are not affected: a refill completes and fills
the line.

Snoop invalidation (``snoop_inv_valid_i``/``snoop_inv_ready_o``): one snoop is accepted when
the snoop engine is idle. It marks ``no_fill`` on a slot holding the line (a line that has not
been written yet must not enter the cache, nor be forwarded from the slot), then reads the tags of every candidate set (two in
the Application configuration, one in Management) on the array port and, two cycles after
each read, clears the valid bit of every way whose tag matches or has a parity error. A fetch
whose array read happened before the invalidation may still return the old line; it is
ordered before the snoop.

FENCE.I: ``fencei_req_i`` clears all valid bits in one cycle and marks ``no_fill`` on every
slot; ``fencei_done_o`` pulses in the next cycle. Requests in flight are removed by the
commit flush that follows FENCE.I.

A slot with ``no_fill`` no longer answers lookups: its refill may have read memory before
the store that FENCE.I or the snoop orders, so forwarding its rows would return stale
instructions. A fetch of such a line in F2 (first pass or held) replays, and does not
allocate a second slot for the line, until the slot has received its last beat and drained;
the fetch then misses and allocates a new refill.

Errors
------

A tag parity error on a valid way, or a data parity error in the predicted way when it hits,
invalidates that way and raises one ``err_o`` event (``ErrSrcIcTag`` or ``ErrSrcIcData``,
``SevCorrected``, the line address, syndrome = bad-way mask and bad parity groups). The
request is then handled as a miss and the line is refetched (a good hit in another way is
used directly). Tag parity errors found by a snoop or prefetch probe invalidate the way (or
drop the prefetch) without an event.

Assertions
----------

Fetch request 16-byte aligned (the request is not held: F0 may change it while
``ic_req_ready_o`` is low); pending queue (``elm_icache_pq``) never over- or underflows, is
never pushed when full and re-issues only while replaying; the F2 request is the queue head;
an ITLB response exists for every first F2 cycle; at most one way hits; exactly one F2
decision per valid F2; a slot is allocated only when one is free (these four in
``elm_icache_lookup``); one array-port user per cycle; read and write never together on the
arrays; one-hot bank select; BIU request held and stable; refill beats only for waiting
slots; no two slots with the same line; at most one prefetch slot.

What was run
------------

Verilator ``-Wall`` and slang lint clean for both configurations (through a wrapper that
instantiates both), Yosys ``check -assert`` clean. A smoke test in the build folder (not committed)
with random fetch streams over 48 KB, a refill model with random latency, ready and
interleaving, bus errors, flushes, FENCE.I and snoops, checking order, data, predecode and
faults against a reference memory, passed in both configurations on several seeds with
assertions on and random initial state.

After the F2 stage moved into ``elm_icache_lookup``: ``make lint`` steps (Verilator
``-Wall`` and slang on both configurations, Verible format of the changed files) clean, and
the top-level tests ``app.`` and ``mgmt.`` ``isa_alu``, ``perf_sort_hash``,
``perf_mispredict``, ``rand_1`` to ``rand_3``, ``bus_err_fetch`` and ``safety.app.`` and
``safety.mgmt.`` ``icache_par``, ``ic_inj_spike``, ``ic_dbl_spike``, ``timeout``,
``timeout_late`` passed, with the figures of ``app.perf_sort_hash`` (61,717 cycles, 69,010
instructions) and ``app.perf_mispredict`` (branch to rename 6 cycles on each of 2,017
mispredicts) unchanged. The per-RAM address selects of ``elm_icache_arrays`` came later:
lint clean; a build-folder simulation (not committed) of the new and the previous module
side by side (flop view, 200,000 cycles of random reads and fills, never both in a cycle,
both configurations' geometries) gave identical tags and rows in every cycle (a copy with a
broken address select was caught); the same top-level tests passed again. Each of the 24
tests printed the same ``PERF`` lines (cycles, counts, branch-to-rename figures) as the same
test on a build of the sources before the split.

Fault injection
---------------

``inj_tag_i`` and ``inj_data_i`` (``elm_inj_t`` from the safety unit) flip bits of the next
line fill (at the set ``idx`` or any set): one bit of the stored tag, or bits of the first row
of the line (bytes 0-15; a double flips ``bitpos`` and ``bitpos + 32`` of the data bits, two
parity groups). ``inj_done_o`` pulses in the fill cycle. Tested by ``safety.*.icache_par``
and the Spike-compared ``safety.*.ic_inj_spike`` and ``ic_dbl_spike``.

Not built or not tested
-----------------------

* Fetch from an executable non-cacheable region is answered with an access fault.
* The tag probes read by snoops and prefetches do not report parity errors in ``err_o``.
* Sv39 translation (the ITLB answers a page fault when translation is on).
