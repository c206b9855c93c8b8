// elm_alu: integer ALU of RV64I: add, subtract, shifts, compares and logic, with the 32-bit
// W forms (operation on the low word, result sign-extended). LUI and AUIPC arrive as adds
// with operand a zero or the PC.
// Latency: combinational (one 64-bit add or shift after the operand muxes). Handshake: none.
module elm_alu
  import elm_pkg::*;
(
    // Operation
    input  elm_alu_op_e        op_i,
    input  logic               word_i,   // W form
    // Operands (after bypass and source select)
    input  logic        [63:0] a_i,
    input  logic        [63:0] b_i,
    // Result
    output logic        [63:0] result_o
);

  logic [63:0] sum;
  logic [63:0] diff;
  logic        lt_signed;
  logic        lt_unsigned;
  logic [ 5:0] shamt;
  logic [63:0] sll;
  logic [63:0] srl;
  logic [63:0] sra;
  logic [31:0] sllw;
  logic [31:0] srlw;
  logic [31:0] sraw;
  logic [63:0] res;

  assign sum  = a_i + b_i;
  assign diff = a_i - b_i;
  assign lt_unsigned = a_i < b_i;
  assign lt_signed = (a_i[63] != b_i[63]) ? a_i[63] : lt_unsigned;
  assign shamt = b_i[5:0];
  assign sll = a_i << shamt;
  assign srl = a_i >> shamt;
  assign sra = $signed(a_i) >>> shamt;
  assign sllw = a_i[31:0] << shamt[4:0];
  assign srlw = a_i[31:0] >> shamt[4:0];
  assign sraw = $signed(a_i[31:0]) >>> shamt[4:0];

  always_comb begin
    unique case (op_i)
      AluAdd:  res = sum;
      AluSub:  res = diff;
      AluSll:  res = word_i ? {32'b0, sllw} : sll;
      AluSlt:  res = {63'b0, lt_signed};
      AluSltu: res = {63'b0, lt_unsigned};
      AluXor:  res = a_i ^ b_i;
      AluSrl:  res = word_i ? {32'b0, srlw} : srl;
      AluSra:  res = word_i ? {32'b0, sraw} : sra;
      AluOr:   res = a_i | b_i;
      AluAnd:  res = a_i & b_i;
      default: res = sum;
    endcase
  end

  assign result_o = word_i ? {{32{res[31]}}, res[31:0]} : res;

endmodule
