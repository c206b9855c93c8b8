Rename and dispatch
===================

Function
--------

``elm_rename`` maps the architectural registers of up to ``Cfg.DecodeWidth`` uops a cycle to
physical registers (D1), takes the map-table checkpoints of branches, and dispatches the
renamed group into the ROB, the issue queues and the load and store queues (D2). It keeps the
integer and FP map tables, free lists and busy tables, restores a checkpoint in one cycle on
a mispredict and the committed state in one cycle on a commit flush.

Files in ``rtl/rename/``: ``elm_rename.sv`` (top: stage control, D1/D2 register, uop
assembly), ``elm_rename_group.sv`` (group cut), ``elm_rename_map.sv`` (map tables and their
checkpoint copies, one per class), ``elm_rename_freelist.sv`` (one per class),
``elm_rename_ckpt.sv`` (checkpoint allocation and masks), ``elm_rename_d2.sv`` (the D1/D2
register, the busy-table reads and the dispatch), ``elm_rename_busy.sv`` (one per class),
``elm_rename_dispatch.sv`` (D2 room check and index assignment).

Structures
----------

================================  ======================  ======================
Structure                         Application             Management
================================  ======================  ======================
Integer physical registers        128                     48
FP physical registers             128                     40
Integer free list (entries)       96                      16
FP free list (entries)            96                      8
Checkpoints                       8                       4
Map tables per class              2 + 8 checkpoint sets   2 + 4 checkpoint sets
Busy bits per class               128 int, 128 FP         48 int, 40 FP
================================  ======================  ======================

All are flops. Physical register 0 of the integer class is the permanent zero: x0 maps to
it in every table, it is never in the free list, never allocated and never busy. At reset
register ``r`` maps to physical register ``r`` in both classes and each free list holds
physical registers 32 and up.

Free list. A circular buffer of ``PhysRegs - 32`` entries with three wrap-bit pointers: the
head (next pop), the committed head and the tail. Rename pops from the head in program
order; retirement pushes each ``old_pdst`` at the tail and advances the committed head by the
same count, because the oldest popped registers belong to the retiring uops. Hence
``tail - committed head = Entries`` always, and every physical register is held exactly once
by the committed map or the buffer. A commit flush sets the head to the committed head, a
checkpoint restore to the head saved with the checkpoint: no search. Pointers wrap by
compare, so 96 entries need no power of two.

Checkpoint. Each holds both speculative map tables (32 x 7 bits each) and both free-list
heads, which is the whole speculative rename state: the busy bits describe physical
registers, not mappings, and stay valid across a restore; the committed tables and tails are
not speculative. Front-end state (history, return stack) is kept by the front end, which
receives ``ckpt_take_o`` with the branch's ``fe_state`` and resume-buffer binding. The
checkpoint unit keeps per checkpoint a valid bit and the branch mask of its branch.

Pipeline
--------

**D1 (rename)**, on the uops of the D0/D1 register:

1. Group cut (``elm_rename_group``). The uops not yet renamed start at ``start_q`` and are
   shifted to slot 0. The cut stops before the second ``needs_ckpt`` uop, or before the
   first one when no checkpoint is free; the uops before the cut rename in this cycle.
2. Allocation. Slot ``s`` with an integer destination takes ``int_pop[k]`` where ``k`` is the
   number of older integer destinations in the group (likewise FP); the free lists present
   their next ``DecodeWidth`` registers combinationally.
3. Map read with intra-group dependences: a source takes the ``pdst`` of the youngest older
   slot of the group that writes the same register of the same class, else the speculative
   table; ``old_pdst`` likewise. Sources of type ``RtNone`` get physical register 0.
4. Checkpoint: the first ``needs_ckpt`` uop takes the lowest free checkpoint. Its copy is the
   map just after that uop (the writes of the slots up to and including it, so a JALR's link
   survives its own mispredict) and the free-list heads after its pops.
5. Masks: every uop gets ``br_mask`` = all allocated checkpoints (all belong to older
   branches) minus one resolved correctly in this cycle; uops after the checkpointed branch
   also get its bit. The branch's ``br_tag`` is its checkpoint.
6. The busy bits of the new registers are set; the result enters the D1/D2 register.

``dec_ready_o`` rises when the last uop of the decode group renames; a split group keeps its
rest in the D0/D1 register with ``start_q`` pointing at it.

**D2 (dispatch)**, on the D1/D2 register: the whole group dispatches when

* ``rob_free_i`` >= uops in the group,
* ``int_iq_free_i``, ``mem_iq_free_i``, ``fp_iq_free_i`` >= uops with that ``iq`` (uops with
  ``fu = FuNone`` or ``exc_valid`` go to the ROB only),
* ``ldq_free_i`` >= uops with ``FuLd`` or ``FuAmo``, ``stq_free_i`` >= uops with ``FuSt`` or
  ``FuAmo``,
* and no mispredict or flush is present in the cycle.

It assigns ``rob_idx = rob_tail_i + s``, and ``ldq_idx``/``stq_idx`` as the tails plus the
older loads/stores of the group (own entry for a load/store, the other queue's tail for
ordering), all with wrap bit and compare against the queue size. ``prs*_busy`` are read from
the registered busy tables: the wakeups and cancels of this cycle count for the uops
dispatched from the next cycle on. The issue queues match the wakeups of the dispatch cycle
themselves and apply its cancels to the uops dispatched in it one cycle later (the issue
chapter, Load speculation and replay: late cancel), so that no select, wakeup or withdrawal
of the issue units reaches the dispatch or the queues' allocation in its cycle. Then
``dis_rob_valid_o`` is raised for every uop and ``dis_int/mem/fp_valid_o`` by ``iq``; the
receivers write at the clock edge. The outputs are combinational from the D1/D2 register and
the free counts; the receivers must count a dispatch in their free counts of the next cycle.
``stall_rob_o`` and ``stall_iq_o`` (performance events) are high while a group waits in D2
(no kill) with fewer free ROB entries, respectively fewer free entries in one of its issue
queues, than it needs; both may be high together.

Latency: a decode group in the D0/D1 register in cycle t renames in t (D1), sits in the D1/D2
register in t+1 and dispatches in t+1 at the earliest (D2); it is in the ROB and issue queues
in t+2, where the issue unit can select it (I0).

Stalls
------

D1 renames nothing in a cycle when any of these holds:

* the D1/D2 register holds a group that does not dispatch in this cycle;
* the uops up to the cut need more integer registers than the integer free list holds
  (registered count, ``tail - head``), or likewise FP (no partial group on this stall);
* the first remaining uop needs a checkpoint and none is free (with uops before it, those
  rename and the branch waits);
* a flush or mispredict is present.

A second ``needs_ckpt`` uop in the remaining group does not stall: it starts the next cycle's
group. A checkpoint freed in a cycle becomes allocatable in the next cycle.

D2 dispatches nothing when one of the room checks above fails or on a kill. A dispatch stall
holds D1 only if D1 has something to rename (the stages advance together, no bubble).

Busy table
----------

Set at allocation (D1), cleared by a wakeup of its tag, set again by a cancel. Both arrive on
``wakeup_i``/``cancel_i`` with their class in the ``fp`` bit; they update the table at the end
of their cycle, and dispatch reads the table as registered. A wakeup wins over a cancel of
the same register in the same cycle (the value is scheduled again; the issue units do not
send such a cancel), an allocation over both. A commit flush clears every bit:
registers of the committed map hold retired values, all others are free and are set again
when allocated. The issue unit must not send a wakeup or cancel for a uop that has been
killed, since its register may be reallocated.

Kill and flush
--------------

* Mispredict (``br_update_i.valid && mispredict``, no flush): both speculative maps and both
  free-list heads are restored from checkpoint ``ckpt``; that checkpoint and every checkpoint
  whose mask holds it are freed; D1/D2 and the split state are emptied (every uop in rename is
  younger than any executing branch; an assertion checks that each carries the bit).
* Correct resolution: the checkpoint is freed and its bit is cleared in the masks of the
  other checkpoints, of the uops in D1/D2, and of the uops leaving on ``dis_uop_o`` in that
  cycle.
* Commit flush (``flush_i.valid``, wins over a branch update): the speculative maps take the
  committed maps including the retirements of the same cycle, both free-list heads return to
  the committed heads (after this cycle's retirements), all checkpoints are freed, the busy
  bits are cleared, D1/D2 is emptied.
* Retirement: each ``retire_i`` slot with ``rd_we`` writes the committed map of its class
  (``rd_fp``; integer ``rd = 0`` is ignored) and pushes ``old_pdst`` on that class's free
  list. Several retirements to one register in a cycle: the youngest wins. Retirement must
  report ``rd_we`` exactly for the uops that rename gave a destination (``rd_type !=
  RtNone``).

Assertions
----------

* Free list: ``free + in flight = Entries`` and ``tail = committed head`` with the wrap bit
  flipped (conservation); pops never exceed the free count; no pop in a restore cycle;
  pointer ranges.
* Register accounting (simulation only, across the free list and the maps): every physical
  register is held exactly once by the committed map or the free-list buffer, and no register
  in the free part is mapped by the speculative map (no double allocation).
* Checkpoints: one-hot allocation of a free checkpoint, a take only with a free checkpoint
  and never in a kill cycle, a branch update names an allocated checkpoint, masks name only
  allocated older checkpoints.
* Maps: x0 stays mapped to physical register 0; no allocation for x0.
* Dispatch: slots contiguous, a queue valid only with its ROB valid, no dispatch in a kill
  cycle, unique ROB indices, unique load- and store-queue indices among the group's loads and
  stores; D2 masks name allocated checkpoints. In ``elm_rename_dispatch`` (whose clock and
  reset inputs serve only these checks): a dispatched group within the free counts of the
  ROB, each issue queue and the load and store queues (counted independently of the room
  logic), at most one issue queue per uop, a uop with a functional unit names a queue.
* Busy tables: a flush clears every bit, an allocated register, or a cancelled one not woken
  in the same cycle, reads busy in the next cycle, register 0 of the integer class is never
  busy, allocations in range and distinct within a cycle.
* Decode side: the decode group is held until ``dec_ready_o``; a split group keeps its rest.

FP class
--------

The FP class has its own speculative and committed map tables (``elm_rename_map`` with
``ZeroReg = 0``: f0 is a real register), circular free list of ``FpPhysRegs - 32`` entries,
busy table and checkpoint copies, taken and restored in the same cycle as the integer ones
(one checkpoint holds both classes). A uop's ``rd_type``, ``rs1_type``, ``rs2_type`` and
``rs3_type`` select the class of each register; FP uops read rs3 (fused multiply-add). The
FP busy table is cleared by ``fp_wakeup_i`` (the FP side's wakeups: FMA and misc results
scheduled by latency, divide/square-root grants and the speculative FP load wakeups) and set
again by ``fp_cancel_i``, the withdrawal of an FP load's wakeup (the only FP wakeup that is
withdrawn), with the same timing as the integer table. Retirement frees ``old_pdst`` into the
list of the class given by ``rd_fp``.

Verification status
-------------------

Lint (Verilator ``-Wall``, slang) and Yosys ``check -assert`` pass in both configurations. A
designer's random smoke test (not committed) with a reference model of renaming (map tables,
checkpoint snapshots, in-order ROB, load and store queues, busy model with wakeups and
cancels, random mispredicts and flushes, random issue-queue room) ran 20,000 cycles per
configuration on a fixed seed with all assertions on and random initial state, and passed;
it checks every dispatched uop's ``prs``, ``old_pdst``, ``pdst`` uniqueness, busy bits,
``br_mask``, ``br_tag`` against ``ckpt_take_o``, queue indices and the dispatch decision.
The unit testbench (``rename.app``, ``rename.mgmt``: ``tb_elm_rename`` against its reference
model, 20,000 cycles per configuration) checks every dispatched uop's busy bits against the
model's busy state before the wakeups and cancels of the dispatch cycle.

Not yet built
-------------

* Timing across units: the issue units' withdrawals (``elm_exu`` > ``elm_rename`` and the
  pairs into the issue units through dispatch, Application stitch of ``d1034b0``) no longer
  reach dispatch (see the issue chapter, Timing across units); not measured in a stitch
  after the change. The longest D1 path is expected to be: head pointer + k, 96:1 free-list
  read, pdst select, map and checkpoint write mux.
