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
bypass, FPU requests, write-back, completion, register-file ECC recovery),
``rtl/fpu/elm_fp_exu_f2i.sv`` (its sub-module for the FP-to-integer results: in-flight
count, four-entry buffer, write-slot request and the granted result),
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
FP-to-integer buffer       4 entries                    4 entries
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
classes of the two ports are disjoint, so no second pick is needed. The queue leaves an entry
at select: no FP wakeup is speculative (see below), so nothing is replayed.

Pipeline
--------

=====  =======================================================================================
Cycle  Work
=====  =======================================================================================
I0     wakeup and select (``elm_fp_iq``), issue packet registered
I1     FP register read (P0: rs1, rs2, rs3; P1: rs1, rs2), integer read of an integer rs1 of
       P1 (one more read port of the integer file), registered
EX     bypass from every FP result bus of the cycle (the FMA and misc buses by a select
       registered in I1 from ``fma_tag_o`` / ``misc_tag_o``, the divide and load buses by tag
       compare), DYN rounding replaced by ``frm``, request into ``elm_fpu``
EX+L   response on the port's result bus: FP file write, bypass, ROB completion with flags
=====  =======================================================================================

Wakeup schedule. A consumer selected in the cycle after a wakeup reaches its FPU request two
cycles later, so a producer selected in t wakes its destination in t + L - 1: an FMA in t + 3,
a misc uop with an FP destination in t + 2. A divide or square root wakes when its write slot
is granted; the unit has its own result bus, so the grant follows the request in the same
cycle and the result comes two cycles later (the consumer reads it through the register
file's write forwarding). An FP load wakes its consumers when its data is on the load pipe's
result bus; a consumer selected in the next cycle reads the register file in I1. FP load
consumers are therefore not woken speculatively: a load miss or replay never reaches the FP
side, at the cost of two cycles of FP load-to-use compared with the integer side.

Integer sources. An FP uop with an integer rs1 waits for the integer result buses themselves
(not the speculative integer wakeups). At dispatch, a table of integer physical registers
whose value is written gives the state: a bit is set by a result bus (with the writes of the
dispatch cycle applied), cleared when a uop with that destination dispatches, and all bits are
set by a commit flush; an older uop of the same dispatch group with that destination makes
the source not ready. The value is in the integer file when the consumer reads it in I1.

FP sources at dispatch use the rename FP busy bit, which the FP wakeups clear (no FP wakeup is
ever withdrawn, so the FP busy table receives no cancels).

Crossings to the integer side
-----------------------------

* FP-to-integer results (FMV.X.W/D, FCVT to an integer, FEQ/FLT/FLE, FCLASS) leave the misc
  pipe into a four-entry buffer in ``elm_fp_exu_f2i`` (inside ``elm_fp_exu``). Its oldest entry requests the integer write
  slot of the multiplier and divider port through the divider's request and grant (the divider
  first, no request in the cycle after a grant, so the issue unit still never grants twice in
  a row). The grant wakes the integer consumers; the result enters the port's write-back
  register two cycles later, writes the integer file, bypasses, and completes the uop in the
  ROB with its flags. A new FP uop with an integer destination is selected only while every
  such uop in flight (I1, EX, the three misc stages) and in the buffer has an entry.
* FP loads (FLW, FLD, C.FLD, C.FLDSP) run through the address pipes as integer loads do; the
  load pipe NaN-boxes FLW data and marks the result bus as FP.
* FP stores (FSW, FSD, C.FSD, C.FSDSP): the memory queue's data part of an FP store waits for
  an FP wakeup of rs2 (or a clear FP busy bit at dispatch); the store-data port reads the FP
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
the first port with an error in a cycle gives an error event (source ``ErrSrcFpRf``) toward
the safety unit. Correction, scrubbing and the precise hardware-error exception are the
safety unit's check-and-recover path, as for the integer file.

Assertions
----------

No dispatch beyond the free entries; every dispatched uop finds an entry and is of an FP
class; one-hot and disjoint port grants of occupied entries; uops selected on their class's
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
``perf_daxpy`` measures cycles per element.

DAXPY (double precision, L1-resident, unrolled four times: 19 instructions and 12 memory
accesses per four elements): 1863 cycles for 1024 elements, 1.82 cycles per element, in the
Application configuration (``app.perf_daxpy``; the specification's limit is 2.0), 5.57 in the
Management configuration (``mgmt.perf_daxpy``). The bound of the Application machine on this
loop is 1.5 cycles per element: the two address pipes take the 12 loads and stores of four
elements in 6 cycles (dispatch needs 4.75, commit of one store a cycle 4).

Register-file ECC
-----------------

Each FP register holds a (72,64) SECDED word; every read of the array in I1 is checked
(registers not written since reset are not checked: ``written_q``). The flags of the reads a
uop uses travel to EX (M0 for the FP store data); a flag counts when its operand was not
bypassed there and the uop is live. The integer operand of port P1 (FCVT.*.X, FMV.*.X) is read
through the FP side's port of the integer file, whose check ``elm_exu`` exports; it is flagged
with the FP uop. The oldest flagged uop of the cycle gets an ECC completion in the next cycle:
refetch for a single-bit error (the file has written the corrected word back in the cycle
after the read, unless a result wrote the register then), exception cause 19 for a double.
``err_o`` carries the lowest counted flag (source FP register file, or integer register file
for the integer operand) to the safety unit, one cycle after the read. The completion shares
the ROB's ECC port with the integer side's: the older uop wins (see the safety chapter). The
file takes the safety unit's one-shot injection (``InjFpRf``) on the next write.
Tests: ``safety.*.fprf_ecc``, ``safety.*.fprf_inj_spike``.

Not yet built
-------------

* Speculative wakeup of FP consumers behind FP loads (they wait for the load data).
* The select and bypass paths have not been through synthesis timing yet.
