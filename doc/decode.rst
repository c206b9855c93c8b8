Decode
======

Function
--------

``elm_decode`` turns up to ``Cfg.DecodeWidth`` realigned instructions from the fetch queue
(``elm_fetch_instr_t``, RVC already expanded in ``instr``) into uops (``elm_uop_t``) and
registers them in the D0/D1 pipeline register that feeds rename. It decodes all of RV64GC:
I, M, A, F, D, C (expanded by the front end), Zicsr, Zifencei and the privileged
instructions ECALL, EBREAK, MRET, SRET, WFI and SFENCE.VMA, detects every reserved
encoding, and applies the privilege checks that do not depend on a CSR address.

Files: ``rtl/decode/elm_decode.sv`` (top, D0/D1 register), ``elm_decode_slot.sv`` (one slot:
merge, privilege checks, exceptions), ``elm_decode_int.sv`` (integer and system encodings),
``elm_decode_fp.sv`` (F and D encodings).

Pipeline
--------

* **D0** (combinational, one ``elm_decode_slot`` per slot): field extraction, immediates,
  legality, privilege checks, exception selection.
* **D0/D1 register**: ``valid`` per slot (reset), uop and ``fe_state`` per slot (datapath,
  loaded when a group is taken). ``fe_ready_o = !(|valid_q) || ren_ready_i``: the register
  takes a new group when it is empty or rename takes the held group in the same cycle, so a
  full pipeline has no bubble. The group is always taken whole.
* Kill: ``flush_i.valid`` or ``br_update_i.valid && br_update_i.mispredict`` clears every
  valid bit in that cycle and drops a group offered in the same cycle. Everything in decode
  is younger than every uop in the back end, so no mask compare is needed.

Latency: one cycle from ``fe_valid_i`` to ``ren_valid_o``.

Uop fields
----------

* ``fu``/``iq``/``op``: ALU ops (``elm_alu_op_e``) for LUI, AUIPC, OP, OP-IMM and their W
  forms; ``FuMul``/``FuDiv`` with ``op = funct3[1:0]`` for M; ``FuBr`` (``elm_br_op_e``) for
  branches, JAL and JALR; ``FuLd``/``FuSt`` (``MemLoad``/``MemStore``) with ``mem_size =
  funct3[1:0]`` and ``mem_unsigned = funct3[2]``; ``FuAmo`` with ``op`` = funct5 and the
  aq/rl bits left in ``raw``; ``FuCsr`` with ``CsrRw``/``CsrRs``/``CsrRc``; the FP units with
  the FP operation codes of ``elm_decode_fp`` (``fp_double`` is the format of the operation,
  the destination format for FCVT.S.D/FCVT.D.S; ``word`` marks a 32-bit integer side of a
  conversion; ``rm`` is the instruction's rounding-mode field).
* ``src1``/``src2``/``imm``: I, S, B, U and J immediates sign-extended to 32 bits, U-type
  already shifted. LUI: ``Src1Zero`` + immediate; AUIPC and JAL: ``Src1Pc`` + immediate;
  CSR: ``imm[11:0]`` is the CSR address and ``Src1Zimm`` marks the immediate forms (the zimm
  value is the ``rs1`` field, type ``RtNone``).
* Register types: an x0 integer source or destination has type ``RtNone``; FP registers are
  always ``RtFp``. Unused register fields are zero except ``rs1`` of the CSR uops, which ALU0
  needs to decide whether CSRRS/CSRRC write.
* ``cf``: from ``elm_predecode`` applied to the 32-bit encoding (the same classes as the
  front end).
* ``needs_ckpt``: conditional branches and JALR. JAL has ``FuBr``/``BrJal`` (it writes the
  link) but takes no checkpoint: the front end resolves its target.
* ``serialize``: every CSR uop and every uop with ``sys != SysNone``. ``flush_after``: every
  CSR uop, FENCE, FENCE.I and SFENCE.VMA. FENCE refetches the younger instructions after the
  store buffer has drained, so no younger load keeps a value read before the fence.
* System uops (MRET, SRET, WFI, FENCE, FENCE.I) have ``fu = FuNone``: they complete at
  dispatch and the commit unit performs them at the ROB head. SFENCE.VMA is a ``FuCsr`` uop
  (integer queue, ``src1 = Src1Rs1``, ``src2 = Src2Rs2``, ``sys = SysSfence``): it issues at
  the ROB head like a CSR access, and ALU0 hands its rs1 and rs2 values to the commit unit,
  which performs the fence.
* ``pc``, ``raw``, ``is_rvc``, ``pred_taken``, ``pred_target``, ``rb_valid`` and ``rb_idx``
  are copied from the fetch instruction; ``fe_state`` goes out on ``ren_fe_state_o``.

Illegal instructions
--------------------

Reserved encodings raise ``ExcIllegalInstr``:

* any major opcode not listed (including ``instr[1:0] != 11``, the form an illegal RVC
  parcel takes after expansion);
* OP-IMM: SLLI with ``instr[31:26] != 0``, SRLI/SRAI with ``instr[31:26]`` other than
  ``000000``/``010000``; OP-IMM-32: funct3 other than ADDIW/SLLIW/SRLIW/SRAIW, and
  ``instr[25]`` set (shamt[5], reserved for the W shifts);
* OP and OP-32: funct7 other than base, alternate (SUB/SRA only) and M; OP-32 M has no
  MULH forms;
* loads with funct3 111, stores with funct3[2] set, branches with funct3 010/011, JALR with
  funct3 != 0;
* AMO widths other than W/D, unknown funct5, LR with ``rs2 != 0``;
* MISC-MEM funct3 other than FENCE/FENCE.I (the unused fields of FENCE, FENCE.TSO and
  FENCE.I are ignored, as the specification asks); SYSTEM funct3 100; SYSTEM funct3 000
  other than the exact ECALL, EBREAK, MRET, SRET, WFI encodings and SFENCE.VMA with
  ``rd = 0``;
* FP: formats other than S and D, rounding modes 101/110, DYN while ``frm`` is invalid, and
  the reserved funct3/rs2 values of FSQRT, FSGNJ, FMIN/FMAX, FCVT, compares, FMV and FCLASS.

Hints with ``rd = x0`` are legal and decode normally (no destination).

Privilege checks (from ``csr_ctrl_i``): MRET is illegal below M; SRET in U, or in S with
TSR = 1; WFI in U, or in S with TW = 1; SFENCE.VMA in U, or in S with TVM = 1; every FP
instruction (loads and stores included) while FS = 0 (Off). The CSR address privilege and
writes to read-only CSRs are checked by the CSR file when the CSR uop executes. A CSR write
or xRET flushes every younger instruction, so the privilege state seen by decode is current.

Exceptions
----------

Priority: fetch fault (``fault_cause``, ``exc_hi = fault_hi``), then illegal instruction, then
ECALL (``ExcEcallU``/``S``/``M`` by the current privilege) and EBREAK (``ExcBreakpoint``). An
exception uop has ``exc_valid``, ``fu = FuNone``, ``iq = IqNone``, no register (all types
``RtNone``), no checkpoint and ``cf = CfNone``; ECALL and EBREAK keep their ``sys`` value and
``serialize``. It enters the ROB complete and traps at the head.

Extensions A, F and D
---------------------

LR, SC and the AMOs decode to uops of the load-store unit (``AmoPresent = 1'b1`` in
``elm_pkg``, checked in ``elm_decode_slot``). F and D instructions (FP loads and stores
included) are illegal only while ``mstatus.FS`` is Off, or for a reserved rounding mode
(``FpuPresent = 1'b1``).

Assertions
----------

Front-end and rename groups contiguous from slot 0; the front-end offer held until taken;
the rename group held with a stable payload until ``ren_ready_i``; nothing valid after a kill.

Verification status
-------------------

Lint (Verilator ``-Wall``, slang) and Yosys ``check -assert`` pass in both configurations.
A designer's directed smoke test (not committed) of ``elm_decode_slot`` ran 51 vectors
(reserved shifts, loads/stores, branches, JAL/JALR classes, every privilege check, ECALL
causes, fence fields, CSR fields, M, the absent FP and AMO classes, fetch-fault priority) and
a second run with both presence constants set to 1 ran 23 F, D and A vectors; both passed.
The D0/D1 register and its kill behavior have not been simulated. The committed unit
testbench and a comparison against a reference decoder are still to be written.
