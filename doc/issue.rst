Issue queues
============

Function
--------

``elm_issue`` holds the dispatched integer and memory uops until their operands are ready,
picks the oldest ready uop per port, wakes the consumers of each result at the right time and
replays the uops that were issued speculatively behind a load that did not produce its data.
It drives the I1 issue packets of ``elm_exu`` and the wakeup and cancel lists of the rename
busy table.

Files: ``elm_issue`` (top), ``elm_int_iq`` (integer queue), ``elm_mem_iq`` (memory queue),
``elm_mem_iq_src`` (source readiness of the memory queue: address, integer and FP store data),
``elm_mem_iq_ssdep`` (store-set dependences of the memory queue),
``elm_iq_age_matrix`` (age order and picks), ``elm_iq_src`` (readiness of one entry source),
``elm_iq_alloc_src`` (readiness of a source entering the queue), ``elm_iq_dis_kill_chk``
(simulation checker of the dispatch after a kill, used by this unit and the FP issue unit).

Structures
----------

=========================  ===================  ===================
Structure                  Application          Management
=========================  ===================  ===================
Integer queue              24 entries, P0 + P1  8 entries, P0 only
Memory queue               24 entries           8 entries
Address pipes              2                    1
Store-data port            1                    1
Wakeup tags per cycle      4 (NumWb)            2 (NumWb)
Load-speculation mask      6 bits               3 bits
Age matrix                 24 x 24 flops each   8 x 8 flops each
=========================  ===================  ===================

Each entry keeps the uop, its branch mask (updated every cycle), a ready bit and a
load-speculation mask per source, and an issued flag with the mask of the issued uop. The
memory queue keeps separate address and data parts per entry.

Port assignment (integer queue): branches and CSR uops are bound to P0, multiplies and divides
to the last port (P1; P0 in Management), both at allocation. ALU uops are bound to no port:
they request on every port whose class check allows a single-cycle uop. P0 grants its oldest
requester; P1 grants its oldest requester, or its second-oldest when the oldest is the ALU uop
that P0 granted in the same cycle. The age matrix gives both picks for every request vector in
parallel, so the P1 choice is one AND-OR compare with the P0 grant and a 2:1 mux after the
picks, not a second select in series. The two oldest ready ALU uops therefore issue together
whatever their dispatch order, and a ready ALU uop never waits behind a branch on P0 while P1
is idle.

Pipeline
--------

* D2 (allocation): up to ``DecodeWidth`` uops enter the lowest free entries. Each source is
  ready when a wakeup of the same cycle matches or the busy bit from rename is clear; its mask
  is taken from the matching wakeup or from the recent speculative wakeups (port wakeups of the
  last cycle, load wakeups of the last two cycles). A recent wakeup that is already known to
  be cancelled makes the source wait. The busy bit is rename's registered table: it holds the
  wakeups and cancels up to the previous cycle, so the wakeups of the dispatch cycle are
  matched here and its cancels are applied in the next cycle (late cancel, below).
* I0 (wakeup and select): a request is an entry that is valid, not issued, with both sources
  ready, of a class the port allows this cycle, (for ``serialize`` uops) at the ROB head, and
  (address parts) not held by a store-set wait. The ROB head is a registered flag per entry,
  set in the cycle after the ROB's head register names the entry's uop: a serializing uop
  stays at the head until it issues and completes, so the flag is never stale, and the ROB's
  head register reaches only that flag, not the select.
  The age matrix grants per port the requester with no older requester; the address pipes
  take the oldest and the second oldest (exactly one older requester), both computed in
  parallel. ``mem_block_i[p]`` takes pipe p out of the pick; the remaining pipe gets the
  oldest. The selected uop is muxed out and registered into the I1 packet (``iss_*_o``).
* The wakeup of an ALU-class uop is its select: the selected destination tag is compared by
  every entry source in the same cycle (back-to-back issue).

Store-set wait
--------------

The LSU's store-set predictor (see the load-store unit chapter) gives, one cycle after
dispatch, each load and store slot's SSIT hit (``hint``, registered) and, from the LFST, the
store-queue index of its set's last fetched store. ``elm_mem_iq_ssdep`` keeps a dependence
matrix of N x N bits: in the cycle after allocation an entry whose slot has a prediction is
matched against the queue (a valid store with that store-queue index, wrap bit included,
older than the entry: in an earlier group or in an earlier slot of the same group, with its
address part not issued for good) and records the matching entry. Its address request is
blocked while a recorded store's address part waits for select, so the store's select in t
releases it for select in t+1, as a wakeup does; a store whose speculative select is
cancelled blocks it again. In the cycle after allocation an entry is blocked when its slot
hit the SSIT (the LFST result arrives late in that cycle); other entries are never held, so
the wait adds nothing to a uop without a prediction. A dependence bit is cleared when the
store's address part is issued for good or its entry is freed, so a reused entry inherits
none, and every dependence points to an older uop (no cycle, no deadlock). A stale LFST
entry names a store that has issued, a store that is not older, or none: no wait.

Wakeup timing
-------------

==================  ===========================  ==============================
Producer            Wakeup                        Select-to-select latency
==================  ===========================  ==============================
ALU, branch, CSR    select cycle                 1
Multiply            select + 2                   3
Divide              slot grant (write-back - 3)  variable
Load                M0 (``ld_wakeup_i``)         3 from the load's select
==================  ===========================  ==============================

The smoke test measured ALU->ALU 1, mul->ALU 3 and load->ALU 3 cycles (select to select) in
both configurations.

Write-back slot of the multiply/divide port: a multiply selected in t writes back in t+5,
which is the slot of a single-cycle uop selected in t+2 and of a divide granted in t+2, so
both are held off while ``mul_sel_q2`` is set. The divider raises ``div_wb_req_i`` when its
result is ready; the FP side's FP-to-integer results use the same request (``elm_exu_wb``
forwards the divider's request first, else the FP side's). The grant ``div_wb_gnt_o`` is
given when no multiply holds the slot, blocks the port's single-cycle select of that cycle
and wakes the destination. Grants may come in consecutive cycles (the divider drops its
request in the cycle after its grant, the FP-to-integer buffer moves to its next entry), so
FP-to-integer results are written one per cycle (``app.perf_fp_to_int``). While a request
waits, new multiplies on the port are held off, so the grant comes within two cycles. A
divide is selected only when the divider is free and no divide is in I1 or E1.

Load speculation and replay
---------------------------

The mask helpers (``elm_spec_age``: the mask one cycle later; ``elm_spec_hit``: a bit of
age three whose load is cancelled now) are functions of ``elm_pkg``, used by this unit, the
queues, the FP issue unit and both execution units, each at its configuration's width.

Every ready value carries a mask of (address pipe, age) bits, age 1 to 3 cycles after the
pipe's load wakeup. Wakeups pass their mask (aged by one) to the consumers, so a uop woken by
an ALU uop that itself issued speculatively inherits the load's bit. The LSU cancel of M2 is
registered (``ldc_q``, the cycle after M2); it resolves the bits of age three. A pipe has one
load per cycle, so a bit names one load whatever its class: ``ldc_q`` takes the cancels of
integer and FP loads (an FP load's bit reaches this unit through FP store data), the busy-table
withdrawal only the integer ones:

* Sources with a cancelled bit become not ready (they wait for the producer's next wakeup);
  requests are blocked in that cycle.
* Issued entries with a cancelled bit return to waiting; issued entries whose mask ages out
  are freed. An entry with no speculative source is freed at select.
* ``elm_exu`` drops the uops in I1 and E1 (and M0 of the address pipes and store data) that
  carry the cancelled bit, with the same registered cancel and the mask sent in the packet.
* ``cancel_o``: the load's own register in its resolve cycle (unless the LSU wakes it again in
  the same cycle), and each port wakeup two cycles after it was sent when its mask was
  cancelled. One withdrawal per port and per load pipe per cycle fits in ``NumWb`` entries.
  A withdrawal loses against a new wakeup of the same register in the same cycle on any port
  or load pipe: a replayed producer may be selected again on another port in the cycle its
  earlier wakeup is withdrawn, and its new wakeup must stand (rename's busy table also lets
  a wakeup win over a cancel of the same cycle).

Late cancel. Rename's dispatch reads the registered busy tables, so a withdrawal sent in cycle
t marks its register busy for the uops dispatched from t+1 on; a uop dispatched in t may enter
its queue with that source ready (the busy bit still clear, no recent wakeup covering it: the
load's own register three cycles after its wakeup, a port wakeup two cycles after it was
sent). Both issue units register the withdrawals of t (this unit its ``cancel_o`` and the FP
load withdrawals for FP store data, the FP issue unit its ``fp_cancel_o``), and in t+1 every
source allocated in t that reads a register of that class and matches one is not ready: it
waits for the producer's next wakeup, which wins if it comes in t+1. A source allocated in t
cannot request before t+1, so the late cancel reaches every such uop before its first select
and costs no cycle. Hazards and why they do not arise: a source woken at allocation by a
wakeup of t is not withdrawn late (the withdrawal of t loses against that wakeup and is not
sent); a source that does not read a register of the class (x0, an FP store's integer data
part, an integer store's FP data part) ignores the late cancel; a source allocated before t
was covered by the recent wakeups and its mask, or by the busy bit. The unit test ``issue.iq_src``
(``tb_elm_iq_src``: directed cases of the late cancel, then 20,000 random cycles against a
model of the entry source written from this section) checks ``elm_iq_src`` alone.

Kill and flush
--------------

A mispredicting ``br_update_i`` kills every entry, I1 packet and multiply-wakeup stage whose
mask has bit ``ckpt``; a correct one clears the bit everywhere, including uops allocated or
selected in that cycle. ``flush_i`` empties both queues and the I1 packets. A killed uop's
wakeup may already have been sent; its consumers are younger and killed too.

The LSU's load wakeup (``ld_wakeup_i``) is not killed by the resolution or the flush of its
own cycle (see the LSU chapter): that kill would put the registered resolution in front of
this unit's wakeup, the load's ``cancel_o`` (its re-wake compare) and, through the rename busy
table, the dispatch into the queues' load-speculation masks, a chain across four units that
missed 2.5 ns in the Management stitch (physical chapter). A killed load's wakeup is
harmless here: the entries it wakes are younger than the killing branch and are killed in the
same cycle; the load is killed in the LSU's M0, so it sends no cancel; its register is free
(rename restores the checkpoint or clears everything on a flush), and it is allocated again
only after the front end has been redirected. The recent load wakeups that uops entering the
queues compare against cover the two cycles after the wakeup; an assertion checks that no
uop is dispatched in the two cycles after a mispredict or a flush (none is in the mispredict
or flush cycle itself, rename's assertion).

FP store data
-------------

The data part of an FP store (rs2 in the FP file) has a source of its own (``elm_iq_src`` on
the FP wakeups ``fp_wakeup_i`` with their masks ``fp_wk_spec_i``). An FP load wakes it
speculatively in M0 like an integer load: the mask is the load's (pipe, age) bit, the
store-data packet carries it, ``elm_exu`` drops the packet at M0 on the load's cancel and the
data part returns to waiting. At allocation the source is ready when the rename FP busy bit
is clear (FP load cancels set it again) and takes its mask from a matching FP wakeup of the
cycle or from the FP load wakeups of the last two cycles (``elm_iq_alloc_src``). The other FP
wakeups are final. Its store-data issue reads the FP file on the FP side. The FP queue itself,
with its speculative FP load wakeup and replay, is described in the chapter on FP issue,
register file and execution.

Free entries
------------

``int_free_o`` and ``mem_free_o`` are registered: in cycle t+1 they give the entries that were
free in t minus the allocations of t. This is a lower bound of the free entries in t+1 (frees
of t show one cycle later), so a dispatch that obeys it never overflows a queue.

Timing across units
-------------------

The Application stitch of ``d1034b0`` (physical chapter, Stitched cores of this release)
failed these pairs through this unit; each is cut in the RTL, none by a timing exception.
Not measured: the pairs exist only in a stitch of all units, which was not run after the
change (see the physical chapter for the runs of this release).

* ``elm_exu`` > ``elm_issue`` (-824.0 ps, 67 levels) and ``elm_exu`` > ``elm_fp_issue``
  (-772.6 ps): the registered branch resolution killed the divider's write-slot request in
  its cycle; the request drove the grant, the last port's single-cycle select, the wakeups,
  the withdrawal compare (``cancel_o``), rename's busy read and dispatch, and the queues'
  allocation and load-speculation masks. Cut twice: the divider's request is taken from its
  registers (integer execution chapter, Divider), and rename's dispatch reads the registered
  busy tables (the late cancel above). The chain now ends at the queues' source registers,
  the withdrawal registers and rename's busy registers. Cost: none on a measured path; a
  divide killed in the cycle of its grant leaves that write slot unused (one single-cycle
  select of the last port lost in a kill cycle).
* ``elm_commit`` > ``elm_issue`` (-591.1 ps), ``elm_commit`` > ``elm_fp_issue`` (-539.6 ps):
  the flush on the same chain (it also killed the divider's request). The same two cuts.
* ``elm_rob`` > ``elm_issue`` (-557.5 ps), ``elm_rob`` > ``elm_fp_issue`` (-506.0 ps): the
  ROB's head register compared with every entry's ROB index in the request of serializing
  uops, then the select and the same chain. Cut by the registered head flag per entry
  (Pipeline, I0) and the registered busy read. Cost: one cycle for a serializing uop (CSR
  access, fence, SC, AMO, LR, privileged instructions, ECALL, EBREAK) that waits in its queue
  for the head: it requests in the second cycle after the retirement that makes it the head
  instead of the first (``isa_amo``: 33 cycles more in the Application configuration, 11 in
  the Management one, below).
  The ROB's free count (a subtract of its head and tail registers) still reaches dispatch's
  room check, its valids and the queues' allocation; that path does not pass the select.
* ``elm_fp_exu`` > ``elm_issue`` (-523.3 ps), ``elm_fp_exu`` > ``elm_fp_issue`` (-471.8 ps):
  the FP-to-integer write-slot request (from the FP-to-integer buffer's registers and the
  registered kill of the previous cycle) through the grant, the select, the withdrawal
  compare and rename's dispatch. Cut by the registered busy read; the request had no
  resolution or flush of its cycle. Cost: none.
* ``elm_exu`` > ``elm_rename`` (-188.1 ps, 54 levels): the withdrawal (``cancel_o``) into
  rename's busy read and dispatch. The busy read is registered: the withdrawal ends at the
  busy registers. Cost: none (late cancel).
* ``elm_issue`` > ``elm_issue`` (-155.9 ps), ``elm_issue`` > ``elm_fp_issue`` (-104.5 ps):
  select, wakeups and withdrawals, rename's busy read, dispatch, the queues' allocation
  masks. Rename's dispatch no longer applies the wakeups or the withdrawals of its cycle: the
  path from a select into another allocation is the queue's own wakeup compare of the
  allocating uop. Cost: none.

Units alone, Management, after ``repair_design`` (``make -f syn/syn.mk synth TOP=<unit>
CFG=mgmt``, slack in ps; in brackets the unit table of the physical chapter, commit
``d0d7ccd``, whose sources of these units are those before the changes):
``elm_issue`` +679.7 (+649.0), 31,218 cells, worst path ``div_busy_i`` through the divide
select, the wakeup and the withdrawal compare to ``cancel_o`` (22 levels, input to output);
``elm_rename`` +939.1 (+950.8), ``rob_free_i`` to ``ckpt_take_o``; ``elm_fp_issue``
+1,161.2 (+1,127.6); ``elm_fp_exu`` +622.3 (+617.4), the read address through the FP file's
read and decode into the held scrub word; ``elm_exu`` +54.1 (+121.7, reproduced by the same
command on the sources before the changes), the FP side's integer read ``fp_int_raddr_i`` to
``fp_int_check_o`` (30 levels, input to output), logic these changes do not touch: the
mapping of the unit moved (109,917 cells against 108,875), its register-to-register slack
rose from +392.4 to +559.3.
The Application units were not synthesized after the changes.

No cut adds a stage to the load-to-use path (3 cycles from the load's select to its
consumer's), to branch resolution to correct-path rename or to the FP load use: the late
cancel acts in the first cycle in which a new entry could request, and the divider's and the
FP-to-integer requests keep their timing. Measured with the top-level lines ``app.<test>``
and ``mgmt.<test>`` of the suite (``dv/suite/run_suite.py --select``), the kernels' ``mcycle``
as the programs print it, after the changes and, in brackets, on the parent commit of the
changes: Application ``perf_load_use`` 6,180 (6,191), ``perf_daxpy`` 1,856 (1,852),
``perf_fp_load_use`` 5,149 (5,148) with ``PERF fp_load_use`` avg 3.00, max 3 (the same),
``perf_fp_to_int`` 2,083 (2,082); Management 6,175 (6,174), 4,957 (4,956), 5,151 (5,150) with
avg 3.03, max 4 (the same), 2,980 (2,980). Branch resolution to rename in ``perf_load_use``:
avg 6.20 (6.17) and 5.75 (5.50), 3 on a resume-buffer hit in both. The serializing uops'
cycle: ``isa_amo`` 2,109 cycles (2,076) in the Application configuration, 1,781 (1,770) in
the Management one (``PERF cpi_stack`` cycles); the kernels read ``mcycle`` and ``minstret``
with CSR reads, which serialize.

Assertions
----------

No dispatch beyond the free entries; every dispatched uop finds an entry; one-hot selects per
port and per address pipe; no entry granted to two ports; every grant has ready (or
speculatively ready) operands; no select on a blocked address pipe; divider grant only with a
request (consecutive grants allowed; ``elm_exu_wb`` checks that the divider drops its request
after its grant); divide issue only to a free divider; at most one result per
write-back slot of the multiply/divide port; a load cancel only two cycles after a wakeup of
the same pipe; no dispatch in the two cycles after a mispredict or a flush
(``elm_iq_dis_kill_chk``, shared with the FP issue unit); one-hot allocation vectors into
free entries (age matrix). The free counts are ``IqCntW`` (6) bits wide; the queue sizes are
checked to fit at elaboration.

Not yet built
-------------

* A long run of multiplies on the last port holds off its single-cycle uops (one result bus);
  so does a run of FP-to-integer results, one grant per cycle.
* The select path (age-matrix pick, P1's compare with the P0 grant, 24:1 tag mux, tag
  compare) has not been through synthesis timing yet.
