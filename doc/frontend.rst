Front end
=========

The front end (``rtl/frontend``, top ``elm_frontend``) fetches 16-byte packets from the
L1 instruction cache, predicts the path with a BTB, a gshare direction predictor and a return
stack, keeps the fall-through packets of predicted-taken branches in a resume buffer, queues the
packets and presents up to ``Cfg.DecodeWidth`` realigned instructions to decode (D0). Its ports
and the timing contracts with the I-cache, decode, rename and ALU0 are those of the unit
interfaces chapter.

The direction predictor is chosen by the configuration's ``BranchPredictor`` field. This chapter
describes gshare (``BpGshare``, the Application and Management configurations). With ``BpTage``
(``ElmCfgApplicationTage``) ``elm_tage`` takes gshare's place: its base directions serve F1 and
the target prefetch, its final TAGE directions come in F2, wait for the packet's response beside
the request bookkeeping and are checked by the F3 scan (a disagreement is an F3 correction), and
the front-end state's history field carries the packet's position in the TAGE history ring
instead of the 12-bit history; the BTB, return stack, resume buffer and fetch-address logic are
unchanged. See the TAGE direction predictor chapter.

Modules
-------

================== ============================================================================
Module             Function
================== ============================================================================
elm_frontend       top: kill conditions, F0 room, the restart chase's conditions, the resumed
                   and chased packets' state, the fetch-queue push, wiring
elm_fe_f1          BTB and its training select, the next-fetch predictor's F1 check and
                   training, the F1 register, the F1 prediction and the fall-through allocation
elm_fe_nfp         next-fetch predictor: direct-mapped table of taken predictions read in F0
elm_fe_spec        speculative and lookup history, F3 carry state (straddle, last parcel, fetch
                   halt), the registered F3 correction, the last resolved indirect target
elm_fe_inflight    request bookkeeping: the F1 entry, its FIFO popped by the response, the
                   count of requests in flight
elm_fe_f3          F2/F3 register, F3 scan, the fall-through (tail) scan for the resume buffer,
                   the fetch-queue packet, resume-buffer fill and capture data
elm_fe_dir         the configuration's direction predictor (gshare or TAGE) and, for TAGE, the
                   FIFO of final directions beside the request bookkeeping
elm_fe_restore     checkpoint state, the restored history and stack operation, restart address
elm_fetch_pc       F0 next-PC select and the I-cache request handshake
elm_f1_predict     F1 prediction select (taken way, target) and the packet's history counts
elm_btb            branch target buffer with its training pipeline
elm_gshare         gshare counters with their training pipeline and reset sweep
elm_ras            speculative return stack with one-cycle restore
elm_predecode_f3   F3 scan, target check, history and stack updates, RVC expansion per parcel
elm_rvc_expand     expansion of one RV64C instruction
elm_resume_buf     resume-buffer entries, their binding to checkpoints and checkpoint order
elm_rb_prefetch    F1 pick of a weakly not-taken branch, its capture lookup and target prefetch
elm_rb_capture     packets captured from the fetch stream; the restart chase behind a mispredict
elm_fetch_queue    packet queue read by D0
elm_realign        D0 realigner
elm_fe_pkg         local types (packet, request bookkeeping, scan result, resume entry)
================== ============================================================================

Structures and sizes
--------------------

============================== ================================ ================================
Structure                      Application                      Management
============================== ================================ ================================
gshare                         4096 counters, 512 rows x 16 b,  1024 counters, 128 rows x 16 b,
                               two copies (``elm_ram_1r1w``)    two copies (``elm_ram_1r1w``)
BTB                            512 entries, 4 ways x 128 sets   128 entries, 4 ways x 32 sets
BTB entry (RAM per way)        tag 29 b, end parcel 3 b, class  tag 31 b, end parcel, class,
                               3 b, target 39 b (128 x 74 b     target (32 x 76 b per way)
                               per way)
BTB key copy (one RAM)         128 x 128 b (4 ways x 32 b)      32 x 136 b (4 ways x 34 b)
BTB valid bits                 512 flops                        128 flops
Return stack                   16 x 40 b flops                  8 x 40 b flops
Next-fetch predictor           16 entries x 63 b + valid,       8 entries x 63 b + valid,
                               flops (``4 * DecodeWidth``)      flops
Checkpoint state               8 x ``elm_fe_state_t``           4 x ``elm_fe_state_t``
Resume buffer                  4 entries (one packet each)      2 entries
Capture slots                  4 packets (flops)                2 packets (flops)
Fetch queue                    8 packets (flops)                4 packets (flops)
Request bookkeeping FIFO       8 entries                        4 entries
============================== ================================ ================================

The BTB replacement is round robin per set (invalid ways first). Arrays over 4,096 bits map to
macros through ``elm_ram_1r1w``; smaller ones stay flops in the same wrapper. The BTB takes the
macro-or-flop decision on its whole entry array (all ways together): when that exceeds 4,096
bits every way's entry RAM is a macro even when one way alone is smaller (Management: 4 x 2,432
bits). The key copy is one RAM with the keys of all ways of a set in one row (App 16,384 bits,
Management 4,352 bits: both macros), so training writes the whole row. The fetch queue, the
resume buffer, the return stack and the checkpoint copies are queues and register files and
stay flops; the gshare copies are ``elm_ram_1r1w`` (Management: 2 x 2,048 bits, flops).

Pipeline
--------

F0
  ``elm_fetch_pc`` selects the request address: commit flush (``flush_i.pc``), then execute
  mispredict (``br_update_i.target``, or the restart address behind a resume-buffer packet), both
  combinational in the cycle they arrive; then the registered F3 correction; then the register,
  which holds the sequential packet or the F1 target. The address is one AND-OR select of
  registers (the flush pc, the branch target, the ``next_pc`` of the resume-buffer entry of the
  resolving checkpoint, the F3 correction, the prefetch address, the next-request register);
  its selects are a few gates of the flush and mispredict valids, the checkpoint compare and
  the entry state, so the cross-unit path from ``br_update_o`` or ``flush_o`` to the I-cache
  RAM addresses no longer passes the checkpoint restore, the resume-buffer hit and the chained
  redirect multiplexers. The restart select takes the entry in the resolved direction without
  the target compare of a target entry and without the return-stack top of a packet that ends
  in a return; when that guess is wrong (the compare fails, or the packet ends in a return) the
  next cycle corrects F0 through the F3-correction register (to the target, or to the restored
  stack top), with the fetch queue kept. The boot address is loaded into the next-request
  register in the first cycle after reset (no request in that cycle; the gshare reset sweep
  holds fetch much longer), so ``boot_addr_i`` does not reach the I-cache combinationally;
  ``fetch_stop_i`` and the room check gate only the request valid. The successor of an accepted
  request (the next-request register) is the sequential packet, or the target of the
  next-fetch predictor's entry for the request when it hits (below, Next fetch). The request
  (aligned packet address) is
  issued when the fetch queue has room for one more packet counting every packet in flight,
  ``fetch_stop_i`` is low, the gshare reset sweep is done and fetch is not halted after a fault.
  The same address indexes the BTB ways and the gshare row; the row index is the packet address
  bits [4 +: RowW] xor the 12-bit history folded to RowW bits. After a mispredict the index uses
  the restored history of the same cycle.
F1
  BTB hit per way (valid, tag, end parcel at or after the first fetched parcel), direction from
  the gshare row for conditional branches, jumps always taken. The taken hit with the lowest end
  parcel wins; a return takes the current return-stack top as target. A taken prediction that
  the next-fetch predictor did not give writes the F0 register (one bubble); one that it gave,
  with the same end parcel, target and history contribution, costs nothing (the request of
  this cycle is its target); a next-fetch prediction that F1 does not confirm redirects F0 to
  the F1 target, or to the sequential packet when F1 predicts nothing taken (one bubble). A taken conditional branch gets a fall-through entry of the
  resume buffer when one is free: for a branch before parcel 7 the entry is filled in F3 from
  the branch's own packet; for a branch in parcel 7 its fall-through starts the next packet,
  which is the request accepted in that cycle (the entry needs that request). The request
  accepted in that cycle is the sequential packet: it becomes a resume-buffer bubble (branch in
  parcel 7 with an entry) or is discarded. The request bookkeeping (address, lookup history, prediction, gshare
  directions, BTB conditional-branch mask, resume-buffer index) is pushed into a FIFO in
  request order. The speculative history shifts in the packet's BTB-known conditional
  branches up to the taken instruction (see Global history).
F2
  The I-cache response (in order) pops the bookkeeping FIFO into the F3 register. A response in
  a cycle with ``ic_flush_o`` high belongs to a flushed request and is ignored.
F3
  ``elm_predecode_f3`` finds the instruction starts (from the first fetched parcel, or parcel 1
  when a 32-bit instruction straddles in from the previous packet; that instruction is
  predecoded again from the saved last parcel), takes the class of each from the I-cache
  predecode bits, and finds the first taken instruction: a jump, call, return or indirect jump
  (always taken), or a conditional branch its gshare counter predicts taken. Its target is
  pc + immediate (one adder per parcel), the return-stack top for a return, and for an indirect
  jump or indirect call the BTB target when F1 predicted that instruction, else the target of
  the last indirect jump or call resolved at execute (one register, written by every
  ``br_update_i`` of class jump-register or indirect call). When this
  differs from the F1 prediction (missing, other parcel, other target, or a prediction of an
  instruction that is not there) F3 registers a redirect and a BTB training write; the next
  cycle F0 fetches the corrected address with ``ic_flush_o``. A conditional branch in the
  packet that F1 did not count in the history (no BTB entry) also gives a redirect (to the same
  next address) with the repaired history, and a BTB training write of that branch (class
  conditional branch, its direct target), so that F1 counts it from then on. The packet, cut
  after the taken instruction, goes into the fetch queue with the front-end state at packet
  entry; on an F3 correction the history becomes the packet's lookup history shifted by one
  bit per conditional branch of the packet up to the taken instruction (1 for a taken one);
  a call pushes its return address, a return pops. As every call, return and
  indirect jump ends the packet, a packet holds at most one of them, so every call and return
  updates the stack. Every parcel is RVC-expanded here in
  parallel, so D0 only selects. A bubble packet is scanned the same way without predictions and
  its result written into its resume-buffer entry instead.
D0
  ``elm_realign`` treats the two oldest packets as a window of 16 parcels from the parcel
  pointer and selects up to ``DecodeWidth`` instruction starts with a prefix count; a 32-bit
  instruction in parcel 7 waits for the next packet; a group never passes a packet that ends
  taken. Prediction, resume-buffer, front-end state and fault fields come from the packet holding
  the instruction's last parcel. Packets without remaining starts are popped (0 to 2 per cycle).

Next fetch
----------

``elm_fe_nfp`` removes the F1 bubble of a taken branch that was predicted taken before. It is a
direct-mapped table indexed by the request's packet address bits [4 +: log2(entries)] and
tagged by the 12 bits above them and by the first fetched parcel; an entry holds what F1
predicted for that request: the end parcel and target of the taken instruction, the number of
BTB-known conditional branches up to it and whether it is one. The lookup is combinational from
the F0 request address; on a hit ``elm_fetch_pc`` loads the target instead of the sequential
packet into the next-request register when the request is accepted (not for a prefetch, nor
for the bubble or delayed fall-through of an F1 redirect, whose successor the redirect
overrides). The request carries this into F1, which compares the entry with its own
prediction (taken, end parcel, target, both history fields): equal, there is no F1 redirect
and the request accepted in that cycle is the target's packet, predicted normally; different,
F1 redirects F0 to its own target, or to the sequential packet when it predicts nothing taken,
and the request of that cycle is dropped (one bubble, as without the table). The lookup
history of the target's request is the history shifted by the entry's count and taken bit,
which is exact when F1 agrees (a request next to a disagreeing F1 is dropped).

F1 writes the entry of a taken prediction of a normally predicted packet that the table did
not give (a hit that disagreed included), except for a return (its target is the stack's) and
a conditional branch in the last parcel (its fall-through entry is filled by the bubble
request, which the table would remove); it clears the entry when it disagrees and writes
nothing. A fall-through entry of a taken conditional branch before the last parcel is still
allocated in F1 (filled from the branch's own packet in F3). Flushes keep the table; every
entry is only a guess that F1 checks. The entries are flops (the table is read in F0 with the
request address: one 16-to-1 select and a 15-bit compare beside the sequential increment).

Prediction positions
--------------------

Every prediction is attached to the parcel holding the last half of the instruction: the BTB
offset, the gshare counter within the row, the F1 ``pred_end`` and the fetch-queue
``taken_end``. A 32-bit instruction that straddles two packets is therefore predicted with the
second packet and processed in that packet's F3. Training uses the same rule (address
``pc + 2`` for a 32-bit instruction).

Global history and checkpoint state
-----------------------------------

The speculative history register is updated in F1: each predicted packet shifts in one bit per
conditional branch the BTB knows in it from the first fetched parcel up to the predicted-taken
instruction (0 for the not-taken ones, 1 when the taken instruction is a conditional branch).
The lookup of a packet uses the history after every older packet: the register, and for the
request accepted in the cycle its predecessor is in F1, the register shifted by that
predecessor's not-taken count (a request next to an F1 taken prediction is the bubble, whose
directions are not used, so the forwarded value needs only the BTB hits, not the gshare
directions), or, when the predecessor's next-fetch entry gave the request, by the entry's
count and taken bit (registered with the F1 packet). F3 counts the same BTB mask (carried with the packet) plus the branches it finds
without an entry; a branch F1 did not count is an F3 correction (see F3) that repairs the
history. The history therefore holds every conditional branch of the path once the BTB holds
them all. The lookup history travels with the packet; ``fe_state.ghist`` of every instruction
is its packet's lookup history, so the training index at resolution is exactly the lookup
index. ``fe_state.ras_ptr`` and
``ras_top`` are the stack state at packet entry (before the packet's push or pop). Rename
echoes the state on ``ckpt_take_i``; the front end keeps one copy per checkpoint. On a
mispredict of checkpoint c, in the same cycle: the history becomes the saved history shifted
first by ``br_before`` zeros (the conditional branches of the packet before the resolved
instruction, which the history counts as not taken; D0 sets the field per instruction from the
packet's history mask ``hist_br``, the branches F3 counted), then by the actual direction
(conditional branches); the stack pointer and its top entry are restored and the resolved
instruction's own push (indirect call) or pop (return) is applied again; on a resume-buffer hit
the resumed packet's branches (as F3 counted them) shift in zeros. The restored history is
therefore the one the correct path would have had. ``ghist`` itself stays the packet's lookup
history, which the gshare training needs.

Training
--------

gshare: every resolved conditional branch, read-modify-write (T0 reads the second copy of the
array, T1 writes both copies; forwarding of the row written in the previous cycle). BTB: taken
conditional branches and mispredicted jumps at resolution; otherwise the F3 corrections of
direct jumps, direct branches and returns, and the conditional branches F3 finds without an
entry, a not-taken one included, for the history (resolution has priority in the same cycle, an F3
training of that cycle is dropped). T0 reads the key copy, T1 writes the way that already holds
the instruction, else an invalid way, else the round-robin way, and the set's key row with the
new key merged in.

Resume buffer
-------------

Entries are of two kinds. A fall-through entry holds the fall-through of a predicted-taken
conditional branch: for a branch before parcel 7 the rest of its own packet (the tail, from the
parcel after the branch), for a branch in parcel 7 the next packet (fetched in the F1 bubble);
it resumes a branch that resolves not taken. A target entry holds the target packet of a weakly not-taken conditional
branch; it resumes a branch that resolves taken to that target (the entry keeps the BTB target
and compares it with ``br_update_i.target``).

Target entries (``elm_rb_prefetch``, ``elm_rb_capture``): in F1 the first BTB-known
conditional branch of a normally predicted packet before its predicted-taken instruction whose
gshare counter is 01
(weakly not taken) allocates a free entry as a target entry, when no fall-through entry is
allocated in the same cycle and no prefetch waits. The packet's bookkeeping carries the entry
with ``rb_nt`` and the branch's last parcel; F3 keeps the entry when it does not correct the
packet and finds a conditional branch ending at that parcel, and D0 gives the entry to that
instruction (``rb_valid``/``rb_idx``), so rename binds it to the branch's checkpoint as for a
taken branch. In the cycle after the allocation the target address (registered) is looked up
in the capture slots (below): on a hit the entry is filled from the slot through the resume
buffer's second fill port and nothing is requested; on a miss the address becomes the capture
watch address and the prefetch waits. The prefetch request (kind ``KindTarget``) waits in a
one-entry register and is sent by ``elm_fetch_pc`` only in a cycle without a sequential or redirect request (no fetch-queue
room or fetch stopped) and without a held request; once sent it is held until accepted like any
request. One prefetch is in flight at most; it needs a bookkeeping entry but no fetch-queue slot.
Its packet is scanned in F3 in bubble mode from the target's parcel and fills the entry. A
flush, mispredict or F3 correction drops the waiting prefetch (the I-cache flush of that cycle
also ends the entry's wait for its fill).

A fall-through entry is allocated in F1 with the redirect (for a branch in parcel 7, with the
bubble request accepted in the same cycle). A tail entry is filled in F3 from the branch's own
packet: a second ``elm_predecode_f3`` scans the packet from the parcel after the branch with the
packet's gshare directions (so a conditional branch in the tail may be predicted taken, to its
direct target, and its history bit is 1), no F1 prediction and no straddle; the resumed
instructions carry the restored history as their lookup history, so their gshare training
uses the row a refetch would read, while their prediction came from the row of the branch's
own lookup. A bubble entry is filled in F3 with the scanned bubble packet. An entry is marked
when its branch leaves F3 with ``rb_valid``/``rb_idx``, and bound to the branch's checkpoint by
``ckpt_take_i``. On ``br_update_i`` of that checkpoint with mispredict, class conditional
branch, the entry's direction (not taken; or taken to the entry's target for a target entry)
and the entry filled: the packet enters the fetch queue in that cycle (with the restored
front-end state; the conditional branches of a bubble or target packet predicted not taken,
those of a tail as scanned; a return in it predicted to the restored stack top), the history
and stack are updated for the packet, and F0 requests the packet after it (or the target of a
taken instruction in it). Freed on any other resolution of the checkpoint, on a
mispredict when unbound or when its checkpoint is killed (the front end keeps the checkpoint
order from ``ckpt_take_i``: per checkpoint the checkpoints live at its take), on a flush, and
the cycle after an F3 correction when its branch had not left F3. An entry whose bubble is
still in flight is reused only after the response or an ``ic_flush_o``.

Capture slots and the restart chase
-----------------------------------

``elm_rb_capture`` holds ``Cfg.ResumeBufEntries`` packets taken from the fetch stream, each with
its fetch address and its F3 scan in the resume-buffer entry format (the main scan of a
normally predicted packet: its conditional branches as the gshare row of that fetch
predicted them, its next fetch address, history bits, straddle state). A lookup that misses
sets the single watch key: the registered target of a new target entry (no instruction
straddling in), or the address and straddle state at which a restart chase ends. A slot is
keyed by the fetch address and whether a 32-bit instruction straddles into the packet (its
scan then starts at parcel 1 and joins the saved last parcel, as any F3 scan does). The next
normally predicted packet that F3 scans at exactly that key, with no fetch fault, is written
into the slot that already holds the key or the round-robin slot (an F3 correction of that packet does
not stop the capture: the scan is the corrected one). A commit flush clears every slot, the
watch and the chase (fence.i, an address-space or privilege change all flush).

Restart chase (every configuration; with TAGE since the stale-slot rule below, see the TAGE
chapter, Measured): a mispredict whose F0
restart is not corrected in the next cycle registers its restart address (the resolved target on
a refetch, the address behind the resumed packet on a buffer hit) and its slot match. In each
following cycle in which the match holds a packet without a return-stack operation, fetch is
not stopped and the fetch queue has room for two more packets, the slot's packet is written into the fetch queue with the front-end state of that
cycle, the history advances by its branches, its straddle state is taken, F0 restarts at its
next address through the F3-correction input (the requests in flight and F1 to F3 are dropped,
as after an F3 correction) and the match of that next address, in the straddle state the
chased packet leaves (the restart address of a resumed packet: in the state the resumed packet
leaves; a resolved target: none), is registered. The restart itself does not take a slot whose scan predicts the
mispredicted branch the way it mispredicted (the slot's packet is the branch's packet, reaches
the branch's last parcel, and ends taken there when the branch resolved not taken, or not
there when it resolved taken): replaying it would repeat the mispredict, and a loop branch
whose packet was captured once predicted not taken mispredicted on every restart (found by the
unit testbench with a packet-aligned spin loop, seeds 113, 2002, 4004 and 7007). The chase ends
at the first key without such a slot; a miss sets the watch, so the packet being fetched there
is captured for the next restart. The match of the restart address is computed in the mispredict
cycle and registered (a path from ``br_update_i`` to registers only); each later match is
computed from the selected slot's registered ``next_pc`` and registered for the next cycle; the
F0 address input is an AND-OR of the registered slots by the registered match. By design
(derived from the program's layout, not traced: the probe counts chased packets, not which), in
Shell sort's inner loop the chase queues the loop head (``0x180``) one cycle after a
resolved-taken mispredict instead of four, and after a resumed exit tail the outer-loop packet
(``0x174``) and the loop entry (``0x186``) in the two cycles after the hit.

Latency
-------

Measured in the smoke test, from the cycle ``br_update_i`` is valid with a mispredict to the
cycle the first correct-path instruction is at ``dec_valid_o`` (I-cache hit, decode ready):
4 cycles without a resume-buffer hit (F0 +0, F1 +1, F2 +2, F3 +3, D0 +4), 1 cycle with a hit,
2 cycles when the restart address is held in a capture slot (chase step at +1, D0 +2).
Relative to branch resolution at the end of E1 this is D0 at +5 and +2, so rename at +6 and +3.
An F1 taken prediction costs one bubble unless the next-fetch predictor gave it (then none), an
F3 correction three cycles. A resume-buffer hit
whose packet ends in a return requests the packet behind the entry first and the restored
stack top one cycle later (the restart select's guess, see F0): the instructions of the
resumed packet are not delayed, the return's target is one cycle later than before.

Hazards and kill rules
----------------------

* Flush or mispredict (``kill_all``): the fetch queue, D0, F1 to F3, the bookkeeping FIFO and
  the requests in flight (``ic_flush_o``) are dropped; the request of the same cycle is the first
  of the new path and is not dropped by the I-cache (assumed I-cache behaviour); ``dec_valid_o``
  is low in that cycle. A flush wins over a mispredict. A ``ckpt_take_i`` in that cycle is
  ignored (its branch is killed).
* F3 correction: the cycle after, F1 to F3 and the requests in flight are dropped, the fetch
  queue is kept.
* Chase step: as an F3 correction (F1 to F3 and the requests in flight dropped, resume-buffer
  entries of branches still in F1 to F3 freed, the fetch queue kept), in the cycle of the step;
  the chased packet is written into the fetch queue in that cycle.
* The request is held stable until accepted. An F1 redirect that meets an unaccepted request
  waits; the request, once accepted, is discarded.
* F3 never stalls: every accepted request has a fetch-queue slot reserved until it leaves F3.
* A fetch fault gives one instruction at the first parcel with ``fault`` (or ``fault_hi`` on
  the instruction straddling into the faulting packet), ``instr`` zero; fetch then halts until a
  flush or mispredict.
* Illegal or reserved RVC encodings expand to an all-zero ``instr`` (``raw`` kept), so decode's
  illegal-instruction check fires.
* After reset the gshare rows are written weakly taken, one row per cycle (512 cycles in
  Application, 128 in Management) before the first request, so an untrained counter predicts
  taken. This is a measured trade-off, not a rule: the counters are also read in F3 for
  conditional branches without a BTB entry, so a cold forward branch that is not taken now
  costs an F3 redirect and a mispredict, while a cold loop branch (taken) no longer
  mispredicts. On the integer sort-and-hash kernel the mispredicts fell from 2687 to 2224 and
  IPC rose from 1.059 to 1.117; perf_mispredict rose from 0.801 to 0.847 (make test, Application
  configuration). Branch-heavy code with many cold not-taken forward branches may lose.

Assertions
----------

I-cache request held with a stable address until accepted (``elm_fetch_pc``); packet-aligned
requests; a response only with an outstanding request and in request order; packets in flight
plus queued never above the fetch-queue size; fetch-queue no overflow and no underflow;
one-hot F1 way select (``elm_f1_predict``) and D0 slot selects; D0 slots contiguous and stable while waiting;
resume-buffer: at most one entry per checkpoint, binding only of an owned and unbound entry,
allocation only of a free entry, one match per resolving checkpoint, the two fill ports never on
one entry and the capture port only on target entries; capture slots with distinct addresses,
one-hot lookup and chase matches, no chase step on a match registered in a capture cycle; the
capture lookup of a target entry only while it waits; checkpoint tags of
``ckpt_take`` and ``br_update`` below ``Checkpoints`` (``elm_fe_restore`` and
``elm_resume_buf`` index their checkpoint state with the low tag bits); one BTB entry per
instruction; no F1 redirect while another waits; no gshare training during the reset sweep;
defined return-stack operations. The BTB F1 way valid bits are reset (they gate the hits).

Sort-and-hash kernel: attempts
------------------------------

The requirement is IPC >= 1.6 on the L1-resident sort-and-hash kernel. Before this chapter's
fall-through change: 61,717 cycles, 69,010 instructions, IPC 1.118, 2217 mispredicts, almost
all the exit of Shell sort's inner ``while`` loop (``bltu`` in parcel 1 of its packet), 30 of
them served by the resume buffer (``app.perf_sort_hash``; Management IPC 0.857,
``mgmt.perf_sort_hash``). Each attempt, with the figures of the ``PERF`` lines of the tests
named:

1. Fall-through (tail) entries for a predicted-taken conditional branch at any parcel (kept).
   Application: 59,685 cycles, IPC 1.156 (from 61,717 and 1.118); 1073 of 2224 mispredicts
   served by the buffer, 13,897 fall-through entries allocated; mispredict recovery 50 % of
   the cycles (``PERF cpi_stack``, from 53 %), redirect to rename 3.57 cycles on average
   (from 4.97) (``app.perf_sort_hash``); ``app.perf_mispredict`` 48,884 cycles, IPC 0.880
   (from 50,781 and 0.847), 948 of 2014 mispredicts served (from none). These figures are of
   the build with attempts 1 and 3 together. Management: 78,103 cycles, IPC 0.884; 917 of
   2206 mispredicts served by the buffer (``mgmt.perf_sort_hash``); ``mgmt.perf_mispredict``
   IPC 0.732 with 803 of 2014 served (no Management figure of it before the change was
   measured here); the same with attempts 1 and 3.
2. Shorter mispredict loop (the redirect from the branch's execute cycle with a target
   computed before the compare, or the restart packet entered directly into D0): not
   attempted. Both put a combinational path across units or stages into one cycle (the
   E1 compare into the F0 address, the ``br_update_i`` checkpoint match, the restore and the
   I-cache request; or the F3 scan into the D0 realigner), and the Application front end
   already has a path from ``br_update_i`` through the resume-buffer match to ``ic_req_o``
   that is at -459 ps as synthesized and +516.9 ps only after ``repair_design`` (with
   attempt 1; ``make -f syn/syn.mk synth TOP=elm_frontend CFG=app``).
3. ``elm_frontend`` split into ``elm_f1_predict`` (F1 prediction select) and
   ``elm_fe_restore`` (checkpoint state and restore), no behaviour change: the Management
   cycle counts with and without the split are the same (``mgmt.perf_sort_hash`` 78,103,
   ``mgmt.perf_mispredict`` 58,748); in the Application configuration only the build with
   both was run. Tests run with attempts 1 and 3, all PASS: ``frontend.app``; in both
   configurations ``isa_branch``, ``isa_rvc``, ``isa_alu``, ``rand_1`` to ``rand_4``,
   ``perf_mispredict``, ``perf_sort_hash``, ``irq_timer``, ``vm_sfence_fetch`` and
   ``safety.<cfg>.icache_par``; the Management ones also with attempt 1 alone. In
   ``frontend.app`` the redirect latency with a resume-buffer hit is 1 to 4 cycles, mean 1.2 (126 cases), without
   a hit 1 to 4, mean 3.7 (74 cases); which hits take more than 1 cycle was not looked into
   (a tail whose last parcel starts a 32-bit instruction waits for the next packet).
4. F0 address select restructured for the cross-unit timing (see F0 and the post-synthesis
   figures below), no IPC aim: ``app.perf_sort_hash`` 59,685 cycles and every ``PERF misp_*``
   figure as before; ``app.perf_mispredict`` 48,884; ``app.perf_load_use`` 6191 (the same as
   the build before the change); ``app.perf_daxpy`` 1865 cycles (1863 before, 1.82
   cycles/element either way); Management ``mgmt.perf_sort_hash`` 78,103 and
   ``mgmt.perf_mispredict`` 58,748 (the figures of attempt 1). Branch resolution to
   correct-path rename: 6 cycles on a refetch (at most 7), 3 on a buffer hit
   (``app.perf_sort_hash``). The new test ``fe_resume_ret`` resumes 329 (Application) and 295
   (Management, 78 of them target entries) buffer entries whose packet ends in a return, each
   corrected one cycle after the mispredict (``PERF misp_class``).
5. Branch before ALU work on port 0 of ``elm_int_iq`` (a ready conditional branch takes port 0
   when port 0's oldest is an ALU uop, which port 1 then takes): the timeline shows the
   critical branch waiting 0.02 cycles per loop for select (``PERF misp_branch_wait``: 6.94
   cycles for its operand, the load), so the change cannot gain more than about 35 cycles on
   the kernel. It was built on a copy of the sources; the first build was stopped by the
   machine's memory limit and the second had not finished when this chapter was written, so
   it has no measured figure, and it is not kept.

6. Target entries filled from packets captured from the fetch stream (kept; the first of the
   two attempts at the loop budget of the next section, its row "redirect to the first D0
   instruction"): ``elm_rb_capture`` with two slots and the watch address of a target entry
   that missed; the entry is filled in the cycle after its allocation, without an I-cache
   request. Application: 59,671 cycles, IPC 1.157 (from 59,685); 17 resolved-taken mispredicts
   served by target entries (from none), 132 target entries allocated (from 125), the loop
   26.79 cycles as before (``app.perf_sort_hash``). The gain is small because the entry is
   only allocated for a BTB-known branch whose counter is weakly not taken (01) in F1 with a
   free entry: for almost all of the 1,033 resolved-taken mispredicts the counter is strongly
   not taken and no entry is allocated. ``app.perf_mispredict`` 48,884 cycles,
   ``app.perf_load_use`` 6191, ``app.perf_daxpy`` 1866 (from 1865), all PASS. The Management
   configuration was not built with this attempt alone (its figures below are of attempt 7,
   which contains it).
7. Restart chase (kept; the second attempt): a mispredict's restart is served from the capture
   slots (now ``Cfg.ResumeBufEntries`` of them: 4 Application, 2 Management), one packet per
   cycle from the cycle after the mispredict, with fetch restarted behind each (see Capture
   slots and the restart chase). Application: 57,905 cycles, 69,010 instructions, IPC 1.192
   (from 1.157); 1,845 restarts chased, 2,801 packets queued by the chase; branch resolution to
   correct-path rename on a refetch 4 to 7 cycles, mean 4.30 (from 6.00; 1,161 mispredicts), 3
   on a buffer hit (996); loops starting with a refetch 26.55 cycles (from 28.90)
   (``app.perf_sort_hash``). Management: 76,491 cycles, IPC 0.902 (from 78,103 and 0.884),
   1,083 restarts chased, refetch to rename mean 4.96 (from 6) (``mgmt.perf_sort_hash``).
   ``app.perf_mispredict`` 46,337 cycles, IPC 0.928 (from 48,884 and 0.880), refetch to rename
   4 to 6, mean 4.01 (1,058), 3 on a hit (958), 2,010 restarts chased; ``app.perf_load_use``
   6191 (unchanged); ``app.perf_daxpy`` 1866 (1866 with attempt 6, 1865 before). Management:
   ``mgmt.perf_mispredict`` 57,231 cycles, IPC 0.751 (from 58,748), refetch to rename mean
   4.63; ``mgmt.perf_load_use`` 6174, ``mgmt.perf_daxpy`` 5710 (no Management figure of these
   two before the change was measured here). Tests run with attempt 7, all PASS:
   ``frontend.app``; Application ``isa_alu``, ``isa_branch``, ``isa_ldst``, ``isa_muldiv``,
   ``isa_rvc``, ``isa_fencei``, ``isa_fencei_snoop``, ``isa_misaligned_row``,
   ``isa_misaligned_cross``, ``isa_misaligned_fault``, ``isa_fp``, ``isa_fp_state``,
   ``isa_amo``, ``rand_1`` to ``rand_6``, ``rand_7`` to ``rand_12`` (``_bp50`` and ``_lat40``),
   ``rand_su_1`` to ``rand_su_4``, ``rand_vm_1`` to ``rand_vm_3``, ``rand_3_snoop``,
   ``irq_timer``, ``vm_sfence_fetch``, ``fe_resume_ret`` and the four ``perf_*`` kernels;
   Management ``isa_alu``, ``isa_branch``, ``isa_ldst``, ``isa_muldiv``, ``isa_rvc``,
   ``isa_fencei``, ``isa_fencei_snoop``, ``isa_fp``, ``isa_amo``, ``isa_misaligned_row``,
   ``rand_1`` to ``rand_6``, ``rand_7_bp50``, ``rand_8_lat40``, ``rand_su_1``, ``rand_su_2``,
   ``rand_vm_1``, ``rand_vm_2``, ``rand_fp_1``, ``irq_timer``, ``vm_sfence_fetch``,
   ``fe_resume_ret`` and the four ``perf_*`` kernels; ``app_tage.perf_sort_hash`` (65,301
   cycles, IPC 1.057 against 1.064 before: see the known limits) and
   ``app_tage.perf_mispredict`` (53,554, IPC 0.803, unchanged). Not run: the lockstep tops,
   the other TAGE programs and the rest of the suite. In
   ``mgmt.fe_resume_ret`` one of 348 mispredicts took 59 cycles to rename and in
   ``mgmt.perf_daxpy`` one of 10 took 45 (``PERF branch_to_rename``); whether these are
   I-cache misses, and their figures before the change, were not looked into.

IPC 1.6 is missed after the two attempts: the best figure is 57,905 cycles, IPC 1.192
(``app.perf_sort_hash``, attempt 7), with the segments of the next section.

Mispredict loop: timeline and budget
------------------------------------

``elm_perf_probe_misp`` (testbench) follows each mispredict's redirect (the registered
``br_update`` visible) to the next mispredict's redirect, in segments: the first correct-path
instruction accepted from D0 and its rename; the rename of the load that the next
mispredicting branch waited for last (its latest-ready source, followed back through integer
producers to a load), that load's dispatch, issue (I1) and wakeup; the branch's issue, its
resolution in E1 and the redirect. The cycles the load and the branch spent in their queues
are split by cause (operand not ready, store-set block, a ready request not selected, pipe
reserved by the LSU), and the mispredicts are classed (predicted taken and resolved not taken
or the reverse; resume-buffer hit, of a fall-through or a target entry, with a straddling
last parcel; miss with no free entry at F1, with no entry for another reason, with an entry
that did not hit, and resolved taken with no target entry). It prints ``PERF misp_loop``
(averages), ``PERF misp_loop_hist <segment>`` (0 to 15 or more cycles), ``PERF
misp_load_wait``, ``PERF misp_branch_wait``, ``PERF misp_loop_start`` (loops by the kind of
restart) and ``PERF misp_class``.

``elm_perf_probe_fe`` (testbench, inside the loop probe) gives every rename (D1) cycle exactly
one cause, and ``PERF misp_fe_cycles`` prints the average cycles per loop of the segment from
the first correct-path rename to the critical load's rename, by cause (``PERF
misp_fe_cycles_long``: the same for the loops whose segment is 15 cycles or more). A cycle
that renames a group from its start is ``renamed_full``, or narrow: ``narrow_taken`` (its last
instruction predicted taken), ``narrow_packet_boundary`` (the two-packet D0 window ended with
both packets present), ``narrow_fetch_short`` (one packet queued); ``rename_split`` renames the
rest of a group rename split (one checkpoint per cycle). A cycle with a group that does not
rename is a stall: ``stall_checkpoint``, ``stall_free_int``, ``stall_free_fp``, or D2 waiting
for ``stall_rob``, ``stall_int_iq``, ``stall_mem_iq``, ``stall_fp_iq``, ``stall_ldq``,
``stall_stq`` (the first lacking, in that order). A cycle without a group is empty:
``empty_icache_miss`` (an I-cache miss held in the last three cycles), else the latest
front-end redirect of the last six cycles, ``empty_refetch`` (a restart, a chase step or the
chase's end: the I-cache refetch behind it), ``empty_f1_bubble``, ``empty_f3_correction``,
``empty_chase_straddle`` (the chase stopped with a slot for the next address while an
instruction straddles in), else ``empty_fetch_queue``. The empty-cycle causes are attributed by
recency, not traced to the missing packet; the causes of a loop add up to its segment.

``app.perf_sort_hash`` on this release's RTL before the changes below: 59,685 cycles, 69,010
instructions, IPC 1.156, 2,224 mispredicts. 1,755 loops have a branch that waited for a load
renamed on the correct path (the other 338 average 34.94 cycles, mostly several loop
iterations between mispredicts without a load on the branch's latest source):

=====================================  =======  ===============================================
Segment                                Average  Histogram and causes
=====================================  =======  ===============================================
redirect to the first D0 instruction      2.63  1 cycle: 799 (buffer hits), 4: 955 (refetch)
to its rename                             1.00
to the rename of the critical load        9.54  1: 374, 5-7: 595, 10-14: 343, 15 or more: 324
load rename to dispatch                   1.01
load dispatch to issue (I1)               6.31  2 is the minimum; operand wait 4.31 (the
                                                address chain ``mv``, ``subw``, ``slli``,
                                                ``srli``, ``add``); store set, select, port 0
load issue to wakeup                      2.29  1: 1471; 7: 204, 13: 68, 15 or more: 12 (LSU
                                                replays)
wakeup to branch issue                    2.01  2 is the designed minimum; select wait 0.02
branch issue to resolution (E1)           1.00
resolution to redirect                    1.00  the registered ``br_update``
total                                    26.79  (13 to 14 cycles: 7 loops)
=====================================  =======  ===============================================

Classes: 1,191 predicted taken and resolved not taken (the exit of Shell sort's inner loop):
1,073 served by fall-through entries (110 of them with a straddling last parcel), 39 found no
free entry in F1, 79 had no entry for another reason; 1,033 predicted not taken and resolved
taken (the same loop continuing), none served (125 target entries allocated, none
prefetched). Loops that start with a refetch take 28.89 cycles, with a buffer hit 27.27
(``PERF misp_loop_start``): the restart saves its 3 cycles, but what follows it is the same.

Budget. The requirement's 1.6 is at most 43,131 cycles, 19.4 per mispredict at today's count;
the aim, with margin, is 17 cycles per loop against 26.79, 9.8 cycles less:

=====================================  =======  =====  ========================================
Segment                                Now      Aim    What would take it there
=====================================  =======  =====  ========================================
redirect to the first D0 instruction      2.63   1.2   serve the resolved-taken misses (1,033)
                                                       from target entries captured from the
                                                       fetch stream (the loop head passed F3
                                                       one iteration earlier)
to the critical load's rename             9.54   5.5   no F1 taken-prediction bubble on the
                                                       path to the load (loop head ``bgeu``,
                                                       back edges), the packet after a tail
                                                       held with it (no 3-cycle gap)
load dispatch to issue                    6.31   4.3   the address chain starts earlier with
                                                       the instructions above; the chain itself
                                                       is the program's
load issue to wakeup                      2.29   1.0   no LSU replay of the critical load
other segments                            6.02   5.0   the resumed packet into D0 in the cycle
                                                       of the hit (one cycle); the rest is at
                                                       its minimum
total                                    26.79  17.0
=====================================  =======  =====  ========================================

The first two rows are the front end's (about 5 cycles), the fourth the LSU's; no segment
alone closes the gap. The figures of the table are measured (``app.perf_sort_hash``, ``PERF
misp_*`` lines); the aims are estimates, none measured.

After the two attempts (6 and 7 above, both kept), ``app.perf_sort_hash``: 57,905 cycles,
IPC 1.192, 2,255 mispredicts (1,201 predicted taken and resolved not taken, 1,057 of them
served by fall-through entries; 1,054 the reverse, 7 served by target entries); ``PERF
restart_capture``: 45 target entries filled from slots, 2,801 chased packets in 1,845
restarts. 1,777 loops have a branch that waited for a load (the other 374 average 30.71):

=====================================  =======  =======  ======================================
Segment                                Before   After    Histogram after, remarks
=====================================  =======  =======  ======================================
redirect to the first D0 instruction      2.63     1.69  1: 806 (buffer hits), 2: 848 (chased),
                                                         4: 122 (refetch)
to its rename                             1.00     1.00
to the rename of the critical load        9.54    10.02  3: 401, 5: 354, 9: 225, 15 or more:
                                                         384 (the first instruction comes
                                                         earlier; the load's packet mostly not)
load rename to dispatch                   1.01     1.01
load dispatch to issue (I1)               6.31     5.51  operand wait 3.51 (from 4.31): the
                                                         address chain starts in the chased
                                                         packet
load issue to wakeup                      2.29     2.45  1: 1494; 7: 152, 13: 117 (replays)
wakeup to branch issue                    2.01     2.04  select wait 0.05
branch issue to resolution (E1)           1.00     1.00
resolution to redirect                    1.00     1.00
total                                    26.79    25.70  aim 17
=====================================  =======  =======  ======================================

What remains of the budget: 8.7 cycles per loop. The chase stops at a packet into which an
instruction straddles (the loop head ``0x180`` ends in the first half of ``srli``, so the
packet of the critical load, ``0x190``, is still fetched: 4 cycles after the chase step); a
slot keyed by address and straddle state would let the chase queue it too (estimated 2 to 3
cycles on the resolved-taken loops; not built). The outer-loop path of a resumed exit tail
(``0x174``, ``0x186``, then ``0x190``) has the same stop. The LSU replays (7 and 13 cycles in
283 loops, 0.6 cycles per loop) and the address chain (3.51 cycles) are outside the front end.

Next fetch, the straddle chase and the stale-slot rule
------------------------------------------------------

Before, with the accounting on the release's front end (the probe commit's sources, ``python3
dv/suite/run_suite.py --jobs 3 --build-threads 2 --build-jobs 1 --select
'^app\.(perf_sort_hash|perf_mispredict|perf_stream_mem30|perf_stream)$'``, which reproduces
the release's 57,905 cycles and loop segments): the front-end segment of ``app.perf_sort_hash``,
10.02 cycles per loop (1,777 loops / the 384 of 15 cycles or more), is renamed full 3.30 /
8.58, narrow at a taken branch 2.16 / 5.78, narrow with one packet queued 1.67 / 3.34, narrow
at the packet window's end 0.01 / 0.04, rest of a split group 0.01 / 0.04, stall on the
integer issue queue 0.07 / 0.32, on a checkpoint 0.00 / 0.02, empty after an F1
taken-prediction bubble 2.68 / 5.54, empty behind a refetch 0.12 / 0.18; no I-cache miss, F3
correction or chase straddle stop (the chase stopped at a straddle while the packet behind was
being fetched: those cycles count as the F1 bubbles and short queues of that fetch). CPI stack
before: base 17,265, narrow 3,024.5, mispredict 27,584.5, fetch empty 6,183, rename stall 347,
issue queue full 3,475. The largest causes were therefore the F1 bubble, the taken-branch cut
of the D0 group and the one-packet fetch, in that order.

Measured together after (one run of the sources with all three): ``python3 dv/suite/run_suite.py
--jobs 3 --build-threads 2 --build-jobs 1 --select
'^(app|mgmt|app_tage)\.(perf_\w+|fe_\w+|isa_rvc|isa_branch|kernel_sv39|rand_\w+)$'``, 135
passed, 0 failed. MPKI is the window's mispredicts (``PERF resume_buffer``) per thousand
instructions.

==============================  =====================  =====================================
Program                         Before                 After
==============================  =====================  =====================================
``app.perf_sort_hash``          57,905 cycles, IPC     57,124 cycles, IPC 1.208, MPKI 32.75
                                1.192, MPKI 32.68      (2,260 mispredicts)
``app.perf_mispredict``         IPC 0.928, MPKI 46.83  45,110 cycles, IPC 0.953, MPKI 47.60
``app.perf_stream_mem30``       6,461 cycles, 10.14    6,464 cycles, 10.14 B/cycle
                                B/cycle
``app_tage.perf_sort_hash``     IPC 1.123, MPKI 32.26  60,485 cycles, IPC 1.141, MPKI 33.02
``app_tage.perf_mispredict``    IPC 0.814, MPKI 47.55  52,630 cycles, IPC 0.817, MPKI 47.69
``mgmt.perf_sort_hash``         76,491 cycles, IPC     75,989 cycles, IPC 0.908
                                0.902
``mgmt.perf_mispredict``        57,231 cycles, IPC     58,104 cycles, IPC 0.740
                                0.751
``mgmt.perf_stream_mem30``      52,326 cycles          52,326 cycles
==============================  =====================  =====================================

Mispredict loop of ``app.perf_sort_hash`` after (``PERF misp_loop``, 1,793 loops; before 1,777):
25.44 cycles (25.70): redirect to the first D0 instruction 1.94 (1.69), to its rename 1.00, to
the critical load's rename 8.36 (10.02; 15 cycles or more: 253 loops, from 384), load rename
to dispatch 1.02, dispatch to issue 6.73 (5.51; operand wait 4.73, from 3.51), issue to wakeup
2.38, wakeup to branch issue 2.03, branch issue to resolution 1.00, resolution to redirect
1.00. The front-end segment is 1.66 cycles shorter, but the load now waits longer for its
address chain (the chain's producers are not earlier), so the loop gains 0.26 cycles. Loop
starts (``PERF misp_loop_start``): 1,105 refetches (27.71 cycles per loop), 1,033 buffer hits
(24.85); restart capture: 4,645 chased packets in 1,409 restarts (2,801 in 1,845 before).

The front-end segment after, by cause (``PERF misp_fe_cycles``, cycles per loop; all 1,793
loops / the 253 of 15 cycles or more): renamed full 3.42 / 10.31, narrow at a taken branch
2.05 / 6.48, narrow with one packet queued 1.40 / 3.38, narrow at the packet window's end
0.00 / 0.03, rest of a split group 0.01 / 0.08, stall on a checkpoint 0.01 / 0.05, on the
integer issue queue 0.18 / 1.27 (no other stall), empty behind a refetch 0.75 / 1.02, empty
after an F1 taken-prediction bubble 0.54 / 1.35, empty after an F3 correction, an I-cache
miss, at a chase straddle stop or with an empty queue otherwise 0.00; total 8.36 / 23.97.
What is left is the width: a group ends at every predicted-taken instruction (2.05 cycles,
the realigner does not pass a taken branch) and one 16-byte packet a cycle does not keep two
packets queued (1.40); the F1 bubble remains for the taken predictions the next-fetch table
does not hold or gets wrong (0.54). CPI stack after (``PERF cpi_stack``, slots of 228,496):
base 17,267, narrow 2,741.8, mispredict 28,722.2, fetch empty 2,823, rename stall 129,
issue queue full 5,417, other 24. With TAGE (``app_tage.perf_sort_hash``): segment 8.68,
narrow at a taken branch 1.94, one packet queued 1.26, F1 bubble 0.56, refetch 0.45.

Post-synthesis timing: the Application run (``make -f syn/syn.mk synth TOP=elm_frontend
CFG=app``, a heavy run) did not run: it waited for the heavy lock from 03:13 UTC and had not
got it when the window closed at 04:00. Management (``make -f syn/syn.mk synth
TOP=elm_frontend CFG=mgmt NUM_CORES=1``, sources of this section, slow corner, 2.5 ns, after
``repair_design``): WNS +505.7 ps, 0 failing end points, 76,110 cells, 10,775.4 um2; register
to register +505.7 ps (a BTB way macro's read through F1 to the gshare lookup RAM's read
address, 41 levels), input to register +720.5 ps, register to output +585.5 ps, input to output
+825.3 ps.

Post-synthesis timing of the Application ``elm_frontend`` (``make -f syn/syn.mk synth
TOP=elm_frontend CFG=app``, slow corner, 2.5 ns, worst slack after ``repair_design``): with
attempt 1, +386.5 ps (reg2reg +508.1 ps), 83,424 cells; with attempts 1 and 3 (this
release), +307.9 ps (reg2reg +424.7 ps, input to output +417.9 ps), 83,992 cells. The
Application ``elm_exu`` is not changed here.

After the F0 restructure (the AND-OR address select, the registered boot address, the restart
select without the target compare; same command, the front-end sources of this chapter):
+182.9 ps as synthesized and after ``repair_design`` (0 failing end points), 83,330 cells,
16,698.6 um2. The worst path is reg2reg, ``f3_rsp_q`` to the gshare lookup RAM's read address
(32 levels, the last net of fanout 16 to the RAM tiles); input to output +875.0 ps (from
+417.9 ps), the worst of it ``flush_i`` to ``ic_req_o``; ``br_update_i`` to ``ic_req_o`` takes
606.7 ps in 13 levels (4 of them buffers) with +893.3 ps slack; before, the input-to-output
slack of +417.9 ps left 1,082 ps for it (20 levels as synthesized). The stitched figure of
that cross-unit path (-175.2 ps after repair with the previous netlists) was not rerun.

With the capture slots and the restart chase (attempts 6 and 7; same command): 99,615 cells,
19,063.3 um2 (from 83,330 and 16,698.6: the four slots of about 660 bits and their selects);
+294.9 ps as synthesized and after ``repair_design``, 0 failing end points. The worst path is
now register to output, ``u_fetch_queue.head_q`` to ``dec_instr_o`` (32 levels); reg2reg
+466.5 ps (``last_parcel_q`` through the F3 scan and its correction to the gshare lookup RAM
address, 34 levels: the F3 path, which before started at ``f3_rsp_q``), input to register
+542.6 ps, input to
output +780.4 ps (``flush_i`` to ``dec_valid_o``). The cross-unit path from ``br_update_o``
was not re-stitched, and the Application ``elm_exu`` is not changed here.

Not yet built / known limits
----------------------------

* An indirect jump without a BTB entry is predicted to the last resolved indirect target; a
  wrong guess costs the F3 redirect and then the execute mispredict, as before.
* Capture slots keep the scan of the fetch that captured them: a chased or target packet's
  conditional branches are predicted as the gshare row of that earlier fetch predicted them,
  not with the restored history (as for tail entries). A packet with a return-stack operation
  is not chased.
* With TAGE (``elm_core_app_tage``) the capture fill of target entries costs IPC on
  the sort-and-hash kernel: 1.057 against 1.064 (``app_tage.perf_sort_hash``; 519 target
  entries, 424 filled from slots, 81 hits, 2,284 mispredicts against 2,194; the figures before
  are the TAGE chapter's, not rerun here). Gating the fill off for TAGE was not built.
* The target prefetch only uses idle fetch cycles. On the integer sort-and-hash kernel the
  front end requests in almost every cycle (the fetch queue holds 0 to 2 packets), so of 154
  target entries none was prefetched and the resume buffer served 30 of 2217 mispredicts
  (``app.perf_sort_hash``, ``PERF resume_buffer`` line; 61,717 cycles against 61,758 before
  the change). A variant in which the waiting prefetch took the next sequential request's
  cycle sent 174 prefetches and served 52 mispredicts from the buffer, but took 61,742
  cycles (the stolen fetch cycles cost more than the hits saved), so the prefetch keeps to
  idle cycles. In the Management configuration, whose front end is idle more often, 537
  prefetches were sent on the same kernel. (Those figures predate the tail entries of
  attempt 1 above.)
* Fall-through entries are allocated for every predicted-taken conditional branch while an
  entry is free; with 4 entries (Application) or 2 (Management) a loop's back edges hold
  them, and a branch that finds none is refetched.
* A BTB entry that F3 finds wrong is not invalidated (it is only overwritten by training).
* Conditional branches in a resumed bubble or target packet are predicted not taken; a tail
  entry holds only the rest of the branch's own packet, not the next packet (F0 fetches it on
  the resume, so a tail without a taken instruction is followed by a gap of up to three
  cycles).
* A commit flush clears the history.
* Every conditional branch takes a BTB entry (F3 trains the ones without); the F3 training
  of a cycle with a resolution training is dropped, and the branch is found again later.
* The I-cache way predictor, ITLB and next-line prefetch are the I-cache's.
* A D0 group spans at most two packets and ends at a predicted-taken instruction; fetch is one
  16-byte packet a cycle. Together they are the largest remaining causes of the mispredict
  loop's front-end segment (see Next fetch, the straddle chase and the stale-slot rule); a
  32-byte fetch with a realigner that takes four instructions across a taken branch is not
  built.
* The next-fetch table removes the F1 bubble only for taken predictions it holds (not for
  returns or conditional branches in the last parcel); it is not cleared by a flush.
* A resumed packet enters D0 in the cycle after the hit, not in the cycle of the hit.
* Target entries are allocated by the weakly-not-taken state of the branch's counter; an
  allocation by a per-branch estimate of recent mispredicts is not in these sources.
* Unit testbench: ``dv/unit/frontend`` (Application configuration only).
