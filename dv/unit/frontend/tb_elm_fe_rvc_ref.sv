// tb_elm_fe_rvc_ref: reference RV64C expander and RV64 encoders for tb_elm_frontend, written
// from The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA, chapter "C" Extension
// for Compressed Instructions (RVC instruction set listings and the expansions of each
// compressed instruction). rvc_expand returns the 32-bit equivalent of a 16-bit parcel, or
// zero for an illegal or reserved encoding (the front end's rule for those).
package tb_elm_fe_rvc_ref_pkg;

  // Base opcodes
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  // ---------------------------------------------------------------------------------------
  // 32-bit encoders (base formats)
  // ---------------------------------------------------------------------------------------
  function automatic logic [31:0] enc_i(logic [6:0] op, logic [2:0] f3, logic [4:0] rd,
                                        logic [4:0] rs1, logic [11:0] imm);
    return {imm, rs1, f3, rd, op};
  endfunction

  function automatic logic [31:0] enc_s(logic [6:0] op, logic [2:0] f3, logic [4:0] rs1,
                                        logic [4:0] rs2, logic [11:0] imm);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], op};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] op, logic [2:0] f3, logic [6:0] f7,
                                        logic [4:0] rd, logic [4:0] rs1, logic [4:0] rs2);
    return {f7, rs2, rs1, f3, rd, op};
  endfunction

  function automatic logic [31:0] enc_b(logic [2:0] f3, logic [4:0] rs1, logic [4:0] rs2,
                                        logic [12:0] off);
    return {off[12], off[10:5], rs2, rs1, f3, off[4:1], off[11], OpBranch};
  endfunction

  function automatic logic [31:0] enc_j(logic [4:0] rd, logic [20:0] off);
    return {off[20], off[10:1], off[11], off[19:12], rd, OpJal};
  endfunction

  function automatic logic [31:0] enc_u(logic [6:0] op, logic [4:0] rd, logic [19:0] imm);
    return {imm, rd, op};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Expansion
  // ---------------------------------------------------------------------------------------
  function automatic logic [31:0] rvc_expand(logic [15:0] c);
    logic [4:0]  rd;
    logic [4:0]  rs2;
    logic [4:0]  rdp;   // rd' / rs2' (bits 4:2) + 8
    logic [4:0]  rs1p;  // rs1' / rd' (bits 9:7) + 8
    logic [11:0] imm6;  // sign-extended 6-bit immediate bits {12, 6:2}
    logic [5:0]  shamt;
    logic [11:0] uimm;
    logic [20:0] joff;
    logic [12:0] boff;
    rd    = c[11:7];
    rs2   = c[6:2];
    rdp   = {2'b01, c[4:2]};
    rs1p  = {2'b01, c[9:7]};
    imm6  = {{6{c[12]}}, c[12], c[6:2]};
    shamt = {c[12], c[6:2]};
    case (c[1:0])
      2'b00: begin
        case (c[15:13])
          3'b000: begin  // C.ADDI4SPN
            uimm = {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (uimm == '0) return '0;
            return enc_i(OpImm, 3'b000, rdp, 5'd2, uimm);
          end
          3'b001: begin  // C.FLD
            uimm = {4'b0, c[6:5], c[12:10], 3'b000};
            return enc_i(OpLoadFp, 3'b011, rdp, rs1p, uimm);
          end
          3'b010: begin  // C.LW
            uimm = {5'b0, c[5], c[12:10], c[6], 2'b00};
            return enc_i(OpLoad, 3'b010, rdp, rs1p, uimm);
          end
          3'b011: begin  // C.LD
            uimm = {4'b0, c[6:5], c[12:10], 3'b000};
            return enc_i(OpLoad, 3'b011, rdp, rs1p, uimm);
          end
          3'b101: begin  // C.FSD
            uimm = {4'b0, c[6:5], c[12:10], 3'b000};
            return enc_s(OpStoreFp, 3'b011, rs1p, rdp, uimm);
          end
          3'b110: begin  // C.SW
            uimm = {5'b0, c[5], c[12:10], c[6], 2'b00};
            return enc_s(OpStore, 3'b010, rs1p, rdp, uimm);
          end
          3'b111: begin  // C.SD
            uimm = {4'b0, c[6:5], c[12:10], 3'b000};
            return enc_s(OpStore, 3'b011, rs1p, rdp, uimm);
          end
          default: return '0;  // reserved
        endcase
      end
      2'b01: begin
        case (c[15:13])
          3'b000: return enc_i(OpImm, 3'b000, rd, rd, imm6);  // C.ADDI, C.NOP
          3'b001: begin  // C.ADDIW
            if (rd == '0) return '0;
            return enc_i(OpImm32, 3'b000, rd, rd, imm6);
          end
          3'b010: return enc_i(OpImm, 3'b000, rd, 5'd0, imm6);  // C.LI
          3'b011: begin
            if (rd == 5'd2) begin  // C.ADDI16SP
              uimm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
              if (uimm == '0) return '0;
              return enc_i(OpImm, 3'b000, 5'd2, 5'd2, uimm);
            end
            if ({c[12], c[6:2]} == '0) return '0;  // C.LUI with zero immediate: reserved
            return enc_u(OpLui, rd, {{14{c[12]}}, c[12], c[6:2]});
          end
          3'b100: begin
            case (c[11:10])
              2'b00: return enc_r(OpImm, 3'b101, {6'b000000, shamt[5]}, rs1p, rs1p,
                                  shamt[4:0]);  // C.SRLI
              2'b01: return enc_r(OpImm, 3'b101, {6'b010000, shamt[5]}, rs1p, rs1p,
                                  shamt[4:0]);  // C.SRAI
              2'b10: return enc_i(OpImm, 3'b111, rs1p, rs1p, imm6);  // C.ANDI
              default: begin
                if (!c[12]) begin
                  case (c[6:5])
                    2'b00: return enc_r(OpReg, 3'b000, 7'b0100000, rs1p, rs1p, rdp);  // C.SUB
                    2'b01: return enc_r(OpReg, 3'b100, 7'b0000000, rs1p, rs1p, rdp);  // C.XOR
                    2'b10: return enc_r(OpReg, 3'b110, 7'b0000000, rs1p, rs1p, rdp);  // C.OR
                    default: return enc_r(OpReg, 3'b111, 7'b0000000, rs1p, rs1p, rdp);  // C.AND
                  endcase
                end
                case (c[6:5])
                  2'b00: return enc_r(OpReg32, 3'b000, 7'b0100000, rs1p, rs1p, rdp);  // C.SUBW
                  2'b01: return enc_r(OpReg32, 3'b000, 7'b0000000, rs1p, rs1p, rdp);  // C.ADDW
                  default: return '0;  // reserved
                endcase
              end
            endcase
          end
          3'b101: begin  // C.J
            joff = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
            return enc_j(5'd0, joff);
          end
          3'b110: begin  // C.BEQZ
            boff = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
            return enc_b(3'b000, rs1p, 5'd0, boff);
          end
          default: begin  // C.BNEZ
            boff = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
            return enc_b(3'b001, rs1p, 5'd0, boff);
          end
        endcase
      end
      2'b10: begin
        case (c[15:13])
          3'b000: return enc_r(OpImm, 3'b001, {6'b000000, shamt[5]}, rd, rd, shamt[4:0]);
          3'b001: begin  // C.FLDSP
            uimm = {3'b0, c[4:2], c[12], c[6:5], 3'b000};
            return enc_i(OpLoadFp, 3'b011, rd, 5'd2, uimm);
          end
          3'b010: begin  // C.LWSP
            if (rd == '0) return '0;
            uimm = {4'b0, c[3:2], c[12], c[6:4], 2'b00};
            return enc_i(OpLoad, 3'b010, rd, 5'd2, uimm);
          end
          3'b011: begin  // C.LDSP
            if (rd == '0) return '0;
            uimm = {3'b0, c[4:2], c[12], c[6:5], 3'b000};
            return enc_i(OpLoad, 3'b011, rd, 5'd2, uimm);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2 == '0) begin  // C.JR
                if (rd == '0) return '0;
                return enc_i(OpJalr, 3'b000, 5'd0, rd, 12'd0);
              end
              return enc_r(OpReg, 3'b000, 7'b0000000, rd, 5'd0, rs2);  // C.MV
            end
            if ((rd == '0) && (rs2 == '0)) return 32'h0010_0073;  // C.EBREAK
            if (rs2 == '0) return enc_i(OpJalr, 3'b000, 5'd1, rd, 12'd0);  // C.JALR
            return enc_r(OpReg, 3'b000, 7'b0000000, rd, rd, rs2);  // C.ADD
          end
          3'b101: begin  // C.FSDSP
            uimm = {3'b0, c[9:7], c[12:10], 3'b000};
            return enc_s(OpStoreFp, 3'b011, 5'd2, rs2, uimm);
          end
          3'b110: begin  // C.SWSP
            uimm = {4'b0, c[8:7], c[12:9], 2'b00};
            return enc_s(OpStore, 3'b010, 5'd2, rs2, uimm);
          end
          default: begin  // C.SDSP
            uimm = {3'b0, c[9:7], c[12:10], 3'b000};
            return enc_s(OpStore, 3'b011, 5'd2, rs2, uimm);
          end
        endcase
      end
      default: return '0;  // not a compressed parcel
    endcase
  endfunction

endpackage
