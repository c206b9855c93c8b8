Integer execution
=================

Function
--------

``elm_exu`` reads the integer register file for the issue packets of ``elm_issue``, bypasses
every result bus into E1, executes ALU, branch, CSR, multiply and divide uops, writes the
results back, completes the uops in the ROB, resolves branches and sends address-pipe and
store-data uops to the LSU.

Files: ``elm_exu`` (top), ``elm_int_regfile`` (register file with SECDED), ``elm_alu``,
``elm_mul`` (three-stage multiplier), ``elm_div`` (radix-4 divider).
``elm_exu`` keeps the I1 registers, the E1 operand bypass and select, the address-pipe and
store-data M0 stage and the CSR request; its sub-modules are ``elm_exu_branch`` (branch
resolution of port 0), ``elm_exu_wb`` (the write-back registers of the ports, that is their
result buses and ROB completions, and the arbitration of the last port's write slot between
the divider and the FP-to-integer results) and ``elm_exu_ecc`` (register-file ECC recovery).

Ports between the issue unit and this unit (each ``elm_issue`` output ``x_o`` drives the
``elm_exu`` input ``x_i`` through wire ``x`` and the reverse):
``iss_int_valid``, ``iss_int_uop``, ``iss_int_spec`` (per ALU port),
``iss_mem_valid``, ``iss_mem_uop``, ``iss_mem_spec`` (per address pipe),
``iss_std_valid``, ``iss_std_uop``, ``iss_std_spec``,
``div_wb_req`` and ``div_busy`` (to the issue unit), ``div_wb_gnt`` (from it).
``*_spec`` is the load-speculation mask, ``3 * NumAddrPipes`` bits.

Structures
----------

=========================  ===================  ===================
Structure                  Application          Management
=========================  ===================  ===================
Register file              128 x 72 flops       48 x 72 flops
Read ports                 7                    4
Write ports                4                    2
ALU ports                  2                    1
Multiplier                 1, on P1             1, on P0
Divider                    1, on P1             1, on P0
=========================  ===================  ===================

Register file: ``u_int_rf`` (``elm_int_regfile``) stores ``rf_q[i][63:0]`` data and
``rf_q[i][71:64]`` the check bits of ``elm_secded_72_64_enc``, written on every write.
Register 0 is constant zero. Read ports: two per ALU port, one per address pipe (base), one
for store data. Write ports: one per ALU port (its write-back register) and one per load pipe
(``ld_wb_i``). A read returns a write of the same cycle (forwarding in I1). The flops of
``rf_q`` have no reset; a register not written since reset (``written_q``) reads 0 (the read
data is ANDed with its ``written_q`` bit, one gate level after the read select).

Pipeline
--------

* I1: register read with forwarding; port 0 also computes pc + imm, the link or
  fall-through pc + 2 / pc + 4 (``is_rvc``) and whether pc + imm equals ``pred_target``.
* E1: each operand is the I1 value or a matching result bus of the cycle (the write-back
  register of each port by tag compare; ``ld_wb_i`` by a select registered in I1, see Load
  bypass), then the source select (rs1, pc, zero, zimm; rs2 or
  immediate) and the unit:

  - ALU: all RV64I operations and the W forms.
  - Branch (port 0): compare, JALR target (rs1 + imm) with bit 0 cleared; a taken target
    that is not a sign-extended 40-bit address (the JALR sum, or pc + imm of a JAL or branch,
    computed one bit wider in I1, which the front end's own pc + imm wraps) completes the uop
    with an instruction access fault whose tval is the whole target; the commit unit retires it
    and takes the fault at the target, as for the fetch of that address. Mispredict when the
    direction or the target differs from ``pred_taken`` / ``pred_target``. A checkpointed
    branch or JALR registers ``br_update_o`` (sent in the next cycle) with ckpt = ``br_tag``,
    the correct next pc as target, taken, pc, is_rvc and cf. JAL has no checkpoint and sends
    none; an assertion checks that it was predicted taken to pc + imm. JAL and JALR write the
    link.
  - CSR (port 0, ``elm_exu_csr``): in I1 ``csr_rd_req_o`` with op, addr = imm[11:0], write
    for CSRRW or a nonzero rs1 field, read for CSRRS/CSRRC or a nonzero rd; the CSR file
    registers the read data and ``illegal``, which arrive in E1 (``csr_rsp_i``): the result
    is ``csr_rsp_i.rdata``, and ``illegal`` completes with an illegal-instruction exception
    whose tval is the raw instruction. In E1 the request with wdata = rs1 or zimm (write
    cleared when the rs1 operand is ECC-flagged) is registered into ``csr_req_o``, which the
    CSR file performs in the next cycle; in that cycle ``csr_rd_req_o`` (not valid) carries
    the write's address for the read of a set or clear. No path runs from E1 through the CSR
    file back into the write-back register: each direction starts or ends at a register.
  - Multiply (last port): E1 sixteen 16x16 partial products and the sign corrections; E2 a
    carry-save reduction without carry propagation: the products packed into seven 128-bit
    rows (products whose diagonals differ by two do not overlap), the two inverted
    corrections and the constant 2^65 of their two's complement, ten rows through five
    levels of 3:2 counters (the last, with the constant, a half-adder level) to a sum and a
    carry row; E3 one 128-bit carry-propagate add and the hi/lo/word select. The result
    enters the port's write-back register after E3.
  - Divide (last port): the divider takes the uop in E1 and leaves the port free.
* Write-back: the port's write-back register is the result bus of the next cycle. It writes
  the register file, bypasses into E1 and completes the uop (``complete_o``). On the last
  port it takes the divider result in its granted slot, else the multiplier's E3, else the E1
  single-cycle result; the issue unit guarantees that only one is present.
* Address pipes and store data: I1 reads the base (rs1) or the data (rs2); in M0
  ``mem_issue_o`` and ``std_issue_o`` carry the registered value bypassed from the result
  buses of M0 (the LSU adds the immediate in M0).

Divider
-------

States: Abs (W-form extension, signs, magnitudes), Norm (leading zeros of both magnitudes
through ``elm_lzc``, registered; three times the divisor), Shift (the quotient has at most
lz(divisor) - lz(dividend) + 1 bits: the subtract of the registered counts selects the early
out, and one shift preloads the higher dividend bits into the partial remainder so that only
ceil(bits / 2) steps run), Iter (one radix-4 step per cycle: the remainder shifted by two bits
is compared with 1, 2 and 3 times the divisor in parallel), Fix (result sign, W sign
extension), Done (``div_wb_req_o`` until the grant; the result goes into the write-back
register two cycles after the grant). Divide by zero gives all ones and the dividend; signed
overflow gives the dividend and zero, as the RISC-V M extension defines. No divide operator is
used. Latency from E1 to Done: 4 + ceil(n / 2) cycles for an n-bit quotient (4 with early out:
zero dividend, divide by zero, a dividend magnitude with fewer significant bits than the
divisor's); the Norm/Shift split keeps the leading-zero count and the 128-bit shift in separate
cycles. One divide in flight; the uop leaves the issue queue at issue and younger uops proceed.

The write-slot request (``div_wb_req_o``, through ``elm_exu_wb``) comes from the divider's
registers (state Done, not yet granted): the branch resolution and the flush of its cycle do
not kill it, so that they do not pass through the issue unit's grant, select and wakeups in
one cycle (``elm_exu`` > ``elm_issue`` failed the Application stitch of ``d1034b0`` on that
chain; see the issue chapter, Timing across units). A divide killed in the cycle of its
grant goes idle and writes nothing: the granted slot of the last port stays unused. Its
wakeup of that cycle names a register that rename frees in the same cycle (checkpoint restore
or flush) and allocates again only after the kill, with its busy bit set at that allocation;
every uop woken by it is younger than the killing branch and is killed in the same cycle.
The FP-to-integer request that shares the slot (FP chapter, Crossings to the integer side)
likewise carries no kill of its cycle.

Hazards
-------

* Read after write: full bypass from every result bus into E1 and forwarding in I1 cover a
  producer in every earlier position; the register file covers the rest.
* Write-back slot conflicts on the multiply/divide port are prevented by the issue unit.
* Load speculation: a uop whose mask bit of age three is cancelled by the registered
  ``ld_cancel_i`` is dropped in I1, E1 or M0 (no write, no completion, no branch update, no
  LSU packet).

Kill and flush
--------------

``br_update_o`` is the kill signal inside the unit: in the cycle it is sent, every stage
(I1, E1, multiplier stages, divider, write-back registers, the store data of M0) drops the
uops whose mask has bit ``ckpt`` on a mispredict and clears that bit otherwise, including the
outgoing uops of ``mem_issue_o`` and ``std_issue_o``. ``flush_i`` drops everything.

Two valids are left without the kill of their cycle, for timing across units:

* The address pipes' M0 valid (``mem_issue_o``): a uop killed in I1 never reaches M0, but the
  resolution or flush of the M0 cycle itself is applied by the LSU, whose M0 kills the
  access with the same registered ``br_update_o`` and flush. The LSU's load wakeup of M0 is
  sent without that kill (see the LSU chapter), so that the registered resolution does not
  pass through this unit's kill, the LSU's M0 and the issue unit's wakeup, cancel and
  dispatch logic in one cycle (the Management stitch of the unit netlists failed on that
  chain, 57 logic levels; see the physical chapter). The register-file ECC check of the base
  uses the killed valid (``m0_live_o`` of ``elm_exu_mem``).
* The port write-back buses as bypass sources: ``elm_exu_wb`` gives ``byp_o``, the bus
  without the kill, to the E1 bypass, the M0 bypass of the base and the store data, and the
  ECC check of a bypassed operand; the register-file write, the completion and
  ``int_bus_o`` keep the kill. A killed result reaches only consumers younger than the
  killing branch (or, on a flush, any uop), and the same resolution or flush kills them in
  the same cycle; the kill is no longer on the path from ``br_update_o`` and ``flush_i`` into
  the multiplier's first stage and the ALUs.

The divider keeps the mask of the divide in flight; its write-slot request does not carry the
kill of its cycle (see Divider). A correct resolution in the start cycle
clears its bit in the mask taken from E1 too (the checkpoint may be reused by a younger
branch). An idle divider ignores the kill: the mask it holds belongs to an older divide, and
the starting uop has already passed the E1 kill, so a mispredict or flush in the start cycle
never drops a new divide.

Register-file errors
--------------------

Each read of the array (not a forwarded value, not register 0, not a register unwritten
since reset) goes through ``elm_secded_72_64_dec`` in I1. The flags travel with the uop; in
the next stage (E1, M0 or store data) a flag counts when that operand was not replaced by a
bypass and the uop is live. A counting flag raises ``err_o`` in that cycle (source
``ErrSrcIntRf``, severity corrected or uncorrected, the physical register in ``addr``, the
syndrome; the lowest read port when several count) and gives the oldest flagged uop a
completion on ``ecc_complete_o``, an extra ROB completion port: refetch for a single-bit error,
exception cause 19 for a double-bit error. The data is used as read.

Scrub: every corrected word written back is reported. The register file holds the corrected
word of the lowest read port with a single-bit error among the reads of uops (and the FP
side's read) for one cycle, and writes it back at the end of the next cycle only when that
cycle's ``err_o`` is the report of that read (``scrub_go`` from ``elm_exu_ecc``), unless a
write port writes the register then. A read whose uop is killed or cancelled, or whose
operand a bypass replaced, or a read port that no uop uses (a held read address), corrects
nothing and reports nothing: its register keeps the error until a used read finds it. The
FP side's integer read (``fp_int_raddr_i``) carries no uop of this unit: its single-bit error
is reported here, as a corrected error, when it is the held word and no lower port reports in
that cycle (the FP side refetches its uop and reports only the double-bit error); so a held
FP read address may produce a record with no refetch. Two reads of the same bad register in
consecutive cycles both report (the record's count counts detections). The register file
also takes the safety unit's one-shot injection (``inj_i``, ``inj_done_o``). See
Register-file ECC recovery in the safety chapter.

Assertions
----------

JAL predicted taken to pc + imm and without checkpoint; at most one result for the write-back
register of the multiply/divide port; divide started only on a free divider; branch and CSR
uops only on port 0; no two writes to one register in a cycle; the scrub held for one read
port at most, written only with a corrected error report of the cycle; divider handshake
(start while idle, a start always taken, grant only with request, request and payload held
until the grant). Multiplier: each stage valid equals the live (not flushed, not mispredicted) valid of
the stage before; no result in a flush cycle or under a mispredicted branch; the resolved
branch bit cleared from the result mask; the E3 tag equals the E2 tag of the cycle before.

FP side
-------

The FP side (see the chapter on FP issue, register file and execution) uses three things of
this unit: one more read port of the integer file (``fp_int_raddr_i``, the integer rs1 of
FCVT.*.X and FMV.*.X, read in the FP uop's I1), the result buses (``int_bus_o``, which wake
FP uops with an integer source), and the write slot of the multiplier and divider port for
FP-to-integer results: ``f2i_req_i`` shares the divider's request toward the issue unit (the
divider has priority; no request in the cycle after a grant, so grants are never
back-to-back), ``f2i_gnt_o`` returns the grant, and ``f2i_res_i`` enters the port's
write-back register two cycles after the grant, as a divide result does, with its FP flags,
which the port's completion carries to the ROB. The store-data output takes ``fp_std_data_i``
(the FP side's M0 data, already bypassed) for an FP store.

Load bypass
-----------

A load wakes its consumers in M0 (``ld_wakeup_i``, cycle m) and writes back on ``ld_wb_i`` in
m + 3 from the LSU's M3 register, when a consumer selected on that wakeup is in E1. That
consumer is in I1 in m + 2: there its sources are compared with the wakeups of m (two cycles
delayed) and the match is registered per source and load pipe. E1 then selects the load data
by that register, so neither the valid nor the tag of ``ld_wb_i`` (whose valid the LSU masks
with the kill of its cycle) is on the path into the ALUs and the multiplier's first stage. A
wakeup withdrawn in M2 (``ld_cancel_i``) kills that consumer in E1, so a select whose load did
not write back serves only a dead uop. The write-back buses of the ports keep the tag compare.
An assertion checks the select against the tag compare for every used source of a live uop.
The address pipes' base and the store data (M0) keep the tag compare of every bus.

Timing across units
-------------------

Pairs of the Application stitch of ``d1034b0`` (physical chapter, Stitched cores of this
release) that start in this unit: ``elm_exu`` > ``elm_issue`` and ``elm_exu`` >
``elm_fp_issue`` (the divider's request, cut as in Divider, and rename's dispatch, cut by its
registered busy read) and ``elm_exu`` > ``elm_rename`` (the withdrawal into dispatch): see the
issue chapter, Timing across units. ``elm_exu`` > ``elm_exu`` (-357.1 ps, 61 levels) passes
through the LSU's load wakeup (the address pipe's M0 uop or the registered resolution, the
LSU's M0, the wakeup into this unit's load-select registers); that stitch predates the load
wakeup without the kill of its cycle (LSU chapter, Kill and flush), which took the resolution
off the chain, and the rest of the chain is the LSU's: no change here. None of these pairs
was measured after the changes (a stitch of all units was not run).

Not yet built
-------------

* One divider; a second divide waits in the queue.
* Synthesis timing of the multiplier stages, the divider Norm and Shift states and the E1
  bypass-plus-branch path has not been run; the multiplier's E2 has no carry-propagate add
  and E3 one 128-bit add.
