// elm_decode_int: decoder of the integer and system instructions of one 32-bit encoding.
// Covers RV64I, M, A (LR, SC, AMOs), Zicsr, Zifencei and the privileged instructions
// ECALL, EBREAK, MRET, SRET, WFI and SFENCE.VMA. Fills the decode group of elm_uop_t (the
// fetch, exception and rename fields stay zero) and flags every reserved encoding as
// illegal, among them reserved shift amounts of the W forms and of RV64 shifts, and the
// reserved funct3/funct7 values. FENCE and FENCE.I ignore their unused fields, as the
// specification asks. An x0 source or destination gets the register type RtNone.
// Privilege checks and the merge with the FP decoder are done by elm_decode_slot.
// Latency: combinational. Handshake: none.
module elm_decode_int
  import elm_pkg::*;
  import elm_isa_pkg::*;
(
    // Instruction: 32-bit encoding (an RVC instruction already expanded)
    input  logic [31:0] instr_i,
    // Decoded uop (decode fields only) and classification
    output elm_uop_t    uop_o,
    output logic        illegal_o,  // reserved or not an integer/system encoding
    output logic        is_amo_o    // LR, SC or AMO (A extension)
);

  // -----------------------------------------------------------------------------------------
  // Instruction fields and immediates
  // -----------------------------------------------------------------------------------------
  logic [ 6:0] opcode;
  logic [ 4:0] rd;
  logic [ 2:0] funct3;
  logic [ 4:0] rs1;
  logic [ 4:0] rs2;
  logic [ 6:0] funct7;
  logic [ 4:0] funct5;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  elm_cf_e     cf;

  assign opcode = instr_i[6:0];
  assign rd = instr_i[11:7];
  assign funct3 = instr_i[14:12];
  assign rs1 = instr_i[19:15];
  assign rs2 = instr_i[24:20];
  assign funct7 = instr_i[31:25];
  assign funct5 = instr_i[31:27];

  assign imm_i = {{20{instr_i[31]}}, instr_i[31:20]};
  assign imm_s = {{20{instr_i[31]}}, instr_i[31:25], instr_i[11:7]};
  assign imm_b = {{20{instr_i[31]}}, instr_i[7], instr_i[30:25], instr_i[11:8], 1'b0};
  assign imm_u = {instr_i[31:12], 12'd0};
  assign imm_j = {{12{instr_i[31]}}, instr_i[19:12], instr_i[20], instr_i[30:21], 1'b0};

  // Control-flow class, the same rule as the front end's predecode
  assign cf = elm_predecode(instr_i).cf;

  // An x0 operand reads zero and an x0 destination is discarded: no register
  function automatic elm_rtype_e int_reg(logic [4:0] r);
    return (r == RegZero) ? RtNone : RtInt;
  endfunction

  // ALU operation of OP and OP-IMM from funct3 and the alternate bit (instr[30])
  function automatic elm_alu_op_e alu_op(logic [2:0] f3, logic alt);
    elm_alu_op_e op;
    case (f3)
      F3AddSub: op = alt ? AluSub : AluAdd;
      F3Sll:    op = AluSll;
      F3Slt:    op = AluSlt;
      F3Sltu:   op = AluSltu;
      F3Xor:    op = AluXor;
      F3SrlSra: op = alt ? AluSra : AluSrl;
      F3Or:     op = AluOr;
      default:  op = AluAnd;
    endcase
    return op;
  endfunction

  // Legal funct5 values of the A extension
  function automatic logic amo_funct5_ok(logic [4:0] f5);
    logic ok;
    case (f5)
      F5AmoAdd, F5AmoSwap, F5Lr, F5Sc, F5AmoXor, F5AmoOr, F5AmoAnd, F5AmoMin, F5AmoMax,
      F5AmoMinu, F5AmoMaxu: ok = 1'b1;
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Legality of the encodings with reserved sub-fields
  // -----------------------------------------------------------------------------------------
  logic op_imm_ok;  // OP-IMM: SLLI needs instr[31:26] = 0, SRLI/SRAI instr[31:26] = 0/010000
  logic op_imm32_ok;  // OP-IMM-32: ADDIW, SLLIW, SRLIW, SRAIW; shamt[5] reserved
  logic op_ok;  // OP: base, alternate (SUB, SRA) and M
  logic op32_ok;  // OP-32: W base, alternate and M (no MULH*W)
  logic load_ok;  // LB..LD, LBU, LHU, LWU
  logic store_ok;  // SB..SD
  logic branch_ok;  // funct3 010 and 011 are reserved
  logic amo_ok;  // W or D width, known funct5, LR with rs2 = 0

  always_comb begin
    op_imm_ok = 1'b1;
    if (funct3 == F3Sll) begin
      op_imm_ok = (instr_i[31:26] == 6'b000000);
    end else if (funct3 == F3SrlSra) begin
      op_imm_ok = (instr_i[31:26] == 6'b000000) || (instr_i[31:26] == 6'b010000);
    end
  end

  always_comb begin
    case (funct3)
      F3AddSub: op_imm32_ok = 1'b1;
      F3Sll:    op_imm32_ok = (funct7 == F7Base);
      F3SrlSra: op_imm32_ok = (funct7 == F7Base) || (funct7 == F7Alt);
      default:  op_imm32_ok = 1'b0;
    endcase
  end

  always_comb begin
    case (funct7)
      F7Base:   op_ok = 1'b1;
      F7Alt:    op_ok = (funct3 == F3AddSub) || (funct3 == F3SrlSra);
      F7MulDiv: op_ok = 1'b1;
      default:  op_ok = 1'b0;
    endcase
  end

  always_comb begin
    case (funct7)
      F7Base:   op32_ok = (funct3 == F3AddSub) || (funct3 == F3Sll) || (funct3 == F3SrlSra);
      F7Alt:    op32_ok = (funct3 == F3AddSub) || (funct3 == F3SrlSra);
      F7MulDiv: op32_ok = (funct3 == 3'b000) || funct3[2];
      default:  op32_ok = 1'b0;
    endcase
  end

  assign load_ok = (funct3 != 3'b111);
  assign store_ok = !funct3[2];
  assign branch_ok = (funct3 != 3'b010) && (funct3 != 3'b011);
  assign amo_ok = ((funct3 == F3Word) || (funct3 == F3Dword)) && amo_funct5_ok(funct5) &&
      ((funct5 != F5Lr) || (rs2 == RegZero));

  // -----------------------------------------------------------------------------------------
  // System opcode: privileged instructions without operands, SFENCE.VMA and CSR accesses
  // -----------------------------------------------------------------------------------------
  elm_sys_e sys_priv;  // decoded privileged instruction (funct3 = 000)
  logic     sys_priv_ok;

  always_comb begin
    sys_priv = SysNone;
    sys_priv_ok = 1'b1;
    if (instr_i == InstrEcall) begin
      sys_priv = SysEcall;
    end else if (instr_i == InstrEbreak) begin
      sys_priv = SysEbreak;
    end else if ((instr_i == InstrMret) || (instr_i == InstrDret)) begin
      // DRET travels as a return uop; the commit unit tells it from MRET by its encoding.
      sys_priv = SysMret;
    end else if (instr_i == InstrSret) begin
      sys_priv = SysSret;
    end else if (instr_i == InstrWfi) begin
      sys_priv = SysWfi;
    end else if ((funct7 == F7SfenceVma) && (rd == RegZero)) begin
      sys_priv = SysSfence;
    end else begin
      sys_priv_ok = 1'b0;
    end
  end

  // FENCE fields: fm instr[31:28], predecessor instr[27:24], successor instr[23:20], each
  // set {I, O, R, W} from bit 3 down.
  logic fence_tso;
  logic fence_succ_r;
  logic fence_drain;

  assign fence_tso = (instr_i[31:28] == 4'b1000) && (instr_i[27:20] == 8'h33);
  assign fence_succ_r = instr_i[21] && (instr_i[27:24] != 4'b0000);
  assign fence_drain = instr_i[24] && instr_i[21] && !fence_tso;

  // -----------------------------------------------------------------------------------------
  // Main decode by major opcode
  // -----------------------------------------------------------------------------------------
  always_comb begin
    uop_o = '0;
    illegal_o = 1'b0;
    is_amo_o = 1'b0;
    case (opcode)
      OpcLui: begin
        uop_o.fu = FuAlu;
        uop_o.iq = IqInt;
        uop_o.op = AluAdd;
        uop_o.src1 = Src1Zero;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_u;
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
      end
      OpcAuipc: begin
        uop_o.fu = FuAlu;
        uop_o.iq = IqInt;
        uop_o.op = AluAdd;
        uop_o.src1 = Src1Pc;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_u;
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
      end
      OpcJal: begin
        // The front end resolves the target: no checkpoint, never mispredicts
        uop_o.fu = FuBr;
        uop_o.iq = IqInt;
        uop_o.op = BrJal;
        uop_o.cf = cf;
        uop_o.src1 = Src1Pc;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_j;
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
      end
      OpcJalr: begin
        illegal_o = (funct3 != 3'b000);
        uop_o.fu = FuBr;
        uop_o.iq = IqInt;
        uop_o.op = BrJalr;
        uop_o.cf = cf;
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_i;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
        uop_o.needs_ckpt = 1'b1;
      end
      OpcBranch: begin
        illegal_o = !branch_ok;
        uop_o.fu = FuBr;
        uop_o.iq = IqInt;
        case (funct3)
          F3Beq:   uop_o.op = BrEq;
          F3Bne:   uop_o.op = BrNe;
          F3Blt:   uop_o.op = BrLt;
          F3Bge:   uop_o.op = BrGe;
          F3Bltu:  uop_o.op = BrLtu;
          default: uop_o.op = BrGeu;
        endcase
        uop_o.cf = CfBranch;
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Rs2;
        uop_o.imm = imm_b;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rs2 = rs2;
        uop_o.rs2_type = int_reg(rs2);
        uop_o.needs_ckpt = 1'b1;
      end
      OpcLoad: begin
        illegal_o = !load_ok;
        uop_o.fu = FuLd;
        uop_o.iq = IqMem;
        uop_o.op = MemLoad;
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_i;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
        uop_o.mem_size = funct3[1:0];
        uop_o.mem_unsigned = funct3[2];
      end
      OpcStore: begin
        illegal_o = !store_ok;
        uop_o.fu = FuSt;
        uop_o.iq = IqMem;
        uop_o.op = MemStore;
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_s;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rs2 = rs2;
        uop_o.rs2_type = int_reg(rs2);
        uop_o.mem_size = funct3[1:0];
      end
      OpcOpImm: begin
        illegal_o = !op_imm_ok;
        uop_o.fu = FuAlu;
        uop_o.iq = IqInt;
        // instr[30] selects SRAI only for the shifts; ADDI with imm[10] set stays an add
        uop_o.op = alu_op(funct3, (funct3 == F3SrlSra) && instr_i[30]);
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_i;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
      end
      OpcOpImm32: begin
        illegal_o = !op_imm32_ok;
        uop_o.fu = FuAlu;
        uop_o.iq = IqInt;
        uop_o.op = alu_op(funct3, (funct3 == F3SrlSra) && instr_i[30]);
        uop_o.word = 1'b1;
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Imm;
        uop_o.imm = imm_i;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
      end
      OpcOp, OpcOp32: begin
        illegal_o = (opcode == OpcOp) ? !op_ok : !op32_ok;
        uop_o.iq = IqInt;
        if (funct7 == F7MulDiv) begin
          // MUL, MULH, MULHSU, MULHU map to funct3[1:0]; DIV, DIVU, REM, REMU likewise
          uop_o.fu = funct3[2] ? FuDiv : FuMul;
          uop_o.op = {3'b000, funct3[1:0]};
        end else begin
          uop_o.fu = FuAlu;
          uop_o.op = alu_op(funct3, instr_i[30]);
        end
        uop_o.word = (opcode == OpcOp32);
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Rs2;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rs2 = rs2;
        uop_o.rs2_type = int_reg(rs2);
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
      end
      OpcAmo: begin
        illegal_o = !amo_ok;
        is_amo_o = 1'b1;
        uop_o.fu = FuAmo;
        uop_o.iq = IqMem;
        uop_o.op = funct5;
        uop_o.word = (funct3 == F3Word);
        uop_o.src1 = Src1Rs1;
        uop_o.src2 = Src2Rs2;
        uop_o.rs1 = rs1;
        uop_o.rs1_type = int_reg(rs1);
        uop_o.rs2 = (funct5 == F5Lr) ? RegZero : rs2;
        uop_o.rs2_type = (funct5 == F5Lr) ? RtNone : int_reg(rs2);
        uop_o.rd = rd;
        uop_o.rd_type = int_reg(rd);
        uop_o.mem_size = funct3[1:0];
        // Performed at the ROB head. Younger uops are refetched after an SC or AMO (they may
        // have read the location it writes, and aq orders them after it); an LR needs no
        // refetch: the load queue orders younger loads after it through snoop marks.
        uop_o.serialize = 1'b1;
        uop_o.flush_after = (funct5 != F5Lr);
      end
      OpcMiscMem: begin
        // FENCE by its predecessor and successor sets (fm = 1000 with RW, RW is FENCE.TSO,
        // which does not order W before R; other fm values are ordinary fences). Stores
        // perform in program order from the store buffer, and stores, device accesses and
        // LR/SC/AMOs perform only at or after the ROB head, so only two cases need work:
        // W before R drains the store buffer (SysFence waits for it), and any order before
        // R refetches the younger instructions after the fence (loads may have executed
        // before older accesses). A fence without R in its successor set orders nothing
        // that is not already in order and executes as a no-op.
        if (funct3 == F3Fence) begin
          uop_o.serialize = fence_drain || fence_succ_r;
          uop_o.sys = fence_drain ? SysFence : SysNone;
          uop_o.flush_after = fence_succ_r;
        end else if (funct3 == F3FenceI) begin
          uop_o.serialize = 1'b1;
          uop_o.sys = SysFenceI;
          uop_o.flush_after = 1'b1;
        end else begin
          illegal_o = 1'b1;
        end
      end
      OpcSystem: begin
        if (funct3 == F3Priv) begin
          illegal_o = !sys_priv_ok;
          uop_o.sys = sys_priv;
          uop_o.serialize = 1'b1;
          // WFI: the younger uops are refetched after it, so none is performed during the
          // sleep or before the interrupt that ends it is taken.
          uop_o.flush_after = sys_priv == SysWfi;
          if (sys_priv == SysSfence) begin
            // Executed at the ROB head in ALU0 like a CSR access, which hands the vaddr and
            // ASID operands to the commit unit; the commit unit performs the fence.
            uop_o.fu = FuCsr;
            uop_o.iq = IqInt;
            uop_o.src1 = Src1Rs1;
            uop_o.src2 = Src2Rs2;
            uop_o.flush_after = 1'b1;
            uop_o.rs1 = rs1;
            uop_o.rs1_type = int_reg(rs1);
            uop_o.rs2 = rs2;
            uop_o.rs2_type = int_reg(rs2);
          end
        end else if (funct3 == 3'b100) begin
          illegal_o = 1'b1;
        end else begin
          // CSRRW/S/C and the immediate forms; the CSR file checks the address privilege
          uop_o.fu = FuCsr;
          uop_o.iq = IqInt;
          case (funct3[1:0])
            2'b01:   uop_o.op = CsrRw;
            2'b10:   uop_o.op = CsrRs;
            default: uop_o.op = CsrRc;
          endcase
          uop_o.src1 = funct3[2] ? Src1Zimm : Src1Rs1;
          uop_o.src2 = Src2Imm;
          uop_o.imm = {20'd0, instr_i[31:20]};
          uop_o.rs1 = rs1;
          uop_o.rs1_type = funct3[2] ? RtNone : int_reg(rs1);
          uop_o.rd = rd;
          uop_o.rd_type = int_reg(rd);
          uop_o.serialize = 1'b1;
          uop_o.flush_after = 1'b1;
        end
      end
      default: begin
        // FP opcodes are decoded by elm_decode_fp; everything else is reserved
        illegal_o = 1'b1;
      end
    endcase
  end

endmodule
