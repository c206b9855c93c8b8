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
``elm_lsu_pipe``         one address pipe: stages M0 to M3, their registers, M0, M1 and M3
``elm_lsu_m2``           M2 of one address pipe: faults, forwarding, merge, align, load outcome
``elm_lsu_forward``      M1 store-queue search of one load (partial address compare, youngest pick)
``elm_lsu_replay``       picks of replay and write-back slots, ``mem_block_o``, two-cycle delay line
``elm_lsu_device``       device access sequencer (one at a time, single beat)
``elm_lsu_amo``          LR, SC and AMOs at the ROB head through the D-cache atomic port
``elm_lsu_ssp``          store-set dependence predictor (SSIT and LFST)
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
allocation. The store queue has four pointers: keep, head (oldest), commit (first uncommitted)
and tail; ``[head, commit)`` is the store buffer and ``[keep, head)`` the drained stores kept
as forwarding sources (Drained stores as forwarding sources).

A load-queue entry holds the uop fields needed to replay and write back (ROB index, branch
mask, store-queue tail at dispatch, size, sign, destination), the virtual address, the physical
page number and row byte mask once known, a state (below), the MSHR it waits on, the store it
waits on, a 64-bit result (the doubleword holding the loaded bytes, from a refill beat or a
device response) and the refetch flags. A store-queue entry holds the ROB index, branch mask,
size, virtual address, physical page number, byte mask, device and fault flags, data in
register form, and the completed, in-pipe, device-sent and device-done flags.

Load states: ``LqIdle`` (issued by the issue queue, not yet through M2), ``LqInPipe`` and
``LqWbPipe`` (picked for a replay or a write-back slot), ``LqReplay``, ``LqMissWait``,
``LqWaitData``, ``LqWaitDrain``, ``LqWaitAddr`` (store-set wait), ``LqWaitHead`` (A/D
wait), ``LqDevWait``, ``LqDevPend``, ``LqAmoWait``, ``LqAmoPend``, ``LqResult``, ``LqDone``.

Dispatch and retirement
-----------------------

Uops with ``fu == FuLd`` take load-queue entries and ``fu == FuSt`` store-queue entries, in
slot order, from ``dis_valid_i``; ``ldq_tail_o``/``stq_tail_o`` and the free counts go to
dispatch (registered state, so the count never includes entries taken in the same cycle).
``FuAmo`` (LR, SC, AMOs) takes one entry in each queue: the load-queue entry carries the uop
to completion and write-back, the store-queue entry receives rs2 from the store-data port
(see LR, SC and AMOs).
The queues write each uop into the entry named by its ``ldq_idx``/``stq_idx`` from rename
(the tail plus the older loads or stores of its group; an assertion checks it against the
queue's own count), so that the branch kill of the cycle gates only the write.
A load's ``stq_idx`` is the store-queue tail at its dispatch; the stores older than the load
are the valid entries in ``[head, stq_idx)``, and its forwarding sources those in
``[keep, stq_idx)``. ``retire_i`` frees one load-queue entry per
retired load, in order, and commits at most one store per cycle (the commit pointer moves).

Address pipe
------------

``mem_issue_i`` and the injected replays share the M0 slot; ``mem_block_o`` keeps it free.

M0
  Address add ``base + sext(imm)`` (or the stored virtual address of an injected entry), the
  byte mask in the 16-byte row and the row-crossing check. Loads send ``dc_ld_req_o`` with
  ``vidx = address[11:0]`` straight from the adder; its valid comes from registers (the M0
  select and the uop's kind), without the kill of the cycle (Kill and flush). A load with an integer or FP destination
  sends ``ld_wakeup_o`` (speculative: hit assumed). The M0 fields come from the injection
  register when ``inj_valid_q`` is set and from ``mem_issue_i`` otherwise (the two are never
  valid together: the injection's slot is reserved), so the issue valid is not on the
  select of the fields. The wakeup is decided from those fields alone: not from the address
  add (the first pass of a row-crossing load wakes too, and M2 cancels that wakeup, since
  only the second pass writes back) and not from the kill of the cycle (Kill and flush).
M1
  DTLB request from the M1 register (the DTLB compares in M1 and registers its response for
  M2). A pipe whose M1 register holds no lookup uop (from registers: M1 valid and its kind,
  not the branch kill) lends its DTLB port to the D-cache prefetcher's next-page lookup
  (``pf_xlat_*``; the highest idle pipe, access type load, never at the ROB head): the answer
  in the next cycle (ok: hit, no page or access fault, PMA readable, cacheable, not a device;
  and the physical page) goes back to the prefetcher, never into the pipe's M2 (empty in
  that cycle). The virtual page of each M1 lookup is registered into ``dc_ld_vpage_o`` for
  the D-cache's M2 (the prefetcher's next virtual page); ``pf_xlat_flush_o`` passes the
  DTLB's SFENCE.VMA and flush to the prefetcher (D-cache chapter, Stride prefetcher). ``elm_lsu_forward`` compares the load's row (address bits [11:4]) and byte mask with
  every older store whose address is known, including a store address written by any pipe's M2
  in the same cycle (bypass); device and faulting stores are no candidates on either path (M2
  does not forward from them, so a youngest such candidate would hide an older overlapping
  store). It picks the youngest candidate by parallel priority: the highest
  position below the load's ``stq_idx``, else the highest position above it (two leading-zero
  counts). It also records whether other candidates exist and whether they cover bytes that
  the youngest does not.
M2
  ``elm_lsu_m2``: DTLB response, fault checks, ``dc_ld_tag_o`` (valid unless killed, faulting
  or device) with
  ``dc_ld_rsp_i`` in the same cycle, the full physical compare of the picked store, byte merge
  of store bytes and cache row, align, sign extension or NaN boxing. The result is written into
  the load queue and ``ld_cancel_o`` withdraws the wakeup when the load will not write back in
  M3. A store writes its translated address, byte mask, device and fault flags into the store
  queue.
M3
  Registered ``ld_wb_o`` (valid in M0 + 3) and ``complete_o[p]`` of the pipe; the store
  ordering check goes to the load queue. The three valids are registered with the kill of
  the M2 cycle and carry no kill of their own (Kill and flush).

Load-to-use is three cycles: ``ld_wb_o`` is valid three cycles after the load's
``mem_issue_i`` (measured in the smoke test).

Load outcomes in M2, in priority order:

================================================  ==================================================
condition                                         result
================================================  ==================================================
DTLB miss (``hit = 0``, no PMA)                   ``LqReplay``
A/D wait (``hit = 0`` with the entry's PMA: A     ``LqWaitHead`` (replay as the load-queue head,
clear, or D for an AMO, and not at the ROB head)  or once an instruction has retired)
page fault / access fault, PMA not readable,      complete with ``ExcLoadPage`` / ``ExcLoadAccess``
misaligned device access
device region                                     ``LqDevWait``
LR, SC or AMO (no fault)                          ``LqAmoWait`` (see LR, SC and AMOs)
predicted store older, without address            ``LqWaitAddr`` (replay when it is written)
youngest older store has no data yet              ``LqWaitData`` (replay when the data arrives)
bytes from two stores, or the youngest matches    ``LqWaitDrain`` (replay when that store leaves the
only on bits [11:0] while others overlap          store queue; all older stores have left by then);
(the youngest not a kept drained store)           with a kept drained store as the youngest, the
                                                  load takes its bytes and the rest from the cache
every byte from the store                         write back, complete
D-cache ``nack``                                  ``LqReplay``
``hit`` with ``ecc_double``                       complete with ``ExcHwError``
``hit`` with ``ecc_single``                       as a hit: complete with the corrected row (the
                                                  D-cache scrubs the row in the background; a
                                                  replay would not end on a stuck-at bit)
``hit``                                           write back (store bytes merged), complete
first pass of a split load, bytes taken           keep the bytes, ``LqReplay`` for the second
                                                  pass (instead of the write-back)
``miss_ok``                                       ``LqMissWait`` on ``mshr_id``
none of these                                     ``LqReplay``
================================================  ==================================================

Misaligned accesses inside a 16-byte row are done in hardware in one pass (the byte mask and
the aligner span the row). Accesses that cross a row, a line or a page are split; see
Misaligned accesses.

Refill, replay and write-back slots
-----------------------------------

A load in ``LqMissWait`` takes the refill beat whose index equals its bank (address [5:4]) and
whose ``mshr_id`` matches; a beat in the same cycle as the load's M2 is taken too. It keeps
the doubleword holding its bytes and goes to ``LqResult`` (a beat with ``err`` gives
``ExcLoadAccess``). A load that had store bytes merged, or that spans both doublewords of the
row, replays instead.

Entries in ``LqReplay`` or ``LqResult``, entries in ``LqMissWait`` that take their result
from the refill beat of the current cycle (beat with ``err``, or no store bytes merged and
no doubleword crossing), the load-queue head in ``LqWaitHead``, and stores that missed the
DTLB, request a slot on
their home pipe (position modulo ``NumAddrPipes``, so the pipes pick in parallel). The oldest
requester of each queue is its first requester from the queue head (the queues are in program
order: for every position, a wide OR of the requests between the head and it), and the load
and store winners are compared by ROB index. The requests and the pick come from registers,
without the kill or the flush of the cycle: an entry killed in the cycle of its pick is not
marked (the queues write no killed entry), the flush clears the delay line, and the injection
register drops the pick (its slot stays empty). A pick in cycle t raises ``mem_block_o[p]``: the
issue unit selects nothing for pipe p in t+1, so no ``mem_issue_i[p]`` arrives in t+3. The
pick goes through a two-stage delay line; in t+2 the pipe reads the entry from its queue into
its injection register (the entry must still be valid and in the pipe, and not be killed in
that cycle), and the entry enters M0 at t+3 from that register, so that M0 and
``ld_wakeup_o`` see a two-way select instead of a queue read. In the same cycle the pipe
registers whether an injected load is the load-queue head (the position before it is free or
holds the youngest load of the other lap, told by the wrap bits of the entries' indices); M0
sends that register as the D-cache request's ``oldest`` flag, and the bank arbitration lets
such a load win a bank over the other pipe's (D-cache chapter, Load pipeline), so that
younger loads never keep the load at the ROB head out of the data array. A load that waits
for the ROB head's A/D update does not replay ahead of it (``LqWaitHead``), so the replay
picks, which take the issue unit's slots, carry only loads that progress. A store that
waits for the ROB head's D update replays like a DTLB miss, so a store address replay takes a
pipe's slot at most every other cycle (the cycle after one, the pipe picks a load or
nothing): stores never keep the issue unit off a pipe for longer than a cycle, while the
access at the head may still wait in the memory issue queue. An injected load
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
Both picks (the store queue's first completable store from its head, the load queue's first
marked and completed load from its head; the queues are in program order, so these are the
oldest, found by one wide OR per position) read registers only; the port register takes the
winner without waiting for the kill of the cycle and registers that kill beside it (Kill and
flush).

The store buffer drains one store per cycle from the head: ``dc_st_req_o`` carries the row
address, the data placed in the row and the byte enables, held until ``dc_st_ready_i``.
``sb_empty_o`` is high when no committed store is left and ``dc_st_idle_i`` is high.

Drained stores as forwarding sources
------------------------------------

The D-cache does not forward from its store merge buffer: a load to the set and bank of a
row it holds is nacked until the row is written, and a load to a row written in the previous
cycle, or to a bank its controller uses (the read and the write of each store's
read-modify-write), is nacked too (D-cache chapter, Load pipeline). A load that reads the row
of a store just drained (the sort kernel's load of the element its last iteration stored)
would replay on these nacks although its bytes are known. So a drained store stays in its
queue entry as a forwarding source: ``[keep, head)`` holds up to ``KeepMax`` of them (4 with
24 entries, 2 with 8), they count as used entries in ``stq_free_o`` (never allocated while
kept), and the M1 search takes them as candidates like the older stores of the queue. They
are older than every store in the queue, so when the youngest candidate is one of them every
candidate is: the load takes the youngest's bytes and the others from the D-cache, whose
answer includes every drained store (data, or a nack while the merge buffer still holds
one), and it never waits for a drain (``LqWaitDrain`` waits for a store that is still to
leave). They are released, keep moving to head: when ``dc_st_idle_i`` is high (the merge
buffer is empty, every store it accepted is in the array); in the cycle of a snoop
invalidation (from then on another agent may write a line we wrote, and a kept copy would
be stale; a load whose M2 is in the snoop cycle still takes the value it may, our store
being the latest of the line); on a flush (fences, SFENCE.VMA, SC and AMOs flush or wait for
the empty merge buffer); and one by one, the oldest, when a drain would keep more than
``KeepMax``. Device stores, LR/SC/AMO entries and faulting stores are never candidates.
The MMU's A/D compare-and-swap through the D-cache's atomic port does not release them: a
load of a PTE word that a kept store wrote, after a walk set A or D in that word while the
merge buffer was still busy with other stores and before any flush, takes the store's bytes
without the A/D bits (a store to a PTE and an access through it without SFENCE.VMA in
between, within a few cycles). Not tested.

Memory ordering
---------------

Store to load: a store address written in M2 is checked in M3 against every executed load
(data taken from the cache or the store queue, or waiting on a miss) that is younger than the
store (the store lies in ``[head, load stq_idx)``) and overlaps it in the same row. Every such
load is marked; a marked load that completes sends its completion with ``refetch = 1``, and a
load already complete is reported through the unit's port. The ROB refetches from the load
at its head. So that a marked load never retires together with the store that marks it, the
store's completion reaches the ROB no earlier than the report: a store is not picked for
completion in the cycle of its own check (its marks are written at the end of that cycle), and
no store completion is taken while any refetch report is pending (the report takes the unit's
port first). Loads in M1 in
the store's M2 cycle see the store through the bypass, so no window is left between the two
checks.

Load to load (snoop): ``snoop_inv_valid_i`` is registered; in the next cycle every load to
that line that holds its data (including one in M2 in that cycle) is marked for refetch when an
older load has not taken its data and is to the invalidated line or of unknown address. The
older blockers of each entry are found in queue order (a wide OR of the blockers between the
head and the entry), without a ROB-age compare. The refetch report likewise picks the first
marked, completed load from the head.

Device accesses
---------------

A load or store whose PMA says device is not sent to the D-cache. ``elm_lsu_device`` starts it
only when it is the ROB head (the load-queue head or the first uncommitted store, with
``rob_head_i`` equal to its ROB index) and ``sb_empty_o`` is high, one access at a time: one
``BiuRdWord``/``BiuWrWord`` request, exact address and size, data in the 16-byte row with
``wstrb``, tag 0. A device load completes from the response (``err`` gives
``ExcLoadAccess``) through a write-back slot; a device store completes when its write response
returns (``err`` gives ``ExcStoreAccess``), retires afterwards and then leaves the store buffer
without a D-cache request. ``dev_ld_pending_o`` is high from the first cycle of the request
until the access retires (it is low in the cycle the registered retirement report shows the
access, the cycle after the retirement), or, after a flush while the access is out, until
its response is absorbed; while it is high the commit unit takes no interrupt, debug halt or
trigger, so the access is performed once. The request register loads in the cycle the access
starts: an interrupt, halt or trigger taken in that cycle flushes in the next, the first
request cycle, and the request is then withdrawn before it is presented, so the access is not
performed (it starts again after the trap, or after the halt).

Kill and flush
--------------

A mispredict kills every entry and pipe stage whose ``br_mask`` has the checkpoint; the killed
entries form a suffix of each queue, and the tail moves to the first of them (found by a
parallel compare of each entry with its predecessor). A resolution clears the bit everywhere.
Uops dispatched in the cycle of a mispredict that depend on it are not allocated. A flush
empties the load queue and the uncommitted part of the store queue (the tail moves to the
commit pointer) and clears the pipes and the delay line; committed stores survive. A device
access in flight at a flush still absorbs its response and drops its result.

Both come from registers (``br_update_i`` is registered in ``elm_exu``, ``flush_i`` in
``elm_commit``). In the unit they reach only short logic in front of registers: the kill
compare of each pipe stage's valid register (M1, M2, M3) and of the injection register, the
queues' entry write enables and tail pointers, and in M1 and M2 the DTLB request valid, the
queue writes, ``dc_ld_tag_o`` valid and ``ld_cancel_o`` (the stage's branch mask against the
registered resolution). They are not in front of any pick, search or output valid of
another unit's logic:

* The M0 access: ``dc_ld_req_o`` is sent without the kill of its cycle; ``mem_issue_i``
  arrives without it too (``elm_exu`` kills the uop up to I1 only). A load killed in M0
  reads the D-cache; the kill drops it at the M1 register, so its M2 sends no tag and the
  D-cache drops the access there (it acts on a load in M2 only with a valid tag): no MSHR,
  no prefetcher training, no load-queue write, no cancel. The M0 load wakeup
  ``ld_wakeup_o`` is sent without that kill. With it, the
  registered resolution went through ``elm_exu``'s kill of M0, this M0, the issue unit's
  wakeup and load cancel, rename's busy table and the dispatch into the issue queues'
  load-speculation masks in one cycle: the failing chain of the Management stitch (57 logic
  levels, -148.6 ps; physical chapter). Of the cuts considered (no kill on the wakeup; no
  same-cycle cancel in rename's dispatch; a later kill of M0), the wakeup without the kill is
  the cheapest and changes no cycle. With it, the chain of a partial Management stitch (the
  execution, load-store, issue, FP issue, FP execution and rename units real, the others
  register stubs) started at the base bypass of ``elm_exu`` (a write-back tag compare) and
  went through the address add and the row-crossing check into the wakeup (-32.3 ps): the
  wakeup no longer waits for the crossing check either (a crossing first pass wakes and is
  cancelled in M2, one replay of its consumers on a rare access); the same partial stitch then
  has no failing pair between those units (+245.5 ps between ``elm_exu`` and ``elm_issue``).
  A killed load wakes only uops younger than the killing branch (on a flush, uops that the
  flush removes), which the same resolution kills in every queue and stage; its register is
  free and is allocated again only after the front end has been redirected, later than the
  two cycles of recent load wakeups that dispatch compares against (an assertion of the
  issue units checks that no uop is dispatched then). A killed access costs a D-cache bank
  for one cycle (a pipe-1 load to the same bank in another set is nacked).
* M3: ``ld_wb_o``, ``complete_o[p]`` and the store ordering check are registered with the
  kill of the M2 cycle and carry none of their own cycle. A load killed in its M3 cycle
  writes its destination register, which the kill frees (it is allocated again only after
  the redirect, and every uop that reads it is killed by the same resolution, so a bypass
  that takes the value feeds only killed uops), and its completion reaches the ROB. A store
  killed in its M3 cycle marks only loads younger than itself, which the same resolution
  kills.
* The unit's completion port (stores and refetch reports): the picks read registers only
  and the port register takes the winner; the kill of the take cycle (the winner's branch
  mask against the resolution, or the flush) is registered beside it and drops the
  completion at the output. A store or report taken in the cycle of its kill is marked
  completed or reported in an entry that the kill frees, which allocation rewrites.
* The replay and write-back slot picks (Refill, replay and write-back slots) and the
  prefetcher's choice of an idle DTLB port read registers only.
* The store address of M2 goes to the M1 forwarding searches of all pipes (the bypass) with
  the stage's valid, not its live valid: a store killed in that cycle is seen only by loads
  younger than itself, which the same resolution kills. The store queue's write of the
  address keeps the kill.

The ROB's rules that these rely on (ROB chapter, Completion): a completion is accepted only
for an allocated entry (a distance from the head below the count) that the mispredict of
that cycle does not kill (the branch's ROB index older than the entry), and none in a flush
cycle; the entries killed by a mispredict or a flush are no longer allocated from the next
cycle, and are allocated again only by a dispatch after the redirect (no dispatch in the
mispredict or flush cycle, and the front end's restart takes at least three cycles to
rename). So the completion of a uop killed in its completion cycle is dropped by the ROB, and
no completion of the unit reaches the ROB after the cycle of its uop's kill (M3 and the port
register take the kill of the cycle before). The unit testbench accepts completions by these
rules (``+lsu_br``).

The load queue's state, the ordering checks and the triggers see only live M1 to M3 ops.

Timing
------

The Application units of ``d1034b0`` (physical chapter, Application units of d1034b0 and
Stitched cores of this release; ``make -f syn/syn.mk synth-core-units CFG=app``) had these
failing paths through this unit; each is listed with its cause, read from the pair table
(start, end, levels, the units crossed) and the RTL, and the change:

* ``elm_lsu`` alone, ``br_update_i`` to the completion register (49 levels, -419.2 ps) and
  ``u_ldq.head_o`` to it (register to register, -29.6 ps); ``elm_exu`` > ``elm_lsu``
  (-536.4 ps, 58 levels) and ``elm_commit`` > ``elm_lsu`` (-183.1 ps, 54 levels): the
  resolution and the flush killed the store queue's and the load queue's entries, the
  killed entries were taken out of the store completion pick (a ROB-age arbiter over the
  queue) and the report pick (a wide OR from the head), the pending report gated every store
  request in front of the arbiter, and the take (again gated by the kill of the winner)
  enabled the port register and the entries' completed flags. Now the picks read registers,
  the pending report gates the take after the pick, the kill is registered beside the port
  (above), and the store pick is the first requester from the queue head (a wide OR per
  position, as in the load queue) instead of the ROB-age compare tree (five compare levels
  with 24 entries).
* In the Management unit synthesis after the changes above (``make -f syn/syn.mk synth
  TOP=elm_lsu CFG=mgmt``), the branch resolution's worst path went through the kill of the M2
  store address, its bypass into the M1 forwarding search and the search's
  register (+905.7 ps, the worst path from ``br_update_i``). Now the bypass has the stage's
  valid (above).
* ``elm_commit`` > ``elm_dcache`` (-1,233.4 ps, 39 levels) and ``elm_exu`` > ``elm_dcache``
  (-1,113.6 ps, 38 levels): the flush and the resolution killed M0 in front of
  ``dc_ld_req_o`` valid, the D-cache's bank arbitration and the data macros' address and
  enable. Now the request's valid comes from registers (above).
* The flush went straight through to ``dca_resv_clear_o``, into the D-cache's reservation
  compare and its store ready (``resv_clear_i`` to ``st_ready_o``, 40 levels in the D-cache
  alone) and back into the store buffer's drain here: a commit-to-unit path through two
  units. Now ``dca_resv_clear_o`` is a register (LR, SC and AMOs).
* ``elm_commit`` > ``elm_exu`` (-535.6 ps, 62 levels): the flush killed ``ld_wb_o`` valid,
  which ``elm_exu`` compares in its bypass and register-file ECC check (an operand taken from
  a result bus is not counted) in front of its ECC completion register. Now ``ld_wb_o`` valid
  is a register.
* ``elm_exu`` > ``elm_exu`` (-357.1 ps, 61 levels, through the LSU's load wakeup): the path
  passes the unit only through M0's select of the injection register or the issued uop, the
  uop's kind and destination type into ``ld_wakeup_o`` (a few levels, registers of
  ``elm_exu`` and this unit as inputs); the wakeup's receivers are the issue units and
  ``elm_exu``'s registered load select. Not changed here.
* ``elm_lsu`` > ``elm_dcache`` (-596.5 ps, 28 levels, through ``elm_exu``'s base bypass): the
  load write-back register ``ld_wb_o`` data through ``elm_exu``'s M0 base bypass, this
  unit's address add and M0 select into ``dc_ld_req_o.vidx`` and the D-cache's data macro
  address, in one cycle as the load-to-use of three cycles asks; the data comes from a
  register here and the valid is no longer on the path. Not changed here; since then the
  D-cache's row select of a bank also takes pipe 1's bank bits and its registered ``oldest``
  flag (one gate more on this path; D-cache chapter, Load pipeline).
* ``elm_dcache`` > ``elm_lsu`` (-187.4 ps, 60 levels, the load response into the unit):
  ``dc_ld_rsp_i`` of M2 (combinational in the D-cache after its tag compare) through the
  load outcome into the load-queue entry and through the merge, align and extension into
  the write-back register. Not changed here.

Management unit synthesis (``make -f syn/syn.mk synth TOP=elm_lsu CFG=mgmt``, slow corner,
2500 ps, after ``repair_design``; slack of the worst path in ps, read from the run's
``sta_wc_rep_levels.rpt``, and from an OpenSTA report of the worst path from each named input
on its netlist as synthesized):

=====================  ========  ========  =======================================================
commit                 WNS       reg2reg   worst paths
=====================  ========  ========  =======================================================
``f941ef1``            +345.1    +743.0    ``br_update_i`` to the completion register (33 levels),
(as ``d0d7ccd``)                           ``u_ldq.head_o`` to it (register to register); from
                                           ``flush_i`` +447.9, from ``dc_ld_rsp_i`` +1,271.7
``ba7ba49``            +857.0    +1,290.2  ``dtlb_fill_i`` to ``dtlb_inj_done_o`` (14 levels, the
                                           DTLB's own input to output), ``dc_refill_i`` through
                                           the replay pick into the delay line (+924.3, 21
                                           levels); from ``br_update_i`` +1,034.5 (the M2 store
                                           bypass, changed in the next commit), from ``flush_i``
                                           +1,192.5, from ``dc_ld_rsp_i`` +1,286.3 (``ld_cancel_o``)
``8e2c04f``            +790.0    +1,150.2  ``dtlb_fill_i`` to ``dtlb_inj_done_o`` (14 levels),
                                           ``dc_refill_i`` into the delay line (+902.6, 23
                                           levels); from ``br_update_i`` +1,118.3 (the M2 tag
                                           valid, an output), from ``flush_i`` +1,192.5, from
                                           ``dc_ld_rsp_i`` +1,337.4 (``ld_cancel_o``)
=====================  ========  ========  =======================================================

Cells 87,954 and 11,139.0 um2 at ``8e2c04f``, 88,146 and 11,189.9 um2 at ``ba7ba49`` (87,478 and 11,086.9 um2 at ``f941ef1``, the
figures of ``d0d7ccd`` in the physical chapter, Stitched cores of this release). The
Application unit synthesis of these changes did not run (a heavy run that took the machine's
lock after the time allowed for it was stopped), so the Application figures above are still
those of ``d1034b0``.

Misaligned accesses
-------------------

An access whose bytes cross into the next 16-byte row (``split``; crossing a line or a page
is a special case of this) is performed as two row accesses, each translated by the DTLB:

* Loads take two passes through their address pipe. The first pass reads the first row
  (forwarding, cache, miss and replay as for any load), keeps its ``16 - offset`` bytes in the
  entry's ``data`` field, sets ``second`` and replays; the second pass reads the next row at
  ``lsu_next_row(vaddr)`` (its own translation, forwarding search and cache read), appends its
  bytes, extends and writes back. Each pass can take bytes from a different store (or part
  from a store and part from the cache), so a split load can draw on two stores, one per half;
  bytes of one half from two stores wait for a drain as for any load. ``exec`` and ``exec2``
  mark the two rows for the ordering checks (``paddr_hi2``, ``mask2``), and the snoop
  load-load check covers both lines. A miss in either pass replays that pass after the beat.
* Stores take one pass when both rows are in one page (``paddr_hi2 = paddr_hi``) and a second
  pass for the second page otherwise (``second``, requested like a DTLB-miss replay); the
  address counts as known (forwarding candidate, ordering check, completion) only after the
  last pass. The store buffer writes the two rows to the D-cache in order (``drain_lo``); the
  entry leaves with the second. Forwarding compares a split store's second row (its row + 1)
  too and reports which row matched.
* Faults are precise and taken from the pass that faults: the privileged specification
  (Machine Trap Value Register) has mtval/stval give the virtual address of the portion of a
  misaligned access that caused the fault, so a fault of the first pass reports the access
  address and a fault of the second pass the base address of the second row (the first byte
  of the second page), as the architecture's rule for a fault on the second page asks. A
  faulting split store writes no byte.
* A split or misaligned device access raises the access fault (either pass); a misaligned
  LR, SC or AMO raises the misaligned exception (LR load, SC/AMO store/AMO cause).

Tests: ``isa_misaligned_cross`` (row, line and page crossings), ``isa_misaligned_fault``
(forwarding from a different store into each half, partial forwarding, faults on either half
at the end of main memory and on device accesses, with the cover points
``lsu_split_fwd_both``, ``lsu_split_fwd_fault2`` and ``lsu_split_two_fault2`` printed by the
testbench's ``elm_lsu_probe``; the second-half faults there are PMA access faults at the end of
main memory) and ``vm_misaligned_fault`` (S-mode under Sv39: loads from a mapped page into an
unmapped one with the first half forwarded from one store or from two stores, from the cache,
a crossing store that writes no byte, and a first-half fault; load and store page faults with
stval as above; the cover points ``lsu_split_fwd_pf2`` and ``lsu_split_two_pf2`` count a page
fault of the second pass after forwarding from one or from two stores in the first, and the
test fails unless both are non-zero). Both are self-checking: Spike traps on every misaligned
access, so its trace differs from the first such access on.

LR, SC and AMOs
---------------

Decode marks every LR, SC and AMO ``serialize`` (the memory issue queue issues its address
part only at the ROB head) and SC/AMOs ``flush_after``. The address pipe translates the
address (``PkAmo``: SC and AMOs ask for write permission, LR for read) and checks it:
misaligned (before translation), page fault, and access fault for a region without AMO
support (``pma.amo``, every device region). The entry then waits in ``LqAmoWait`` until
``elm_lsu_amo`` finds it at the load-queue head with its ROB index at the ROB head, the store
buffer drained and rs2 in its store-queue entry; one ``elm_dca_req_t`` (``DcaLr``, ``DcaSc``,
``DcaAmo`` with the funct5) is sent and held until ready, and the response completes the entry
(``LqResult``, then a write-back slot): ``rdata``, or for SC 0 on success and 1 on failure; a
bus error is an access fault, an uncorrectable error cause 19. ``dev_ld_pending_o`` is high
from the first request cycle until the uop retires (low in the cycle of its registered
retirement report), so no interrupt, debug halt or trigger is taken that would perform the
uop twice; one taken in the cycle the request register loads withdraws the request before
it is presented, as for device accesses. The store-queue entry is complete from allocation, never forwards, commits with the
uop and leaves without a D-cache write. ``dca_resv_clear_o`` is the commit flush registered
(one cycle later: traps, interrupts, refetches and serializing flushes clear the reservation;
none occurs inside a constrained LR/SC loop; no LR or SC starts in the cycle after a flush,
the load queue being empty then). The D-cache holds the line unique for the read-modify-write and the
reservation (see the D-cache chapter).

Ordering (aq and rl): the uop is performed at the ROB head after every older access has
performed (older loads retired, the store buffer drained), which gives release ordering for
every uop, aq or not. Younger accesses: stores perform after commit; younger loads are
refetched after an SC or AMO (they may have read the location it writes); after an LR they are
kept, and the LR counts as a load that has not taken its data for every line in the snoop
load-load check until it retires, so a younger load that holds data of a line another hart
writes meanwhile is refetched (acquire ordering for every LR). Nothing more is drained.

FENCE
-----

Decode classifies FENCE by its predecessor and successor sets (FENCE.TSO: fm = 1000 with RW,
RW; other fm values are ordinary fences):

=============================================  ==========================================
sets                                           action
=============================================  ==========================================
W in the predecessor and R in the successor    wait at the ROB head until the store buffer
(not FENCE.TSO)                                has drained, then refetch the younger uops
R in the successor otherwise (FENCE.TSO too)   retire at the ROB head, refetch the younger
                                               uops (loads that ran ahead)
no R in the successor                          no-op: younger stores, device accesses and
                                               AMOs perform only at or after the ROB head,
                                               older stores leave the store buffer in order
=============================================  ==========================================

I and O need nothing of their own: device loads and stores start only at the ROB head with
the store buffer empty and complete before they retire.

Store-set dependence prediction
-------------------------------

``elm_lsu_ssp`` holds the SSIT (``Cfg.SsitEntries``: 1024, Management 256; valid and set
number) indexed by ``lsu_ssit_hash(pc)`` and the LFST (``Cfg.LfstEntries``: 64, Management 16;
valid and store-queue index). In the dispatch cycle (D0) the SSIT is read for every load and
store of the group; in the next cycle (D1) the LFST gives a load or a store its set's last
fetched store (an older store of the same group and set takes precedence) and every store
becomes its set's last fetched store.

The prediction goes to the memory issue queue (``ssp_iq_pred_o``, per dispatch slot: the
registered SSIT hit ``hint``, and ``valid`` with ``stq_idx`` from the LFST), where the load or
store waits for the address select of that store, as an operand waits for its producer (see
the issue queue chapter, Store-set wait): the store-set rule, a load issues after the store it
depends on, and stores of one set issue their addresses in program order. The load's M1 then
comes no earlier than the store's M2, whose address write the forwarding search sees through
its bypass, so the load forwards from the store or reads the cache after it, without an
ordering violation. A load is written into the load-queue entry with its prediction as well
(``pred``, ``pred_stq``): in M2 a predicted load whose store is older than the load and still
has no address (the store's pass did not write it: a DTLB miss, a second pass for a second
page, or a store whose speculative issue was cancelled after it released the load) goes to
``LqWaitAddr`` and replays when that store's address is written (or at once if it is written
in that cycle). The ordering-violation refetch below stays the safety net for every
dependence the predictor does not know. A store-address check that marks a load records the store's SSIT
index in the load's entry; when the refetch is taken at the ROB head (a flush with that load
at the load-queue head, complete and marked), both PCs are put into one set (the store's set,
else the load's, else a new one numbered from the store's index). The SSIT is cleared every
2^17 cycles, the LFST on every flush and at that clear. The SSIT is flops (four reads and two
writes per cycle make it a multi-ported structure); the Application table of 7,168 bits is
split into two banks of 3,584 bits by the index MSB so that each stays under the 4,096 bits
above which an array must be a macro.

A uop whose dispatch slot hit the SSIT is held from select for the cycle after its
allocation, until the LFST result is in its entry; a uop without an SSIT entry is never held,
so load-to-use stays three cycles (``app.perf_load_use``).

Ordering-violation refetches (``PERF order_refetch``) with the wait in the load queue and with
the wait in the issue queue: ``app.rand_1`` 13 and 12, ``app.rand_2`` 15 and 16,
``app.rand_3`` 2 and 3, ``app.rand_4`` 14 and 14, ``app.rand_5`` 10 and 9, ``app.rand_6`` 11
and 11, ``app.perf_sort_hash`` 0 and 0 (its IPC 1.118 in both: no store set trains there, the
target of the requirements is 1.6). Both waits remove the same violations (a predicted load
never reads before its store's address is known); the issue-queue wait no longer spends an
address-pipe slot and a replay on the parked load, and orders the stores of a set.

Assertions
----------

* Load and store queue: no allocation beyond the free count, no retirement beyond the count,
  a retiring load is complete, dispatch indices equal the queue tails, at most one store
  commit per cycle, a committed store is complete and fault-free, store data only for a store
  in the queue.
* D-cache store handshake: valid held and payload stable until ready; only complete stores
  drain.
* Device: request held and stable until ready, one access at a time, no response without a
  request, ``dev_ld_pending_o`` high while an access is out; while the window is open the
  retirement in slot 0 is the access itself.
* LR, SC and AMOs: request held and stable until ready, no response without a request,
  aligned; while the window is open the retirement in slot 0 is the uop itself.
* Store queue: an address result only for an entry the store owns (valid, same ROB index;
  the write is also gated by that check, as for the store data); the first killed entry is
  one-hot.
* Replay: no pick of an entry already in a pipe (load in ``LqInPipe``/``LqWbPipe``, store
  ``in_pipe``).
* Reservation: no ``mem_issue_i[p]`` three cycles after ``mem_block_o[p]``; an injection only
  into a reserved slot; never both in one slot.
* Forwarding only from a store older than the load (a kept drained store included).
* A DTLB response for every request of the previous cycle.
* No D-cache tag for an op that is not live in M2 (a squashed M0 access is dropped there).
* Store queue: at most ``KeepMax`` drained stores kept.

Unit testbench
--------------

``dv/unit/lsu`` (``lsu.app``, ``lsu.mgmt``) drives ``elm_lsu`` alone: a random program of
1,500 loads and stores (every size, misaligned, crossing rows, a line and a page, 24 PCs so
that store sets train) dispatched in order, address and store-data parts issued in random
order, in-order retirement with a flush and re-dispatch on every refetch, and a D-cache model
with random nacks and store back-pressure. The reference model (``tb_elm_lsu_model``) is the
program-order semantics of one hart: each retired load must return the bytes of the youngest
older store, and after the store buffer drains the D-cache image must equal the model's. This
checks forwarding (partial, from two stores, into either half of a split load), ordering
violation detection and refetch, split accesses and the store buffer's drain order by their
results; it does not compare the queues' internal states with a model. Each of three
one-line faults (second-row forwarding, split-store drain, ordering mark) made it fail when
tried by hand. A stand-in for the D-cache prefetcher asks for next-page lookups at random
(a quarter of the cycles, pages of the test's windows and the device page) through
``pf_xlat_*``; every answer must follow a lookup and an ok answer must carry the identity page
of a non-device page (the testbench's MMU model gives M-mode identity entries), so the
program runs with DTLB slots and DTLB misses taken by prefetch lookups.

The same binaries run with more traffic, selected by plusargs (tests ``lsu.app_miss``,
``lsu.app_snoop``, ``lsu.app_dev``, ``lsu.app_amo``, ``lsu.app_mb``, ``lsu.app_br`` and the
``lsu.mgmt_*`` ones):

=================  =====================================================================
plusargs           traffic and checks
=================  =====================================================================
``+lsu_miss``      the D-cache model (``tb_elm_lsu_dcache``) keeps a set of present lines
                   (empty at reset, random evictions); a load to an absent line gets
                   ``miss_ok`` on one of ``Cfg.DcacheMshrs`` MSHRs (merged into the
                   line's MSHR while its bank's beat is still to come, else a nack), and
                   four refill beats follow, critical row first, after a random latency of
                   up to 30 cycles, with the memory data of the beat's cycle
``+lsu_snoop``     another agent writes whole lines of a two-line shared window that the
                   program only loads (every byte the line's next version number) and the
                   line is invalidated with ``snoop_inv_valid_i`` in that cycle; lines under
                   refill are not snooped. ``tb_elm_lsu_coh`` checks read-read coherence
                   from RVWMO's preserved program order: per byte, the versions returned by
                   the retired loads never decrease and never exceed the line's version
``+lsu_dev``       8 % of the operations are aligned loads and stores to a device window;
                   ``tb_elm_lsu_dev`` answers after 1 to 12 cycles with fresh data per
                   access and logs every access; at retirement each device operation must
                   be the next logged access (same kind, address, size, data and strobes;
                   loads return the logged data), no access may be left over (none
                   speculative), and every request must be for the ROB head with the store
                   buffer empty
``+lsu_amo``       a quarter of the operations use the words of an AMO window, 40 % of them
                   LR, SC or one of the nine AMOs (an LR is often followed by a plain access
                   and an SC to the same line), issued only at the ROB head, the younger
                   uops flushed after every SC and AMO; the reference model performs them by
                   the A extension (reservation set: the line; SC and every flush end the
                   reservation); each atomic request must be for the ROB head with the
                   store buffer empty
``+lsu_mb``        the D-cache model keeps every accepted store pending for 1 to 8 cycles
                   (its data is in the memory at once), as a merge buffer: ``dc_st_idle_i``
                   is low while one is pending and a load to the set and bank of a pending
                   store is nacked; the run fails unless some load takes bytes from a kept
                   drained store
``+lsu_br``        virtual branches between the operations, each with a checkpoint and an
                   ROB entry, resolved at random and out of order, a third of them
                   mispredicted: the operations after the branch are killed (those issued
                   in that cycle included) and dispatched again; completions are accepted
                   by the ROB's rules (Kill and flush), an operation retires only when no
                   older branch is unresolved, and LR, SC, AMOs and device accesses start
                   only with no older branch; the run fails without a mispredict or without
                   an address issue in the cycle of its kill
=================  =====================================================================

``+lsu_snoop``, ``+lsu_dev``, ``+lsu_amo`` and ``+lsu_mb`` run with ``+lsu_miss``; ``+lsu_br``
with ``+lsu_mb``, ``+lsu_miss``, ``+lsu_dev`` and ``+lsu_amo``. Faults are not covered
there (the top-level tests cover them). Counts printed by the runs with seed 1 (Application;
Management in brackets): ``lsu.app_miss`` 77 misses, 381 merged loads, 308 beats (85, 169,
340); ``lsu.app_snoop`` (80 snoop attempts per 1,000 cycles) 317 snoops, 254 checked shared
loads, 831 bytes that read a newer version than the previous load of the byte (366, 254,
831); ``lsu.app_dev`` 138 device accesses (138); ``lsu.app_amo`` 162 atomics, 15 failed SCs
(162, 15); ``lsu.app_mb`` 110 loads that took bytes from a kept drained store, 218 loads
nacked for a pending store (57, 152); ``lsu.app_br`` 439 mispredicts and 899 correct
resolutions, 230 address parts issued in the cycle of their kill, 148 completions presented
for ops killed in that cycle, 42 loads forwarded from kept drained stores (199, 356, 68, 29,
33). ``+lsu_br`` also fails on a completion in the cycle after its op's kill (the unit's
promise, Kill and flush). Tried by hand, one
fault at a time: with the snoop marks of the load queue removed, ``lsu.app_snoop`` fails with
coherence errors (it passed at 20 snoop attempts per 1,000 cycles, hence the rate); with the
MSHR identifier left out of the refill-beat match, ``lsu.app_miss`` fails on load values;
with the store-buffer-empty condition left out of the atomic start, ``lsu.app_amo`` fails
(atomic request with the store buffer not empty); with the kill of the take cycle left out
of the unit's completion port, ``lsu.mgmt_br`` fails (22 completions in the cycle after their
op's kill; without that check it passed, as the old acceptance rule alone did not see them).
with the drain wait left on for a kept drained store as the youngest candidate,
``lsu.mgmt_mb`` and ``lsu.app_mb`` fail (operations left unretired after 200,000 cycles: the
load waits for a drain that has happened). The device run and the kept-store release rules
were not tried against a fault.

Replays of the mispredict loop's critical load
----------------------------------------------

The mispredict loop of ``app.perf_sort_hash`` (``PERF misp_loop``; README, Performance) had
LSU replays of the load its branch waits for in 283 of 1,777 loops: issue to wakeup 7 or 13
cycles instead of 1 (one or two replays: M2, the slot pick, three cycles to M0). The kernel's
insertion passes load ``a[j - gap]`` and ``v = a[i]`` right after the previous iteration's
stores (``a[j] = v`` at the loop exit, ``a[j] = a[j - gap]`` in the shifts); in the gap-1
pass the next iteration's ``a[j - gap]`` is the element just stored. When the load's M2 comes
after its store has drained, the D-cache nacks it while the row is in the merge buffer, was
written in the previous cycle, or its bank is read or written by the store's
read-modify-write (D-cache chapter, Load pipeline): the load replays although its address
and data are known. The drained stores kept as forwarding sources (above) remove the replays
of the loads whose bytes all come from such a store; a load to other bytes of the row, or to
another row of a bank the read-modify-write uses, is still nacked by the D-cache.
``elm_lsu_replay_probe`` and ``elm_dc_nack_probe`` (testbench) count the outcome of every
load pass in M2 and the reason of every D-cache nack (``PERF lsu_m2``, ``PERF dc_nack``).

Measured on ``app.perf_sort_hash`` at ``040cbde`` (``dv/suite/run_suite.py --select``, the
test's PERF lines, whole run for the two probes): loops with replays 234 of 1,773 (issue to
wakeup 7 cycles in 128, 13 in 95, 15 or more in 11; 283 of 1,777 before), issue to wakeup
2.19 (2.45), loop 25.34 cycles (25.70), 56,968 cycles, IPC 1.211 (57,905 and 1.192). Load
passes in M2: pipe 0 8,378 (7,096 hits, 938 nacks, 299 forwards of which 245 from kept
drained stores), pipe 1 837 (548 hits, 259 nacks, 9 forwards, 3 from kept stores). D-cache
nacks of pipe 0: 1,190 (bank used by the read-modify-write 409, row written in the previous
cycle 253, row in the merge buffer 528); pipe 1: 262 (175, bank taken by pipe 0 30, 25, 32).
The probes were not run on the RTL before the change. The replays left are D-cache nacks of
loads whose bytes are not all in one kept store; removing them needs the D-cache to answer
such a load (forwarding from its merge buffer, or loads before the read-modify-write's bank
use), not built.

Assumptions on the D-cache
--------------------------

* A load's response (hit data or refill beats) includes every store the D-cache accepted
  from the store buffer before the load's M2 (the merge buffer forwards or the load is
  nacked).
* ``miss_ok`` is given only while the beat of the load's bank is still to come (or comes in
  the same cycle).
* The D-cache invalidates a snooped line in the cycle of ``snoop_inv_valid_i``; loads that read
  the array later miss.
* A load request of M0 whose tag two cycles later is not valid (``dc_ld_tag_o.valid`` low:
  killed, faulting, device) has no effect but the bank read of its M0: no MSHR, no response
  that counts, no prefetcher training.
* ``dc_st_idle_i`` high means that every store the D-cache accepted is in its array (or
  dropped on a bus error), so that its answer to a load no longer depends on a kept drained
  store; before a snooped line can be written by another agent, ``snoop_inv_valid_i``
  invalidates it here.

Not yet built
-------------

* FP loads do not wake their consumers speculatively; their ``ld_wb_o`` carries ``fp = 1``.
* A DTLB miss replays at once and again until the DTLB has the page (no wait for the fill).
