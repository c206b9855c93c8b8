Unit interfaces and timing contracts
====================================

This chapter fixes what passes between the units of ``elm_core``: the structs of ``elm_pkg``
(``rtl/pkg/elm_pkg.sv``), the cycle in which each signal is valid, and the ordering and kill
rules every unit obeys. The port lists of the units are in their RTL headers; the external
ports of ``elm_core`` are in the integration chapter.

Conventions
-----------

* All signals are synchronous to ``clk_i`` except the reference-domain part of the safety unit.
  ``rst_ni`` is asynchronous, active low, and synchronized inside ``elm_core`` by
  ``elm_rst_sync``.
* Struct fields are sized for the Application configuration; a smaller configuration uses the
  low part of an index and leaves the upper bits zero. Arrays of ports are sized by the
  configuration (``Cfg.DecodeWidth``, ``Cfg.CommitWidth``, ``Cfg.NumAlu``,
  ``Cfg.NumAddrPipes``).
* Groups of slots (decode, dispatch, retirement) are contiguous from slot 0, slot 0 oldest.
* A ``valid``/``ready`` pair transfers when both are high; ``valid`` never waits for ``ready``
  and the payload is stable while ``valid`` is high and ``ready`` low. A flush may drop a
  pending ``valid`` inside the core.
* Queue indices (ROB, load queue, store queue) carry a wrap bit above the entry index; ``a`` is
  older than ``b`` when the wrap bits are equal and ``a`` is smaller, or the wrap bits differ and
  ``a`` is larger (``elm_rob_older``).

Kill and flush
--------------

* Every uop past rename carries ``br_mask``: one bit per unresolved checkpoint it depends on.
  A branch's own checkpoint ``br_tag`` is not in its own mask.
* ``elm_br_update_t`` comes from ALU0 one cycle after the branch's E1 (registered), at most one
  per cycle. When ``valid && mispredict``, every unit kills in that same cycle each uop whose
  ``br_mask[ckpt]`` is set, the rename unit restores checkpoint ``ckpt``, the ROB moves its
  tail to the entry after ``rob_idx``, and the front end restarts at ``target``. When
  ``valid && !mispredict``, every unit clears bit ``ckpt`` from every mask it holds and the
  checkpoint is freed. A uop entering a unit in the same cycle as a ``br_update`` applies it
  too (the producer of the uop must pass the update through, or the receiver applies it to the
  incoming uop).
* ``elm_flush_t`` comes from the commit unit (registered). When ``valid``, every unit drops all
  speculative state in that cycle; the front end restarts at ``pc``; the rename unit copies the
  committed map tables into the speculative ones and frees every checkpoint. Committed state
  (the store buffer, the caches, retired CSR writes) survives a flush. A flush and a
  ``br_update`` in the same cycle: the flush wins.

Front end to decode
-------------------

* The I-cache fetch port takes one 16-byte aligned request per cycle (``ic_req_valid`` /
  ``ic_req_ready``) and answers in request order. Unlike the other handshakes the request is
  not held: F0 presents the packet it wants in that cycle and may change or withdraw it (a
  redirect) while ``ic_req_ready`` is low, which depends on I-cache flops only. A request
  accepted in the cycle of ``ic_flush`` belongs to the new path and is answered; a hit answers two cycles after the request
  (F0 request, F1 array read, F2 response). ``ic_flush`` drops every request in flight (their
  responses never appear); a refill already started completes and fills the line.
* D0 presents up to ``DecodeWidth`` realigned instructions (``elm_fetch_instr_t``) from the
  fetch queue head; the group is taken whole when ``dec_ready`` is high. An RVC instruction is
  already expanded in ``instr`` and kept in ``raw``.
* The decode unit registers decoded uops into the D0/D1 register. Everything in decode is
  younger than every uop in the back end, so any mispredict or flush empties it.

Rename and dispatch
-------------------

* D1 renames a group: map-table reads with intra-group dependences, free-list pops, one
  checkpoint at most (for the first uop with ``needs_ckpt``; a second one waits a cycle). When
  it takes checkpoint ``c`` it sends ``elm_ckpt_take_t`` to the front end with that branch's
  ``fe_state`` and resume-buffer binding.
* D2 dispatches a whole group when the ROB, the issue queues and the load and store queues all
  have room for it. It assigns ``rob_idx = rob_tail + slot``, ``ldq_idx`` and ``stq_idx`` in
  program order (a load's ``stq_idx`` is the store-queue tail at dispatch, a store's
  ``ldq_idx`` the load-queue tail), reads the busy table into ``prs*_busy`` (a wakeup or cancel
  of the same cycle is applied), and raises ``dis_rob_valid`` for every uop and one of
  ``dis_int_valid``, ``dis_mem_valid``, ``dis_fp_valid`` per the uop's ``iq``. Uops with
  ``fu == FuNone`` or ``exc_valid`` enter the ROB complete and no queue.

Issue, wakeup and execute
-------------------------

* A wakeup (``elm_wakeup_t``) in cycle t makes a consumer eligible for select in cycle t+1;
  the consumer reads the register file in I1 (t+2; writes of the same cycle are forwarded)
  and finds the operand on a result bus or the register file for its E1 in t+3.
* Fixed-latency producers (ALU 1 cycle, multiplier 3 cycles) are woken by the issue unit
  itself, timed by latency. The divider requests a write slot on its port and the issue unit
  keeps that port's select free for it.
* Loads wake their consumers speculatively in M0 (``ld_wakeup``); the load's E1-equivalent
  result (``ld_wb``) is on the result bus in M0 + 3. If the load does not produce its data in
  M2 (miss, bank conflict, forwarding stall, ECC replay) the LSU raises ``ld_cancel`` in M2; the
  issue unit returns every uop that issued in the load's shadow on that value to waiting, and
  the busy table sets the register busy again. The load itself completes later from the load
  queue (refill beat or replay), with a new wakeup three cycles before its ``ld_wb``.
* ``cancel_o`` of the issue unit lists every withdrawn wakeup of the cycle (loads and uops
  woken by them), so that the busy table matches the issue queues.
* Register write-back (``elm_wb_t``) writes the register file at the end of the cycle and
  bypasses to E1 in the same cycle.

Completion and commit
---------------------

* ``elm_complete_t`` marks a ROB entry complete and records an exception (cause and tval).
  A later completion of the same entry may set ``refetch`` (memory ordering violation); an
  exception, once recorded, is never cleared by a completion.
* The ROB presents its ``CommitWidth`` oldest entries; the commit unit retires the oldest
  ``retire_cnt`` of them in a cycle and reports them on ``retire_o`` (registered, same cycle as
  the ROB update). Rename frees each ``old_pdst`` and updates the committed map table; the LSU
  retires loads and marks stores committed (at most one store per cycle).
* Traps, interrupts, MRET/SRET, FENCE.I, refetch and CSR writes are taken at the ROB head and
  end with ``flush_o``. A CSR uop issues only as the ROB head; ALU0 sends an
  ``elm_csr_req_t`` read request in its I1, the CSR file answers from a register in E1, and
  the write request follows registered from E1 (performed two cycles after the read). From
  the write request until the CSR uop retires, the commit unit takes no interrupt.

Memory
------

* Address pipe: I0 select, I1 register read, M0 address add (D-cache index ``dc_ld_req`` sent
  from the adder), M1 DTLB lookup and array read, M2 tag compare (``dc_ld_tag`` with the
  physical address and ``dc_ld_rsp`` in the same cycle), store-queue forwarding merge, align
  and sign-extend; ``ld_wb`` registered, valid in M0 + 3.
* A miss accepted in M2 (``miss_ok``) names an MSHR; the D-cache broadcasts refill beats
  (``elm_dc_refill_t``) in critical-first order and each waiting load completes from the beat
  of its bank. A ``nack`` makes the LSU replay the load from the load queue, reserving an
  address pipe through ``mem_block``.
* Committed stores leave the store buffer one per cycle (``dc_st_valid``/``dc_st_ready``) into
  the D-cache merge buffer; ``dc_st_idle`` means the merge buffer is empty.
* Device accesses go from the LSU straight to the bus interface unit, only for the uop at the
  ROB head, one at a time. ``dev_ld_pending`` blocks interrupts, debug halts and triggers from
  the first request cycle of a device access or an LR, SC or AMO until it retires (load-store
  unit chapter).

Bus interface unit
------------------

* Each client has one request port (``elm_biu_req_t``, valid/ready) and one response port
  (``elm_biu_rsp_t``) that is always accepted. ``tag`` is the client's slot and returns with
  every beat. Line reads return four beats, critical row first, each with its ``beat`` index;
  line writes and word writes return one response with ``last``; errors come in ``err``.
