Load-store unit
===============

``elm_lsu`` (``rtl/lsu/``) executes loads and stores: it allocates load-queue and store-queue
entries at dispatch, computes and translates addresses in ``Cfg.NumAddrPipes`` address pipes,
reads the D-cache, forwards store data to younger loads, detects memory-ordering violations,
holds committed stores in the store buffer until the D-cache takes them, and performs device
accesses at the ROB head.

Modules
-------

=======================  ===========================================================================
``elm_lsu``              top: queues, pipes, DTLB ``u_dtlb``, device unit, the unit's completion port
``elm_lsu_pkg``          entry formats, pipe payloads, update records, mask and alignment helpers
``elm_ldq``              load queue: allocation, state of every load, wakeup events, ordering marks
``elm_stq``              store queue and store buffer: addresses, data, commit, drain, completion
``elm_lsu_pipe``         one address pipe, stages M0 to M3
``elm_lsu_forward``      M1 store-queue search of one load (partial address compare, youngest pick)
``elm_lsu_replay``       picks of replay and write-back slots, ``mem_block_o``, three-cycle delay line
``elm_lsu_device``       device access sequencer (one at a time, single beat)
=======================  ===========================================================================

Structures and sizes
--------------------

=============================  ===============  ===============
structure                      Application      Management
=============================  ===============  ===============
load queue (flops)             32 entries       8 entries
store queue and store buffer   24 entries       8 entries
address pipes                  2                1
DTLB (``elm_tlb``)             32 entries,      8 entries,
                               2 ports          1 port
=============================  ===============  ===============

Both queues are circular with a wrap bit above the position. The sizes are not powers of two,
so pointers advance by compare and subtract, never by modulo. An entry is valid when its
position lies between head and tail; only the pointers are reset, entry fields are written at
allocation. The store queue has three pointers: head (oldest), commit (first uncommitted) and
tail; ``[head, commit)`` is the store buffer.

A load-queue entry holds the uop fields needed to replay and write back (ROB index, branch
mask, store-queue tail at dispatch, size, sign, destination), the virtual address, the physical
page number and row byte mask once known, a state (below), the MSHR it waits on, the store it
waits on, a 64-bit result (the doubleword holding the loaded bytes, from a refill beat or a
device response) and the refetch flags. A store-queue entry holds the ROB index, branch mask,
size, virtual address, physical page number, byte mask, device and fault flags, data in
register form, and the completed, in-pipe, device-sent and device-done flags.

Load states: ``LqIdle`` (issued by the issue queue, not yet through M2), ``LqInPipe`` and
``LqWbPipe`` (picked for a replay or a write-back slot), ``LqReplay``, ``LqMissWait``,
``LqWaitData``, ``LqWaitDrain``, ``LqDevWait``, ``LqDevPend``, ``LqResult``, ``LqDone``.

Dispatch and retirement
-----------------------

Uops with ``fu == FuLd`` take load-queue entries and ``fu == FuSt`` store-queue entries, in
slot order, from ``dis_valid_i``; ``ldq_tail_o``/``stq_tail_o`` and the free counts go to
dispatch (registered state, so the count never includes entries taken in the same cycle).
``FuAmo`` takes no entry: decode turns AMOs, LR and SC into illegal instructions for now.
A load's ``stq_idx`` is the store-queue tail at its dispatch; the stores older than the load
are the valid entries in ``[head, stq_idx)``. ``retire_i`` frees one load-queue entry per
retired load, in order, and commits at most one store per cycle (the commit pointer moves).

Address pipe
------------

``mem_issue_i`` and the injected replays share the M0 slot; ``mem_block_o`` keeps it free.

M0
  Address add ``base + sext(imm)`` (or the stored virtual address of an injected entry), the
  byte mask in the 16-byte row and the row-crossing check. Loads send ``dc_ld_req_o`` with
  ``vidx = address[11:0]`` straight from the adder. A load with an integer destination sends
  ``ld_wakeup_o`` (speculative: hit assumed).
M1
  DTLB request from the M1 register (the DTLB compares in M1 and registers its response for
  M2). ``elm_lsu_forward`` compares the load's row (address bits [11:4]) and byte mask with
  every older store whose address is known, including a store address written by any pipe's M2
  in the same cycle (bypass); device and faulting stores are no candidates on either path (M2
  does not forward from them, so a youngest such candidate would hide an older overlapping
  store). It picks the youngest candidate by parallel priority: the highest
  position below the load's ``stq_idx``, else the highest position above it (two leading-zero
  counts). It also records whether other candidates exist and whether they cover bytes that
  the youngest does not.
M2
  DTLB response, fault checks, ``dc_ld_tag_o`` (valid unless killed, faulting or device) with
  ``dc_ld_rsp_i`` in the same cycle, the full physical compare of the picked store, byte merge
  of store bytes and cache row, align, sign extension or NaN boxing. The result is written into
  the load queue and ``ld_cancel_o`` withdraws the wakeup when the load will not write back in
  M3. A store writes its translated address, byte mask, device and fault flags into the store
  queue.
M3
  Registered ``ld_wb_o`` (valid in M0 + 3) and ``complete_o[p]`` of the pipe; the store
  ordering check goes to the load queue (not for a store killed in that cycle).

Load-to-use is three cycles: ``ld_wb_o`` is valid three cycles after the load's
``mem_issue_i`` (measured in the smoke test).

Load outcomes in M2, in priority order:

================================================  ==================================================
condition                                         result
================================================  ==================================================
row crossing                                      complete with ``ExcLoadMisaligned``, tval = address
DTLB miss (``hit = 0``)                           ``LqReplay``
page fault / access fault, PMA not readable,      complete with ``ExcLoadPage`` / ``ExcLoadAccess``
misaligned device access
device region                                     ``LqDevWait``
youngest older store has no data yet              ``LqWaitData`` (replay when the data arrives)
bytes from two stores, or the youngest matches    ``LqWaitDrain`` (replay when that store leaves the
only on bits [11:0] while others overlap          store queue; all older stores have left by then)
every byte from the store                         write back, complete
D-cache ``nack``                                  ``LqReplay``
``hit`` with ``ecc_double``                       complete with ``ExcHwError``
``hit`` with ``ecc_single``                       as a hit: complete with the corrected row (the
                                                  D-cache scrubs the row in the background; a
                                                  replay would not end on a stuck-at bit)
``hit``                                           write back (store bytes merged), complete
``miss_ok``                                       ``LqMissWait`` on ``mshr_id``
none of these                                     ``LqReplay``
================================================  ==================================================

Misaligned accesses inside a 16-byte row are done in hardware (the byte mask and the aligner
span the row). An access that crosses a row raises the misaligned exception.

Refill, replay and write-back slots
-----------------------------------

A load in ``LqMissWait`` takes the refill beat whose index equals its bank (address [5:4]) and
whose ``mshr_id`` matches; a beat in the same cycle as the load's M2 is taken too. It keeps
the doubleword holding its bytes and goes to ``LqResult`` (a beat with ``err`` gives
``ExcLoadAccess``). A load that had store bytes merged, or that spans both doublewords of the
row, replays instead.

Entries in ``LqReplay`` or ``LqResult``, entries in ``LqMissWait`` that take their result
from the refill beat of the current cycle (beat with ``err``, or no store bytes merged and
no doubleword crossing), and stores that missed the DTLB, request a slot on
their home pipe (position modulo ``NumAddrPipes``, so the pipes pick in parallel with
``elm_age_arb``, oldest ROB index first, loads against stores by one more compare). A pick in
cycle t raises ``mem_block_o[p]``: the issue unit selects nothing for pipe p in t+1, so no
``mem_issue_i[p]`` arrives in t+3, and the entry is injected into M0 at t+3. An injected load
runs the whole pipe again; an injected result (``LqWbPipe``) sends a new ``ld_wakeup_o`` in
M0 and writes back from the held doubleword in M3, three cycles later. A load picked in the
cycle of its refill beat goes from ``LqMissWait`` straight to ``LqWbPipe`` with the beat's
doubleword written into its entry; its write-back is six cycles after the beat's broadcast on
``refill_o`` (pick, three cycles to M0, three to M3). An injection whose entry
was killed meanwhile is dropped. With two pipes, two refill write-backs can happen per cycle,
as many as the two loads of a 16-byte refill beat; the slots they take are taken from new
loads (see Streaming loads).

Streaming loads
---------------

Every load of a stream that misses uses its pipe's M0 slot twice (issue, then the refill
write-back), so two address pipes carry at most one missing load per cycle, 8 bytes per
cycle with 8-byte loads. A load holds its load-queue entry from dispatch to retirement:
with a 30-cycle memory (``+axi_fixed_latency=30``) ``perf_stream`` measured about 51 cycles
per entry (about 8 from dispatch to M2, 34 waiting for the beat, 5 in the write-back slot,
3 until retirement) when the integer issue queue was enlarged in a private build, so 32
entries of 8 bytes carry about 5 bytes per cycle. The Application configuration measured
3.6 bytes per cycle (mcycle 18130 for 64 KB): there the integer issue queue is full in most
cycles with the additions that wait for the loads, and dispatch stops on it.

Stores and the store buffer
---------------------------

Store data from ``std_issue_i`` is written into its entry (checked against the ROB index).
A store of x0 (source type ``RtNone``) gets no store-data issue from the issue unit: its entry
is allocated with the data (zero) already valid.
A store completes through the unit's completion port ``complete_o[NumAddrPipes]`` when address
and data are in, or at once with its address fault (``ExcStoreMisaligned``, ``ExcStorePage``,
``ExcStoreAccess``, tval = address); one store completion per cycle, oldest first. The same
port carries the refetch reports of loads; a pending report goes first (see Memory ordering).

The store buffer drains one store per cycle from the head: ``dc_st_req_o`` carries the row
address, the data placed in the row and the byte enables, held until ``dc_st_ready_i``.
``sb_empty_o`` is high when no committed store is left and ``dc_st_idle_i`` is high.

Memory ordering
---------------

Store to load: a store address written in M2 is checked in M3 against every executed load
(data taken from the cache or the store queue, or waiting on a miss) that is younger than the
store (the store lies in ``[head, load stq_idx)``) and overlaps it in the same row. Every such
load is marked; a marked load that completes sends its completion with ``refetch = 1``, and a
load already complete is reported through the unit's port. The ROB refetches from the load
at its head. So that a marked load never retires together with the store that marks it, the
store's completion reaches the ROB no earlier than the report: a store is not picked for
completion in the cycle of its own check (its marks are written at the end of that cycle), nor
while any refetch report is pending (the report takes the unit's port first). Loads in M1 in
the store's M2 cycle see the store through the bypass, so no window is left between the two
checks.

Load to load (snoop): ``snoop_inv_valid_i`` is registered; in the next cycle the oldest load
that has not taken its data and is to the invalidated line or of unknown address is found,
and every younger load to that line that holds its data (including one in M2 in that cycle) is
marked for refetch.

Device accesses
---------------

A load or store whose PMA says device is not sent to the D-cache. ``elm_lsu_device`` starts it
only when it is the ROB head (the load-queue head or the first uncommitted store, with
``rob_head_i`` equal to its ROB index) and ``sb_empty_o`` is high, one access at a time: one
``BiuRdWord``/``BiuWrWord`` request, exact address and size, data in the 16-byte row with
``wstrb``, tag 0. A device load completes from the response (``err`` gives
``ExcLoadAccess``) through a write-back slot; a device store completes when its write response
returns (``err`` gives ``ExcStoreAccess``), retires afterwards and then leaves the store buffer
without a D-cache request. ``dev_ld_pending_o`` is high from the request until the access
retires, or, after a flush while the access is out, until its response is absorbed.

Kill and flush
--------------

A mispredict kills every entry and pipe stage whose ``br_mask`` has the checkpoint; the killed
entries form a suffix of each queue, and the tail moves to the first of them (found by a
parallel compare of each entry with its predecessor). A resolution clears the bit everywhere.
Uops dispatched in the cycle of a mispredict that depend on it are not allocated. The outputs
of M3 and of the unit's completion port are gated by the kill of the current cycle. A flush
empties the load queue and the uncommitted part of the store queue (the tail moves to the
commit pointer) and clears the pipes and the delay line; committed stores survive. A device
access in flight at a flush still absorbs its response and drops its result.

Assertions
----------

* Load and store queue: no allocation beyond the free count, no retirement beyond the count,
  a retiring load is complete, dispatch indices equal the queue tails, at most one store
  commit per cycle, a committed store is complete and fault-free, store data only for a store
  in the queue.
* D-cache store handshake: valid held and payload stable until ready; only complete stores
  drain.
* Device: request held and stable until ready, one access at a time, no response without a
  request, ``dev_ld_pending_o`` high while an access is out.
* Store queue: an address result only for an entry the store owns (valid, same ROB index;
  the write is also gated by that check, as for the store data); the first killed entry is
  one-hot.
* Replay: no pick of an entry already in a pipe (load in ``LqInPipe``/``LqWbPipe``, store
  ``in_pipe``).
* Reservation: no ``mem_issue_i[p]`` three cycles after ``mem_block_o[p]``; an injection only
  into a reserved slot; never both in one slot.
* Forwarding only from a store older than the load.
* A DTLB response for every request of the previous cycle.

Assumptions on the D-cache
--------------------------

* A load's response (hit data or refill beats) includes every store the D-cache accepted
  from the store buffer before the load's M2 (the merge buffer forwards or the load is
  nacked).
* ``miss_ok`` is given only while the beat of the load's bank is still to come (or comes in
  the same cycle).
* The D-cache invalidates a snooped line in the cycle of ``snoop_inv_valid_i``; loads that read
  the array later miss.

Not yet built
-------------

* Store-set dependence prediction (SSIT and LFST, periodic clear): every load speculates past
  older stores of unknown address, and violations are repaired by refetch only.
* Misaligned accesses that cross a 16-byte row, a line or a page are not split: they raise
  ``ExcLoadMisaligned``/``ExcStoreMisaligned``.
* LR/SC and AMOs (decode makes them illegal), and the line reservation.
* FP loads do not wake their consumers speculatively; their ``ld_wb_o`` carries ``fp = 1``.
* A DTLB miss replays at once and again until the DTLB has the page (no wait for the fill).
