FP issue, register file and execution
=====================================

Function
--------

The FP side holds the dispatched F and D uops until their operands are ready, reads the FP
register file, bypasses FP results, drives the two FPU ports and writes FP results back. It
also carries the crossings to the integer side: FP uops with an integer destination write the
integer file, FP uops with an integer source read it, FP loads write the FP file and FP
stores take their data from it. The arithmetic itself is ``elm_fpu`` (its own chapter is
written with the FPU).

Files: ``rtl/issue/elm_fp_issue.sv`` (wakeup schedule, integer-source table, I1 packets),
``rtl/issue/elm_fp_iq.sv`` (queue and select), ``rtl/fpu/elm_fp_exu.sv`` (register read,
bypass, FPU requests, write-back, completion), ``rtl/fpu/elm_fp_exu_f2i.sv`` (its
sub-module for the FP-to-integer results: in-flight count, eight-entry buffer, write-slot
request and the granted result), ``rtl/fpu/elm_fp_exu_ecc.sv`` (its sub-module for the
register-file ECC recovery: flags, error report, completion, the scrub's write),
``rtl/fpu/elm_fp_regfile.sv`` (FP physical register file). Rename of the FP class is in
``elm_rename`` (see the rename chapter).

Structures
----------

=========================  ===========================  ===========================
Structure                  Application                  Management
=========================  ===========================  ===========================
FP queue                   16 entries, P0 + P1          8 entries, P0 + P1
FP physical registers      128 x 64 bits + 8 check      40 x 64 bits + 8 check
FP register read ports     6 (P0 3, P1 2, store data)   6
FP register write ports    5 (FMA, misc, div, 2 loads)  4 (FMA, misc, div, 1 load)
FP-to-integer buffer       8 entries                    8 entries
Load-speculation mask      6 bits per source            3 bits per source
Integer-source table       128 bits                     128 bits
=========================  ===========================  ===========================

Ports and classes
-----------------

================  ===========================================================================
Port              Uops
================  ===========================================================================
P0                FMA class (``FuFma``): FMADD, FMSUB, FNMSUB, FNMADD, FMUL; latency 4
P1                misc class (``FuFmisc``): FADD, FSUB, sign injection, min/max, compares,
                  classify, moves, every conversion; latency 3. Divide and square root
                  (``FuFdiv``): to the iterative unit, one at a time
================  ===========================================================================

Each port picks its oldest ready entry through an age matrix (``elm_iq_age_matrix``); the
classes of the two ports are disjoint, so no second pick is needed. Each source of an entry is
an ``elm_iq_src`` (ready bit and load-speculation mask) that compares its tag with the
wakeups of its own class. An entry with no speculative source leaves the queue at select; one
selected on a speculative FP load wakeup stays until the load resolves (see Speculative FP
load wakeup below).

Pipeline
--------

=====  =======================================================================================
Cycle  Work
=====  =======================================================================================
I0     wakeup and select (``elm_fp_iq``), issue packet registered
I1     FP register read (P0: rs1, rs2, rs3; P1: rs1, rs2), integer read of an integer rs1 of
       P1 (one more read port of the integer file), registered
EX     bypass from every FP result bus of the cycle (the FMA and misc buses by a select
       registered in I1 from ``fma_tag_o`` / ``misc_tag_o``, the load buses by a select
       registered in I1 from the load wakeups of two cycles before, the divide bus by tag
       compare), DYN rounding replaced by ``frm``, request into ``elm_fpu``; a uop whose load
       speculation is cancelled in this cycle makes no request
EX+L   response on the port's result bus: FP file write, bypass, ROB completion with flags
=====  =======================================================================================

Wakeup schedule. A consumer selected in the cycle after a wakeup reaches its FPU request two
cycles later, so a producer selected in t wakes its destination in t + L - 1: an FMA in t + 3,
a misc uop with an FP destination in t + 2. A divide or square root wakes when its write slot
is granted; the unit has its own result bus, so the grant follows the request in the same
cycle and the result comes two cycles later (the consumer reads it through the register
file's write forwarding). An FP load wakes its consumers speculatively in M0, as an integer
load does: the consumer selected in M0 + 1 (three cycles after the load's select) is in EX in
M0 + 3, when the load pipe's write-back register carries the data.

Integer sources. An FP uop with an integer rs1 waits for the integer result buses themselves
(not the speculative integer wakeups). At dispatch, a table of integer physical registers
whose value is written gives the state: a bit is set by a result bus (with the writes of the
dispatch cycle applied), cleared when a uop with that destination dispatches, and all bits are
set by a commit flush; an older uop of the same dispatch group with that destination makes
the source not ready. The value is in the integer file when the consumer reads it in I1.

FP sources at dispatch use the rename FP busy bit, which the FP wakeups clear and the
withdrawn FP load wakeups (``fp_cancel_o``) set again; a source whose register was woken by an
FP load in the last two cycles inherits that load's mask (``elm_iq_alloc_src`` with the recent
FP load wakeups).

Speculative FP load wakeup
--------------------------

The LSU raises the M0 wakeup for loads of both classes (``ld_wakeup_o.fp`` gives the class)
and, in M2, the cancel of a load that will not write back in M3 (miss, bank conflict,
store-forwarding wait, MSHR full, fault). The FP side mirrors the integer load speculation:

* The FP load wakeup carries the mask bit (pipe, age 1); the consumer's sources keep the mask
  and age it every cycle. The LSU cancel is registered (``ldc_q``, the cycle after M2) and
  resolves the bits of age three. A pipe has one load per cycle, so a bit names one load
  whatever its class: the registered cancels of both classes use one vector.
* Replay: an entry selected with a speculative source is marked issued and stays allocated;
  when its mask ages out it is freed, when a registered cancel hits it, it and the cancelled
  source return to waiting and the uop issues again on the load's next wakeup (its replay
  from the load queue).
* ``elm_fp_exu`` drops such a uop in I1 or EX (before its FPU request) with the same
  registered cancel and the mask of the issue packet (``iss_spec_o``); the FP-to-integer
  in-flight count counts it until it leaves, so the admission stays conservative.
* The consumer's own wakeup comes FpMiscLatency - 1 or FpFmaLatency - 1 cycles after its
  select, never before the load resolved (checked at elaboration against LdShadow), and is
  dropped on the way by the cancel: every FP wakeup except the loads' is final, so the
  speculation is one level deep on the FP side.
* ``fp_cancel_o`` withdraws the load's wakeup from the rename FP busy table in its resolve
  cycle, unless the LSU wakes the register again in the same cycle.
* FP store data: the memory queue's FP data source is an ``elm_iq_src`` fed by the FP
  wakeups and their masks (``fp_wk_spec_o``); a store-data uop selected on an FP load's
  wakeup carries the mask in its packet, ``elm_exu`` drops it at M0 on the cancel (its
  registered cancel takes both classes) and the data part issues again.
* Bypass: the I1 stage compares its FP reads with the FP load wakeups of two cycles before
  and registers a select per load pipe, so EX takes the load data with an AND-OR, as the
  integer side does; a select whose load was cancelled only feeds a dropped uop. An
  assertion checks the select against the tag compare for every used source of a live uop.

FP load (select) to consumer (select): 3 cycles, as for integer loads (``app.perf_fp_load_use``
and ``mgmt.perf_fp_load_use``, PERF ``fp_load_use`` line of the testbench probe).

Crossings to the integer side
-----------------------------

* FP-to-integer results (FMV.X.W/D, FCVT to an integer, FEQ/FLT/FLE, FCLASS) leave the misc
  pipe into an eight-entry buffer in ``elm_fp_exu_f2i`` (inside ``elm_fp_exu``). Its oldest
  entry requests the integer write slot of the multiplier and divider port through the
  divider's request and grant (``elm_exu_wb``: the divider first). The issue unit may grant
  the slot in consecutive cycles: a granted divider drops its request in the next cycle, and
  the buffer pops at the grant so its next entry requests in the next cycle, so the results
  are written one per cycle. The grant wakes the integer consumers; the result enters the
  port's write-back register two cycles later, writes the integer file, bypasses, and
  completes the uop in the ROB with its flags. A new FP uop with an integer destination is
  selected only while every such uop in flight (I1, EX, the three misc stages) and in the
  buffer has an entry; at one uop per cycle six are in flight or buffered, so the eight
  entries do not hold the stream back. A granted slot blocks the port's single-cycle select of
  that cycle (the slot is the port's write-back register) and a pending request holds off new
  multiplies, as for the divider. The request comes from the buffer's registers and the
  registered kill of the previous cycle: the resolution and the flush of its cycle do not
  reach it (a head entry killed in that cycle may be granted; the kill of ``f2i_res_o`` drops
  its result and the slot stays unused). Its path through the grant, the select and the
  wakeups no longer continues into rename's dispatch (``elm_fp_exu`` > ``elm_issue`` and
  ``elm_fp_exu`` > ``elm_fp_issue`` in the Application stitch of ``d1034b0``; the issue
  chapter, Timing across units).
* FP loads (FLW, FLD, C.FLD, C.FLDSP) run through the address pipes as integer loads do; the
  load pipe NaN-boxes FLW data and marks the result bus as FP.
* FP stores (FSW, FSD, C.FSD, C.FSDSP): the memory queue's data part of an FP store waits for
  an FP wakeup of rs2 (or a clear FP busy bit at dispatch; speculative behind an FP load, see
  above); the store-data port reads the FP
  file in I1 (``elm_fp_exu``), bypasses the FP result buses at M0 and the integer execution
  unit sends that data to the store queue in place of the integer data.

Kill and flush
--------------

A mispredict kills queue entries, I1 packets and wakeup delay lines (``elm_fp_issue``, in its
own cycle), and, from the next cycle on through a registered kill vector (the mispredicted
checkpoint, one-hot, and the flush), the EX registers, the FPU stages (inside ``elm_fpu``), the
FP-to-integer shadow count, buffer and grant stages whose branch mask has the checkpoint; a
correct resolution clears its bit everywhere in its own cycle. A result on a bus in the cycle
of the mispredict or flush is not withdrawn: it writes a register that has no live reader, its
completion is dropped by the ROB, and its consumers carry the same bit. ``f2i_res_o`` is also
masked by the kill of its own cycle, as the integer write-back takes it without a kill. A flush
empties the FP-to-integer buffer in its own cycle.

Bypass select. ``elm_fpu`` announces the destination of each FMA and misc response one cycle
ahead (``fma_tag_o``, ``misc_tag_o``); I1 compares the five FP register reads with them and
registers a one-hot select, so that EX puts only an AND-OR between the FPU's response registers
and its next request (the FP result loop: response register, bypass, the FMA's first stage).
An assertion checks the select against the tag compare for every used source of a live uop.
A killed entry of the FP-to-integer buffer stays as a dead entry and leaves from the head
without a request.

Register file and errors
------------------------

``elm_fp_regfile`` holds ``Cfg.FpPhysRegs`` registers in flops, each with a (72,64) SECDED
code. Every register is real (there is no constant FP register). Single values are stored
NaN-boxed. Reads forward the writes of the same cycle. Every read of the array is checked;
an error counts for a read that a live uop uses (see Register-file ECC). Every correction
is reported: the file holds the corrected word of the lowest such read with a single-bit
error and writes it back only in the cycle whose error report (source ``ErrSrcFpRf``,
corrected) is that read's. A read port that no live uop uses (an idle port holding an old
address, or the read of a source without a register, which reads physical register 0)
neither reports nor corrects: the error stays until a uop reads the register, or a write
replaces it. The precise hardware-error exception is the check-and-recover path of the
safety chapter, as for the integer file.

Assertions
----------

No dispatch beyond the free entries; every dispatched uop finds an entry and is of an FP
class; one-hot and disjoint port grants of occupied, not issued entries; an issued entry
always waits for load speculation; an FP load cancel only two cycles after an FP wakeup of the
same pipe; the port wakeups leave no speculation; uops selected on their class's
port; divide issue only while the unit is free; FP-to-integer buffer never overflows, every
FP-to-integer response matches a uop in flight, grant only with a request; FMA results only
for the FP file; one writer per FP register and cycle.

Verification
------------

Top-level programs compared with Spike on every retired instruction, FP register writes
included (the commit monitor prints ``f<n>`` writes from the FP file): ``isa_fp`` (directed,
every F and D instruction), ``isa_fp_state`` (FS and SD, FS = Off, reserved rounding modes,
misa) and ``rand_fp_1`` to ``rand_fp_4`` (random F and D streams), in
both configurations, two of them also under AXI back-pressure and latency;
``perf_daxpy`` measures cycles per element. The speculative FP load wakeup and the write
slot: ``perf_fp_load_use`` (pairs of an FP load and its FMA, misc or store-data consumer,
then a chase through a list read by FLD and FMV.X.D), ``perf_fp_to_int`` (16 independent
FP-to-integer uops per round, 128 rounds) and ``fp_load_replay`` (FP loads that miss, find
the MSHRs full, lose a bank conflict or wait for a store's data, with consumers selected on
their wakeup, and mispredicts while those wait), in both configurations and once under AXI
latency up to 40 cycles. The testbench's FP probe (``dv/tb/elm_fp_probe.sv``) prints
``PERF fp_load_use`` (FP load select to the first select of a uop reading its register),
``PERF fp_to_int`` (FP-to-integer results, and those written in the cycle after another)
and the cover points ``fp_load_cancel``, ``fp_spec_replay`` (an FP queue entry selected on
an FP load's wakeup returned to waiting by its cancel) and ``fp_flush_in_shadow`` (a flush
or mispredict while such an entry waits); the tests check them with ``--expect-log``.

Figures (Application unless noted; the parent commit's figures, measured with the same
programs on its model, in brackets):

* FP load to consumer (``app.perf_fp_load_use``): ``PERF fp_load_use: n 1096 min 3 avg 3.00
  max 3``, every first consumer selected 3 cycles after its load (Management,
  ``mgmt.perf_fp_load_use``: avg 3.03, max 4, 1065 of 1096 at 3, with one address pipe).
  The FLD and FMV.X.D chase: 5148 cycles for 512 steps, 10.05 cycles per step (6684, 13.05:
  three cycles less per step).
* FP-to-integer results (``app.perf_fp_to_int``): 2082 cycles for 2048 uops, 1.02 cycles per
  result (4129, 2.02); ``PERF fp_to_int: n 2051 b2b 2049``. Management
  (``mgmt.perf_fp_to_int``): 2980 cycles, 1.46 per result: its one integer port also takes
  the loop's own integer uops, which the slot's grants hold off.
* DAXPY (``app.perf_daxpy``): 1852 cycles for 1024 elements, 1.81 per element (1866, 1.82);
  Management 4956 cycles, 4.84 per element (5.57 in the previous release).

DAXPY (double precision, L1-resident, unrolled four times: 19 instructions and 12 memory
accesses per four elements): 1852 cycles for 1024 elements, 1.81 cycles per element, in the
Application configuration (``app.perf_daxpy``; the specification's limit is 2.0), 4.84 in the
Management configuration (``mgmt.perf_daxpy``). The bound of the Application machine on this
loop is 1.5 cycles per element: the two address pipes take the 12 loads and stores of four
elements in 6 cycles (dispatch needs 4.75, commit of one store a cycle 4).

Register-file ECC
-----------------

Each FP register holds a (72,64) SECDED word; every read of the array in I1 is checked
(registers not written since reset are not checked: ``written_q``; they read 0, as in the
integer file). The flags of the reads a uop uses travel to EX (M0 for the FP store data); a
flag counts when its operand was not bypassed there and the uop is live. The integer operand of
port P1 (FCVT.*.X, FMV.*.X) is read through the FP side's port of the integer file, whose check
``elm_exu`` exports; it is flagged with the FP uop. The oldest flagged uop of the cycle gets an
ECC completion in the next cycle:
refetch for a single-bit error (the file has written the corrected word back in the cycle
after the read, the cycle of its report, unless a result wrote the register then), exception
cause 19 for a double. ``elm_fp_exu_ecc`` gives the file its write (``scrub_go``) only when the
report of the cycle is the held read's, so no word is corrected without a corrected record.
``err_o`` carries the lowest counted flag (source FP register file, or integer register file
for the integer operand) to the safety unit, one cycle after the read. The completion shares
the ROB's ECC port with the integer side's: the older uop wins (see the safety chapter). The
file takes the safety unit's one-shot injection (``InjFpRf``) on the next write.
Tests: ``safety.*.fprf_ecc``, ``safety.*.fprf_inj_spike`` and ``safety.*.fprf_idle`` (an
injection into physical register 0, which idle read ports read, must leave a corrected
record when a uop reads the register; self-checking with the safety CSRs, so without
Spike; on the parent commit of this change, which scrubbed on the idle read, it fails with
code 90 in both configurations). ``safety.mgmt.fp_ecc_race`` (random injections into
``rand_fp_2``, seed 1) no longer meets an FP ECC completion in the cycle of a mispredict
after the issue unit's timing cuts moved the program's schedule; seeds 3 and 4 meet it.

Not yet built
-------------

* ``elm_fp_issue`` was synthesized alone in the Application configuration with the
  speculative FP load wakeup (see the physical chapter); ``elm_fp_exu`` with its new load
  bypass select and load-cancel drop has no synthesis figure of this release.
* A run of FP-to-integer results takes the multiplier/divider port's write slot every cycle:
  the port's single-cycle uops and new multiplies wait meanwhile (in Management, with one
  integer port, all single-cycle uops).
* FP queue entries selected on an FP load wakeup stay two more cycles until the load
  resolves, as in the integer queue; no measurement of the queue's occupancy was made.
