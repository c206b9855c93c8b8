Vector unit
===========

This chapter is the specification of the vector extension of the Elmwood core: the RISC-V
"V" extension for application processors of "The RISC-V Vector Extension, Version 1.0" with
VLEN = 128 and ELEN = 64, executed by ``elm_vec`` behind commit. The RTL (``rtl/vec``, the
vector parts of decode, the commit unit and the LSU), the reference model of the unit
testbench (``dv/unit/vec``) and the top-level tests are written from it. It elaborates the
lead's decisions (architecture chapter, Next release); where it differs from them it says
why.

State of the tree: this chapter comes first. None of the RTL below is built yet; the
configuration field does not exist yet, and every shipped configuration has no vector unit
(``misa.V`` reads 0 and every vector instruction is illegal, as today). The known-issues
list carries the feature as not built.

Configuration
-------------

``elm_cfg_t.VecUnit`` (a bit) enables the extension. It is 1 in the Application configuration
and in its TAGE variant, 0 in Management, whose netlist is the layout sign-off size. With 0
no vector logic is generated: ``elm_vec`` is not instantiated, the decode, commit and LSU
parts are inside generate blocks on the field, and the vector encodings decode as illegal
instructions, as they do now. Elaboration checks: ``VecUnit`` needs ``NumAddrPipes`` = 2 and
the FPU present; ``VLEN`` and ``ELEN`` are package constants (``VecLen`` = 128, ``VecElen``
= 64), not configuration fields, because the register file, the lane count and the beat
width all follow from them.

Architectural state
-------------------

============  ==============================================================================
State         Implementation
============  ==============================================================================
v0 to v31     32 x 128 bits in ``elm_vec_rf``, SECDED per 64-bit half (two 72/64 codes per
              register)
vtype         vill, vma, vta, vsew[2:0], vlmul[2:0]; committed copy in the commit unit, copy
              of the vector unit's instruction stream in ``elm_vec``
vl            0 to 128 (VLMAX at SEW 8 and LMUL 8); committed copy as vtype
vlenb         constant 16
vstart        7 bits (the largest element index is 127); written by CSR writes and by a
              precise vector memory trap; reset to 0 by every vector instruction that
              completes
vxrm, vxsat   in the commit unit beside fflags; vcsr is their alias (vxrm in bits 2:1,
              vxsat in bit 0)
mstatus.VS    Off, Initial, Clean, Dirty, as FS; SD is set when VS or FS or XS is Dirty;
              sstatus.VS is the same field
misa.V        1 when ``VecUnit`` is 1 (read-only)
============  ==============================================================================

With ``mstatus.VS`` Off every vector instruction and every access to a vector CSR raises an
illegal-instruction exception. A retired instruction that writes vector state (a vector
register, vl, vtype, vstart, vxrm, vxsat) sets VS to Dirty at commit, as FP instructions set
FS; the reference simulator sets VS Dirty for every vector instruction that executes, and the
core does the same (decided so that the ``mstatus`` writes compare equal).

Instruction classes
-------------------

Every instruction of the V extension of an application processor is implemented at SEW 8,
16, 32 and 64 and LMUL 1/8 to 8, with the masking, tail and mask-agnostic policies and vstart.
Agnostic elements are left undisturbed (the specification allows either; undisturbed keeps
the comparison with the reference simulator exact, which also leaves them undisturbed).

=====================  =========================================================================
Class                  Instructions
=====================  =========================================================================
configuration          vsetvli, vsetivli, vsetvl
integer                add, sub, rsub, min/max (signed and unsigned), and, or, xor, shifts
                       (sll, srl, sra), compare into a mask (seq, sne, slt(u), sle(u),
                       sgt(u)), merge and move, add/sub with carry and borrow (vadc, vmadc,
                       vsbc, vmsbc), widening add/sub (vwadd(u), vwsub(u), .wv forms),
                       narrowing shifts (vnsrl, vnsra), zero and sign extension (vzext,
                       vsext .vf2/.vf4/.vf8)
multiply               vmul, vmulh, vmulhu, vmulhsu, widening multiply (vwmul, vwmulu,
                       vwmulsu), multiply-add (vmacc, vnmsac, vmadd, vnmsub) and widening
                       multiply-add (vwmacc, vwmaccu, vwmaccsu, vwmaccus)
divide                 vdiv, vdivu, vrem, vremu
fixed point            saturating add/sub (vsadd(u), vssub(u)), averaging add/sub (vaadd(u),
                       vasub(u)), vsmul, scaling shifts (vssrl, vssra), narrowing clips
                       (vnclip, vnclipu); rounding by vxrm, saturation sets vxsat
floating point         SEW 32 and 64: vfadd, vfsub, vfrsub, vfmul, vfdiv, vfrdiv, vfsqrt,
                       FMA (vfmacc, vfnmacc, vfmsac, vfnmsac, vfmadd, vfnmadd, vfmsub,
                       vfnmsub), widening (vfwadd, vfwsub, .wv forms, vfwmul, vfwmacc,
                       vfwnmacc, vfwmsac, vfwnmsac) from SEW 32, vfmin, vfmax, sign injection,
                       compares into a mask, vfclass, vfmerge, vfmv, conversions (integer
                       to and from FP, widening and narrowing, the rtz and rod forms),
                       vfrec7, vfrsqrt7; rounding by frm, flags into fflags
reductions             vredsum, vredmax(u), vredmin(u), vredand, vredor, vredxor, vwredsum(u),
                       vfredosum (ordered), vfredusum (unordered), vfredmax, vfredmin,
                       vfwredosum, vfwredusum
mask                   vmand, vmnand, vmandn, vmxor, vmor, vmnor, vmorn, vmxnor, vcpop.m,
                       vfirst.m, vmsbf.m, vmsif.m, vmsof.m, viota.m, vid.v
permutation            vmv.x.s, vmv.s.x, vfmv.f.s, vfmv.s.f, vslideup, vslidedown,
                       vslide1up, vslide1down, vfslide1up, vfslide1down, vrgather (.vv, .vx,
                       .vi), vrgatherei16, vcompress, whole-register moves (vmv1r to vmv8r)
memory                 unit-stride, strided, indexed ordered and unordered loads and stores
                       of EEW 8 to 64, segment forms (nf 2 to 8) of each, whole-register
                       loads and stores (vl1r to vl8r, vs1r to vs8r), mask loads and stores
                       (vlm, vsm), fault-only-first loads (vle*ff)
=====================  =========================================================================

vsetvl rule: with AVL the rs1 value (or the immediate), ``vl = min(AVL, VLMAX)`` (the
specification allows any value from ceil(AVL/2) up for AVL between VLMAX and 2 x VLMAX; the
minimum rule is the reference simulator's); rs1 = x0 and rd != x0 gives VLMAX; rs1 = rd = x0
keeps vl (the instruction raises no exception when VLMAX changes; vill is then set, as the
specification allows). vtype is illegal (vill set, the other bits and vl zero) when a
reserved bit is set, vsew is 4 to 7, vlmul is 4 (reserved), or SEW > min(LMUL, 1) x ELEN.

Organization
------------

A vector instruction has two parts.

* Scalar part: decode sends it through an existing issue port as one uop. It reads the
  scalar operands (rs1, rs2 or fs1), checks nothing that depends on vtype, and completes in
  the ROB with the operand values stored in a side table of the commit unit (``elm_vec_opq``:
  one entry per ROB entry of a vector instruction, 64-bit rs1 value and 64-bit rs2 or FP
  value). vset{i}vl{i} executes on ALU0: it computes the new vl and vtype from the operand
  and from the speculative vtype that rename holds (below), writes rd and completes; the new
  vl and vtype become committed at its retirement.
* Vector part: at retirement the commit unit sends the instruction, its operand values, the
  committed vtype, vl and vstart, and the rounding modes, in program order into the vector
  unit's instruction queue (``elm_vec_iq``, 16 entries; a credit per entry, at most one
  vector instruction retires per cycle, and retirement of a vector instruction stalls at the
  ROB head while no credit is free). The vector unit executes after commit: the instruction is
  already architecturally retired when its vector part starts.

Speculative vtype at rename. Only vset{i}vl{i} with rs1 = x0 and rd = x0 (keep vl) reads the
current vl; every other vector instruction's scalar part is independent of vtype. Rename keeps
a speculative vtype register written at the rename of a vset{i}vl{i} whose vtype is known at
decode (the immediate forms) and marks it unknown after vsetvl (register form); a
vset{i}vl{i} with rs1 = rd = x0 renamed while the speculative vtype is unknown waits at
dispatch until the older vsetvl completes. The register is saved in the checkpoints and
restored like the map tables. Vector memory instructions do not need it (their address
ranges are computed at the ROB head from the committed state).

Checks at the ROB head, against the committed state (every older instruction has retired):
vill set for an instruction that needs vtype; an EMUL or register group of the instruction
that is illegal for the current vtype (misaligned register group, overlap the specification
forbids, EEW above ELEN, EMUL above 8); vstart above the largest element index of the
instruction; a nonzero vstart for an instruction that the specification requires to start
at 0 (reductions, vcompress, vmsbf/vmsif/vmsof, viota, vcpop, vfirst). Each is an
illegal-instruction exception with the instruction bits in mtval/stval. The check logic
decodes the instruction fields once at decode into a compact descriptor held in the ROB
entry (EEW class, widening/narrowing, mask use, register group fields), so the head check is
a table look-up on committed vtype, not a decode.

Scalar results (vmv.x.s, vfmv.f.s, vcpop.m, vfirst.m): the instruction waits at the ROB head
until the vector unit has finished every older instruction that writes its source register
group (its scoreboard answers that), then the vector unit reads the value and returns it on
a result port of the commit unit, which writes the scalar destination through the integer or
FP write port of the ROB-head path (the port the CSR reads use) and retires the instruction.
Reads of fflags, frm-less fcsr, vxsat and vcsr wait at the head until the vector unit's
instruction queue and pipes are empty of older work (``vec_idle``). Writes of frm, vxrm and
fcsr retire in order and reach the vector unit in its instruction stream (each vector
instruction carries the modes it must use).

Traps and interrupts with vector work in flight: the work in the vector unit is retired and
is finished whatever the core takes next. An interrupt or a trap is taken at the ROB head as
now; a later vector instruction queues behind the earlier ones. An uncorrectable error found
after commit cannot be precise (Errors below).

Pipeline of elm_vec
-------------------

The unit executes in order, one 128-bit beat of a register group per cycle and pipe; a
register group of LMUL n takes n beats (a fractional LMUL one beat). Two 64-bit lanes form a
beat: lane 0 elements 0 and up of the low half, lane 1 those of the high half, at every SEW
(16, 8, 4 or 2 elements of SEW 8, 16, 32, 64 per beat).

==========  ====================================================================================
Stage       Work
==========  ====================================================================================
V0          instruction queue head: decode into a sequencer command (pipe, beat count, EEW of
            each operand, widening/narrowing), hazard check against the scoreboard, issue
V1          register read of the beat's operands (vs1, vs2, vd for multiply-add and merges, v0
            for masks); SECDED check; scalar operand broadcast
V2..Vn      pipe stages (below)
W           register write of the beat with the byte mask of its active body elements;
            SECDED encode
==========  ====================================================================================

==================  ========================  =============================================
Pipe                Latency (beats)           Contents
==================  ========================  =============================================
integer (VALU)      1                         two 64-bit lanes of add/sub/logic/shift/compare
                                              at every SEW, carry, merge, extension,
                                              fixed-point add/sub/average/clip/scaling
multiply (VMUL)     3                         per lane one 64x64 multiplier usable as
                                              2 x 32, 4 x 16, 8 x 8 (the integer
                                              multiplier's three-stage structure), vsmul,
                                              multiply-add
FP (VFPU)           4 (FMA), 3 (add/convert)  per lane an instance of ``elm_fpu_fma`` and of
                                              ``elm_fpu_misc`` at SEW 64 or two SEW 32
                                              operations (the FP datapaths take one
                                              binary64 or one binary32 operation each, so
                                              SEW 32 needs a second instance per lane;
                                              decided so that SEW 32 runs at one beat per
                                              cycle)
divide (VDIV)       iterative                 per lane an integer radix-4 divider and one FP
                                              divide/square-root unit (``elm_fpu_divsqrt``);
                                              one element per lane at a time
permutation (VPRM)  1 to n per beat           slides, gathers, compress, scalar moves,
                                              whole-register moves; reads the source group
                                              beat by beat from a second read port
mask and reduction  1 per beat + tree         mask logic, vcpop/vfirst/vmsbf/viota/vid,
                                              integer reduction tree per beat with a carried
                                              accumulator, FP unordered reduction as a tree
                                              of ``elm_fpu_misc`` adds, ordered FP reduction
                                              one element per cycle
load/store (VMEM)   beat per cycle per pipe   data to and from the LSU (Vector memory below)
==================  ========================  =============================================

Chaining. The scoreboard keeps, per vector register, the instruction that writes it last and
the number of its beats written. A dependent instruction issues once its first source beat
is written and reads beat i at or after the cycle beat i is written (its V1 of beat i is
held until then), so an instruction following a producer in another pipe runs one pipe
latency behind it. A write-after-read hazard on a register group holds the writer until the
older reader has read the beat; a write-after-write hazard keeps writes in order per
register. Two instructions in different pipes run at once; the queue issues one instruction a
cycle.

Register file ports: three reads and one write for the integer and multiply pipes together
(one of them issues per cycle), three reads and one write for the FP pipe, one read for the
mask (v0, shared, registered per instruction), one read for store data and indexed addresses,
one write for load data, one read and one write for the permutation, mask and divide pipes.
The file is in flip-flops (architecture chapter, RAMs: a multi-ported register file never
goes in a macro): 32 x 144 bits with the check bits.

Vector memory
-------------

A vector load or store has a scalar part (its base and stride), a check part at the ROB head
and a data part after commit.

At the ROB head the LSU's vector sequencer (``elm_lsu_vseq``) walks the elements from vstart
to vl - 1 in element order, one page per cycle: for each page the instruction touches it
computes the first and last byte, translates through the DTLB port of address pipe 1 (a miss
walks as for a scalar load), and checks permissions, PMA (device pages are an access fault
for vector accesses: decided, the specification allows it) and PMP for the bytes. Indexed
accesses first wait until the vector unit has produced their index register group and read
it beat by beat through the store-data read port. A fault at element i is a precise trap
with vstart = i and the faulting address as the trap value: the elements from vstart to
i - 1 are performed and the later ones are not, as the specification's vstart rule asks (a
trap handler resumes at element i). The commit unit sends the instruction to the vector unit
with its last element i - 1 (when i is above vstart) and takes the trap at the same ROB
entry, so the trap is taken after those elements are queued and before any younger
instruction. A fault-only-first load with a fault at element i > 0 instead retires with
vl = i; at element 0 it traps. Segment and whole-register accesses walk their fields in the
same order. Misaligned elements are split as scalar accesses are.

With no fault the instruction retires; its translated page list (up to 8 entries of physical
page, permissions and cacheability, more pages: the instruction is retried page group by page
group at the head, decided so that the list stays small; a unit-stride LMUL 8 access of
SEW 64 touches at most 2 pages) goes with it to the vector unit, which performs the accesses
after commit through the LSU's address pipes and the D-cache: a unit-stride access one
16-byte row per pipe and cycle (two rows a cycle for loads over both pipes, one row a cycle
for stores through the store path), strided and indexed ones one element per pipe and cycle.
Loads fill through the refill path as scalar loads do (misses use the MSHRs, hits answer in
M2); the data of a beat goes to the vector register file's load port in element order.

Ordering with scalar accesses:

* A vector store at the ROB head checks the load queue like a scalar store: a younger load
  that has already read an overlapping byte is marked and flushes at its turn at the head.
* The LSU keeps the byte ranges of retired vector stores not yet performed and of retired
  vector loads not yet performed (``elm_lsu_vrange``: 4 ranges of each, start and end
  physical address per page). A scalar load that overlaps a pending vector store range waits
  until the range is performed; a scalar store that overlaps a pending vector load range is
  not written to the cache before the range is performed (it waits in the store buffer).
* A retired vector load sees older scalar stores still in the store buffer: its accesses
  forward from the store buffer or wait, as a scalar load at the head does.
* Vector accesses are coherent: they use the D-cache, and snoops, LR reservations and the
  atomic forward-progress rule are unchanged. A vector store's rows merge in the merge buffer.
* FENCE waits at the head until the vector unit has performed every retired vector access
  (``vec_mem_idle``); FENCE.I and SFENCE.VMA wait the same way.

Errors
------

The vector register file has SECDED like the scalar register files, an injection CSR of its
own (one-shot, one or two bits of the next write) and a record source ``ErrSrcVrf``. A
single-bit error found by a read is corrected in the read data and scrubbed (the corrected
value written back through the pipe's write port in the next free cycle) with a corrected
record; every correction is recorded, whether or not the read is used. A double-bit error
found after commit cannot be made precise: the vector unit writes the result as computed from
the bad data, and raises an uncorrected record, the uncorrected output within 16 cycles of
detection, and the imprecise error interrupt that a write-back bus error raises (local
interrupt 16), the architecture's rule. The instruction queue and the scoreboard are control
state (reset, no array protection). The page list entries are parity-protected (a parity
error stops the access with an uncorrected record, as the data cannot be refetched after
commit).

Figures
-------

Targets (requirements, next release; each a PERF line its test checks):

* vector DAXPY, SEW 64, L1-resident: at most 1.0 cycle per element. With LMUL 8 a loop
  iteration handles 16 elements: two loads of 8 rows (8 cycles over two pipes), one FMA of
  8 beats, one store of 8 rows (8 cycles through the store path), chained, so about 16 cycles
  for 16 elements if loads, FMA and store overlap across iterations;
* vector memory copy, SEW 8, unit stride, L1-resident: at least 12 bytes per cycle (one row
  loaded and one stored per cycle at best, 16 B/cycle);
* ``elm_vec`` alone at 2.5 ns (``make -f syn/syn.mk synth TOP=elm_vec CFG=app``) with its
  area; the scalar kernels' IPC unchanged.

Modules
-------

==================  ============================================================================
Module              Function
==================  ============================================================================
elm_vec             top: instruction queue, sequencer, scoreboard, pipes, register file
elm_vec_iq          instruction queue and credits, fed at commit
elm_vec_seq         V0: command decode, beat counter, hazards and chaining
elm_vec_rf          32 x 128 bits, SECDED, the read and write ports, injection, scrub
elm_vec_alu         integer and fixed-point lanes
elm_vec_mul         multiply and multiply-add lanes
elm_vec_fp          FP lanes (instances of the FPU datapath modules)
elm_vec_div         integer and FP divide and square root per lane
elm_vec_perm        permutations and scalar moves
elm_vec_red         mask instructions and reductions
elm_vec_mem         the data side of vector loads and stores
elm_lsu_vseq        the LSU's page walk at the ROB head
elm_lsu_vrange      ranges of retired vector accesses not yet performed
elm_decode_vec      the vector encodings into scalar uops and head descriptors
==================  ============================================================================

Test plan
---------

* Spike with V at VLEN 128 and ELEN 64 (the ISA string's V, whose minimum VLEN is 128;
  the reference simulator's build has no separate vector-length option), compared on every
  retired instruction, vector register writes and vector CSR writes included (the commit
  monitor reports the vector unit's register writes in the order of the instruction stream,
  after the retirement record).
* Directed programs per instruction class, SEW and LMUL, with masks, tails and vstart; random
  vector streams on fixed seeds (random vtype, vl, LMUL, masks and vstart, every class,
  memory operations that fault on random elements, scalar stores and loads overlapping vector
  ones), with the AXI model randomizing latency and snoops on the lines in use; a context
  switch of vector state with ``mstatus.VS``.
* A unit testbench of ``elm_vec`` against a reference model written from this chapter;
  vector register-file injection with its records; cover points for each class by SEW and
  LMUL, the faulting element's position, chaining pairs, and a scalar access held by a vector
  range.
