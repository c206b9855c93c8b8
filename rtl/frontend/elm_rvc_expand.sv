// elm_rvc_expand: expansion of one 16-bit RV64C instruction into its 32-bit equivalent, as
// listed in The RISC-V Instruction Set Manual, Volume I, chapter "C" Standard Extension for
// Compressed Instructions (RV64 encodings; C.FLD/C.FSD/C.FLDSP/C.FSDSP for D). Reserved and
// illegal encodings (including the all-zero parcel) give illegal_o and instr_o = 0, so that
// decode's illegal-instruction check fires on the expanded word while raw keeps the parcel.
// HINT encodings expand to their base instruction (no architectural effect).
// Purely combinational.
module elm_rvc_expand
  import elm_isa_pkg::*;
(
    input  logic [15:0] parcel_i,   // compressed instruction (parcel_i[1:0] != 2'b11)
    output logic [31:0] instr_o,    // expanded instruction, zero when illegal
    output logic        illegal_o   // reserved or illegal encoding
);

  localparam logic [2:0] F3Ld = 3'b011;
  localparam logic [2:0] F3Fld = 3'b011;
  localparam logic [6:0] OpcNone = 7'b0000000;

  logic [ 2:0] funct3;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rdp;  // rd' / rs1' of the CIW, CL, CS, CA and CB formats (x8 to x15)
  logic [ 4:0] rs2p;
  logic [31:0] exp;
  logic        ill;

  assign funct3 = parcel_i[15:13];
  assign rd     = parcel_i[11:7];
  assign rs2    = parcel_i[6:2];
  assign rdp    = {2'b01, parcel_i[9:7]};
  assign rs2p   = {2'b01, parcel_i[4:2]};

  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                        logic [4:0] rdx, logic [6:0] opc);
    return {imm, rs1, f3, rdx, opc};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2x, logic [4:0] rs1,
                                        logic [2:0] f3, logic [6:0] opc);
    return {imm[11:5], rs2x, rs1, f3, imm[4:0], opc};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] f7, logic [4:0] rs2x, logic [4:0] rs1,
                                        logic [2:0] f3, logic [4:0] rdx, logic [6:0] opc);
    return {f7, rs2x, rs1, f3, rdx, opc};
  endfunction

  // Immediates of the compressed formats
  logic [11:0] imm_ci;  // C.ADDI, C.ADDIW, C.LI, C.ANDI: sign-extended imm[5:0]
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  logic [11:0] imm_lw;
  logic [11:0] imm_ld;
  logic [11:0] imm_lwsp;
  logic [11:0] imm_ldsp;
  logic [11:0] imm_swsp;
  logic [11:0] imm_sdsp;
  logic [20:0] imm_j;
  logic [12:0] imm_b;
  logic [ 5:0] shamt;

  assign imm_ci       = {{6{parcel_i[12]}}, parcel_i[12], parcel_i[6:2]};
  assign imm_addi4spn = {2'b00, parcel_i[10:7], parcel_i[12:11], parcel_i[5], parcel_i[6], 2'b00};
  assign imm_addi16sp = {{2{parcel_i[12]}}, parcel_i[12], parcel_i[4:3], parcel_i[5], parcel_i[2],
                         parcel_i[6], 4'b0000};
  assign imm_lui      = {{14{parcel_i[12]}}, parcel_i[12], parcel_i[6:2]};
  assign imm_lw       = {5'b0, parcel_i[5], parcel_i[12:10], parcel_i[6], 2'b00};
  assign imm_ld       = {4'b0, parcel_i[6:5], parcel_i[12:10], 3'b000};
  assign imm_lwsp     = {4'b0, parcel_i[3:2], parcel_i[12], parcel_i[6:4], 2'b00};
  assign imm_ldsp     = {3'b0, parcel_i[4:2], parcel_i[12], parcel_i[6:5], 3'b000};
  assign imm_swsp     = {4'b0, parcel_i[8:7], parcel_i[12:9], 2'b00};
  assign imm_sdsp     = {3'b0, parcel_i[9:7], parcel_i[12:10], 3'b000};
  assign imm_j        = {{10{parcel_i[12]}}, parcel_i[8], parcel_i[10:9], parcel_i[6],
                         parcel_i[7], parcel_i[2], parcel_i[11], parcel_i[5:3], 1'b0};
  assign imm_b        = {{5{parcel_i[12]}}, parcel_i[6:5], parcel_i[2], parcel_i[11:10],
                         parcel_i[4:3], 1'b0};
  assign shamt        = {parcel_i[12], parcel_i[6:2]};

  // Quadrant 0: stack-pointer based add, loads and stores through rd'/rs1'
  logic [31:0] q0_instr;
  logic        q0_ill;

  always_comb begin
    q0_instr = '0;
    q0_ill   = 1'b0;
    unique case (funct3)
      3'b000: begin  // C.ADDI4SPN
        q0_instr = enc_i(imm_addi4spn, RegSp, F3AddSub, rs2p, OpcOpImm);
        q0_ill   = (imm_addi4spn == '0);
      end
      3'b001: q0_instr = enc_i(imm_ld, rdp, F3Fld, rs2p, OpcLoadFp);  // C.FLD
      3'b010: q0_instr = enc_i(imm_lw, rdp, F3Word, rs2p, OpcLoad);  // C.LW
      3'b011: q0_instr = enc_i(imm_ld, rdp, F3Ld, rs2p, OpcLoad);  // C.LD
      3'b100: q0_ill = 1'b1;  // reserved
      3'b101: q0_instr = enc_s(imm_ld, rs2p, rdp, F3Fld, OpcStoreFp);  // C.FSD
      3'b110: q0_instr = enc_s(imm_lw, rs2p, rdp, F3Word, OpcStore);  // C.SW
      default: q0_instr = enc_s(imm_ld, rs2p, rdp, F3Dword, OpcStore);  // C.SD
    endcase
  end

  // Quadrant 1: immediates, arithmetic on rd', jumps and branches
  logic [31:0] q1_instr;
  logic        q1_ill;
  logic [31:0] q1_alu;  // funct3 100: shifts, ANDI and register-register operations
  logic        q1_alu_ill;

  always_comb begin
    q1_alu     = '0;
    q1_alu_ill = 1'b0;
    unique case (parcel_i[11:10])
      2'b00: q1_alu = enc_i({6'b000000, shamt}, rdp, F3SrlSra, rdp, OpcOpImm);  // C.SRLI
      2'b01: q1_alu = enc_i({6'b010000, shamt}, rdp, F3SrlSra, rdp, OpcOpImm);  // C.SRAI
      2'b10: q1_alu = enc_i(imm_ci, rdp, F3And, rdp, OpcOpImm);  // C.ANDI
      default: begin
        unique case ({
          parcel_i[12], parcel_i[6:5]
        })
          3'b000: q1_alu = enc_r(F7Alt, rs2p, rdp, F3AddSub, rdp, OpcOp);  // C.SUB
          3'b001: q1_alu = enc_r(F7Base, rs2p, rdp, F3Xor, rdp, OpcOp);  // C.XOR
          3'b010: q1_alu = enc_r(F7Base, rs2p, rdp, F3Or, rdp, OpcOp);  // C.OR
          3'b011: q1_alu = enc_r(F7Base, rs2p, rdp, F3And, rdp, OpcOp);  // C.AND
          3'b100: q1_alu = enc_r(F7Alt, rs2p, rdp, F3AddSub, rdp, OpcOp32);  // C.SUBW
          3'b101: q1_alu = enc_r(F7Base, rs2p, rdp, F3AddSub, rdp, OpcOp32);  // C.ADDW
          default: q1_alu_ill = 1'b1;  // reserved
        endcase
      end
    endcase
  end

  always_comb begin
    q1_instr = '0;
    q1_ill   = 1'b0;
    unique case (funct3)
      3'b000: q1_instr = enc_i(imm_ci, rd, F3AddSub, rd, OpcOpImm);  // C.ADDI, C.NOP
      3'b001: begin  // C.ADDIW
        q1_instr = enc_i(imm_ci, rd, F3AddSub, rd, OpcOpImm32);
        q1_ill   = (rd == RegZero);
      end
      3'b010: q1_instr = enc_i(imm_ci, RegZero, F3AddSub, rd, OpcOpImm);  // C.LI
      3'b011: begin
        if (rd == RegSp) begin  // C.ADDI16SP
          q1_instr = enc_i(imm_addi16sp, RegSp, F3AddSub, RegSp, OpcOpImm);
          q1_ill   = (imm_addi16sp == '0);
        end else begin  // C.LUI
          q1_instr = {imm_lui, rd, OpcLui};
          q1_ill   = ({parcel_i[12], parcel_i[6:2]} == '0);
        end
      end
      3'b100: begin
        q1_instr = q1_alu;
        q1_ill   = q1_alu_ill;
      end
      3'b101: begin  // C.J
        q1_instr = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], RegZero, OpcJal};
      end
      3'b110: begin  // C.BEQZ
        q1_instr = {imm_b[12], imm_b[10:5], RegZero, rdp, F3Beq, imm_b[4:1], imm_b[11], OpcBranch};
      end
      default: begin  // C.BNEZ
        q1_instr = {imm_b[12], imm_b[10:5], RegZero, rdp, F3Bne, imm_b[4:1], imm_b[11], OpcBranch};
      end
    endcase
  end

  // Quadrant 2: shifts, stack-pointer loads and stores, jumps, moves and adds
  logic [31:0] q2_instr;
  logic        q2_ill;

  always_comb begin
    q2_instr = '0;
    q2_ill   = 1'b0;
    unique case (funct3)
      3'b000: q2_instr = enc_i({6'b000000, shamt}, rd, F3Sll, rd, OpcOpImm);  // C.SLLI
      3'b001: q2_instr = enc_i(imm_ldsp, RegSp, F3Fld, rd, OpcLoadFp);  // C.FLDSP
      3'b010: begin  // C.LWSP
        q2_instr = enc_i(imm_lwsp, RegSp, F3Word, rd, OpcLoad);
        q2_ill   = (rd == RegZero);
      end
      3'b011: begin  // C.LDSP
        q2_instr = enc_i(imm_ldsp, RegSp, F3Ld, rd, OpcLoad);
        q2_ill   = (rd == RegZero);
      end
      3'b100: begin
        if (!parcel_i[12]) begin
          if (rs2 == RegZero) begin  // C.JR
            q2_instr = enc_i(12'd0, rd, 3'b000, RegZero, OpcJalr);
            q2_ill   = (rd == RegZero);
          end else begin  // C.MV
            q2_instr = enc_r(F7Base, rs2, RegZero, F3AddSub, rd, OpcOp);
          end
        end else begin
          if ((rs2 == RegZero) && (rd == RegZero)) begin  // C.EBREAK
            q2_instr = InstrEbreak;
          end else if (rs2 == RegZero) begin  // C.JALR
            q2_instr = enc_i(12'd0, rd, 3'b000, RegRa, OpcJalr);
          end else begin  // C.ADD
            q2_instr = enc_r(F7Base, rs2, rd, F3AddSub, rd, OpcOp);
          end
        end
      end
      3'b101: q2_instr = enc_s(imm_sdsp, rs2, RegSp, F3Fld, OpcStoreFp);  // C.FSDSP
      3'b110: q2_instr = enc_s(imm_swsp, rs2, RegSp, F3Word, OpcStore);  // C.SWSP
      default: q2_instr = enc_s(imm_sdsp, rs2, RegSp, F3Dword, OpcStore);  // C.SDSP
    endcase
  end

  always_comb begin
    unique case (parcel_i[1:0])
      RvcQ0: begin
        exp = q0_instr;
        ill = q0_ill;
      end
      RvcQ1: begin
        exp = q1_instr;
        ill = q1_ill;
      end
      RvcQ2: begin
        exp = q2_instr;
        ill = q2_ill;
      end
      default: begin  // not a compressed instruction
        exp = {OpcNone, 25'd0};
        ill = 1'b1;
      end
    endcase
  end

  // Bit 0 of the jump and branch offsets is zero by construction.
  logic unused_bits;

  assign unused_bits = imm_j[0] ^ imm_b[0];

  assign illegal_o = ill;
  assign instr_o   = ill ? '0 : exp;

endmodule
