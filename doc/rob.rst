Reorder buffer
==============

``elm_rob`` (``rtl/rob/elm_rob.sv``, with ``elm_rob_bank``) keeps every dispatched uop in
program order from dispatch (D2) to retirement, records completion, exceptions, refetch
requests and FP flags, and presents the oldest entries to the commit unit.

Structure
---------

=========================  ==========================  ==========================
                           Application                 Management
=========================  ==========================  ==========================
Entries (``RobEntries``)   96                          32
Banks (``DecodeWidth``)    4, 24 rows each             2, 16 rows each
Retire slots               4                           2
Completion ports           5 (2 ALU, 2 address pipes,  3 (1 ALU, 1 address pipe,
                           1 LSU)                      1 LSU)
=========================  ==========================  ==========================

* The ROB is a circular queue of flops. Indices (``elm_rob_idx_t``) carry a wrap bit at
  bit ``RobIdxW``; the entry number (``0`` to ``RobEntries - 1``) is in the low bits, so the
  shared age compare ``elm_rob_older`` works in both configurations. Because 96 is not a
  power of two, an index is advanced by adding at most 4 and subtracting ``RobEntries``
  (and flipping the wrap bit) when the sum reaches it: one compare, no modulo.
* Entry ``i`` lives in bank ``i mod DecodeWidth`` (the low index bits, since the width is 2
  or 4), row ``i / DecodeWidth`` (the upper bits). A dispatch group of up to
  ``DecodeWidth`` consecutive entries and a retirement group of up to ``CommitWidth``
  (``<= DecodeWidth``) consecutive entries touch each bank at most once: each bank has one
  write port (dispatch) and one read port (head). Bank ``b`` takes dispatch slot
  ``(b - tail_bank) mod W`` in the tail row, or in the next row when ``b`` is below the
  tail bank; the head read works the same way, and slot ``k`` of ``head_o`` is the output
  of bank ``(head_bank + k) mod W``.
* Per entry (``elm_rob_bank``): static fields written at dispatch (pc, raw, is_rvc, rd,
  rd_type, pdst, old_pdst, is_load = ``fu == FuLd``, is_store = ``fu == FuSt``, is_csr =
  ``fu == FuCsr``, is_br = ``needs_ckpt``, sys, serialize, flush_after) and the completion
  state (complete, exc_valid, exc_cause, refetch, fflags).
* ``tval`` (64 bits) is held once for the whole ROB: the value of the oldest excepting
  entry, with that entry's index. Every ``head_o`` slot shows it; it is meaningful for the
  oldest excepting entry, which is the only one the commit unit traps on.

Timing
------

All outputs are combinational from the registers (head, tail, entries); all updates take
effect at the next edge.

* Dispatch (D2): ``dis_valid_i`` slots are contiguous from 0 and slot ``s`` takes entry
  ``tail_o + s`` (its ``rob_idx`` must equal that, checked by SVA). ``free_o`` is
  ``RobEntries`` minus the occupancy at the start of the cycle: it does not count this
  cycle's dispatch or retirement, so dispatch of ``n`` uops is allowed when
  ``n <= free_o``. Uops with ``fu == FuNone`` or ``exc_valid`` are complete at dispatch.
* Completion: ``complete_i[p]`` in cycle t is visible on ``head_o`` in t+1. It sets
  complete, ORs refetch and fflags, and records the exception only if the entry has none.
  Several ports hitting the same entry in one cycle merge; the lowest port's exception wins.
* Retirement: the commit unit reads ``head_o``/``head_valid_o`` in cycle t and returns
  ``retire_cnt_i``; the head advances at the end of t.

Decode-time exception values (``tval``)
---------------------------------------

======================================  =============================================
Cause at dispatch                       tval
======================================  =============================================
Instruction misaligned, access, page    pc, or pc + 2 when ``exc_hi`` (second parcel)
Illegal instruction                     the raw encoding (RVC: the 16-bit parcel)
Breakpoint                              pc
Environment call and others             0
======================================  =============================================

Completions bring their own tval. The holder is replaced by an accepted completion with an
exception that is older than it; a dispatch with an exception fills the holder only when it
is empty (a dispatched uop is younger than every allocated one). The holder is cleared by a
flush and by a mispredict older than it (everything younger is discarded with it).

Of several excepting completions in one cycle the oldest is taken (on equal indices the lower
port). The selection is built for the port count (9 in the Application configuration): every
pair of ports is ordered by ROB index side by side, in parallel with the acceptance checks,
and so is every port against the holder; the winner is the accepted excepting candidate that
goes before every other candidate (an AND across the ports, asserted one-hot), selected with a
one-hot AND-OR. A chain of compares through the ports, each against the previous winner, was
68 logic levels deep and missed 2.5 ns by 1.1 ns; the parallel form is 25 levels
(doc/physical.rst).

Kill and flush
--------------

* ``br_update_i`` with ``mispredict``: the tail becomes ``rob_idx + 1``. In the same cycle,
  head slots younger than the branch are shown invalid, so the commit unit never retires
  an entry that is being discarded, and a dispatch group of that cycle (all younger than the
  branch) is dropped.
* Completions are accepted only for allocated entries (``head <= rob_idx < tail``) that the
  mispredict of the same cycle does not discard. A uop killed by a mispredict may complete
  in the next cycle; its index is then outside the range and it is ignored. The entry can
  only be reallocated after the front end has refetched (several cycles), so a late
  completion never reaches a new occupant.
* ``flush_i``: the tail is set to the head; the ROB is empty in the next cycle; dispatch and
  completions of that cycle are dropped; ``head_valid_o`` is low during the flush cycle.
  A flush wins over a mispredict of the same cycle.

Assertions
----------

Occupancy never above ``RobEntries``; dispatch never beyond ``free_o``; dispatch slots
contiguous and ``rob_idx`` equal to ``tail + slot``; ``retire_cnt_i`` not above the number
of valid head slots; no retirement in a flush cycle; empty the cycle after a flush; a
mispredicting branch is allocated. Per bank (``elm_rob_bank``, whose reset input serves only
these checks): dispatch and completion rows in range, no completion of the row being
dispatched, a recorded exception and its cause kept until the row is dispatched again.

Not yet built
-------------

* The per-entry state is not reset (only allocated entries are read; dispatch initializes
  them).
* There is no parity on the entries.
