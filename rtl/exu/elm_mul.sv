// elm_mul: three-stage pipelined 64x64 multiplier for MUL, MULH, MULHSU, MULHU and MULW.
// E1: sixteen 16x16 partial products of the unsigned operands and the two sign corrections
// (for a signed operand with its top bit set, the other operand times 2^64 is subtracted).
// E2: carry-save reduction, no carry propagation: the partial products packed into seven
// 128-bit rows, the two inverted corrections and the constant of their two's complement
// (ten rows) go through five levels of 3:2 counters down to a sum and a carry row.
// E3: one 128-bit carry-propagate add of the two rows, then the hi/lo/word select.
// The stages carry the uop tag and its branch mask; a mispredict or flush drops the stages.
// Latency: operands in E1 (cycle t), result on res_* in E3 (t+2), written back in t+3.
// Handshake: none (fully pipelined, one multiply per cycle).
module elm_mul
  import elm_pkg::*;
(
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // E1 input
    input  logic                valid_i,
    input  elm_mul_op_e         op_i,
    input  logic                word_i,
    input  logic         [63:0] a_i,
    input  logic         [63:0] b_i,
    input  elm_preg_t           pdst_i,
    input  logic                wen_i,       // writes a register
    input  elm_rob_idx_t        rob_idx_i,
    input  elm_br_mask_t        br_mask_i,
    // Kill
    input  elm_br_update_t      br_update_i,
    input  logic                flush_i,
    // E3 output
    output logic                res_valid_o,
    output logic         [63:0] res_data_o,
    output elm_preg_t           res_pdst_o,
    output logic                res_wen_o,
    output elm_rob_idx_t        res_rob_idx_o,
    output elm_br_mask_t        res_br_mask_o
);

  localparam int unsigned Pieces = 4;  // 16-bit pieces per operand
  localparam int unsigned PieceW = 16;

  typedef struct packed {
    elm_mul_op_e  op;
    logic         word;
    elm_preg_t    pdst;
    logic         wen;
    elm_rob_idx_t rob_idx;
  } tag_t;

  logic         br_kill;
  elm_br_mask_t br_clear_mask;

  assign br_kill = br_update_i.valid && br_update_i.mispredict;
  assign br_clear_mask = (br_update_i.valid && !br_update_i.mispredict) ?
      (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;

  // Only the kill fields of the update are used.
  logic unused_br_fields;
  assign unused_br_fields = ^{br_update_i.rob_idx, br_update_i.taken, br_update_i.target,
                              br_update_i.pc, br_update_i.is_rvc, br_update_i.cf};

  // ---------------------------------------------------------------------------------------
  // E1: partial products
  // ---------------------------------------------------------------------------------------
  logic [Pieces-1:0][Pieces-1:0][2*PieceW-1:0] pp_d;
  logic [63:0] corr_a_d;
  logic [63:0] corr_b_d;
  logic        a_signed;
  logic        b_signed;

  assign a_signed = (op_i == MulH) || (op_i == MulHsu);
  assign b_signed = (op_i == MulH);

  always_comb begin
    for (int unsigned i = 0; i < Pieces; i++) begin
      for (int unsigned j = 0; j < Pieces; j++) begin
        pp_d[i][j] = a_i[i*PieceW+:PieceW] * b_i[j*PieceW+:PieceW];
      end
    end
  end

  assign corr_a_d = (a_signed && a_i[63]) ? b_i : '0;
  assign corr_b_d = (b_signed && b_i[63]) ? a_i : '0;

  logic         e2_valid_q;
  tag_t         e2_tag_q;
  elm_br_mask_t e2_brm_q;
  logic [Pieces-1:0][Pieces-1:0][2*PieceW-1:0] e2_pp_q;
  logic [63:0]  e2_corr_a_q;
  logic [63:0]  e2_corr_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_brm_q   <= '0;
    end else begin
      e2_valid_q <= valid_i && !flush_i && !(br_kill && br_mask_i[br_update_i.ckpt]);
      e2_brm_q   <= br_mask_i & ~br_clear_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      e2_tag_q    <= '{op: op_i, word: word_i, pdst: pdst_i, wen: wen_i, rob_idx: rob_idx_i};
      e2_pp_q     <= pp_d;
      e2_corr_a_q <= corr_a_d;
      e2_corr_b_q <= corr_b_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // E2: carry-save reduction
  // ---------------------------------------------------------------------------------------
  // Partial product [i][j] has weight 2^(16 * (i + j)) and is 32 bits wide, so products whose
  // diagonals i + j differ by two do not overlap. Even diagonals (0, 2, 4, 6 with 1, 3, 3, 1
  // products) pack into rows ev[0..2], odd diagonals (1, 3, 5 with 2, 4, 2 products) into
  // rows od[0..3]; no column holds more than seven product bits.
  // The corrections are subtracted as -(c * 2^64) = (~c * 2^64) + 2^64 (modulo 2^128): the
  // inverted corrections fill the upper half of two rows and the two 2^64 make one constant
  // 2^65. Ten rows need five levels of 3:2 counters; the constant enters the last one, where a
  // counter with a constant input is a half adder (one XOR level).
  localparam int unsigned ProdW = 128;
  localparam int unsigned EvRows = 3;
  localparam int unsigned OdRows = 4;

  typedef logic [ProdW-1:0] row_t;

  typedef struct packed {
    row_t s;  // sum row
    row_t c;  // carry row, already shifted to its weight
  } csa_t;

  // 3:2 counter per bit: sum = x ^ y ^ z, carry = majority one column up. The carry out of
  // bit 127 leaves the product (arithmetic modulo 2^128).
  function automatic csa_t csa32(input row_t x, input row_t y, input row_t z);
    csa_t r;
    r.s = x ^ y ^ z;
    r.c = ((x & y) | (x & z) | (y & z)) << 1;
    return r;
  endfunction

  row_t [EvRows-1:0] ev_row;
  row_t [OdRows-1:0] od_row;
  row_t              corr_a_row;
  row_t              corr_b_row;
  row_t              corr_k_row;
  int unsigned       row_sel;

  always_comb begin
    ev_row = '0;
    od_row = '0;
    for (int unsigned i = 0; i < Pieces; i++) begin
      for (int unsigned j = 0; j < Pieces; j++) begin
        // Products of one diagonal take distinct rows, numbered by i from the first i present
        // on that diagonal (0 up to diagonal 3, then i + j - 3).
        if ((i + j) < Pieces) begin
          row_sel = i;
        end else begin
          row_sel = i + Pieces - 1 - (i + j);
        end
        if (((i + j) & 1) == 0) begin
          ev_row[row_sel][(i+j)*PieceW+:2*PieceW] = e2_pp_q[i][j];
        end else begin
          od_row[row_sel][(i+j)*PieceW+:2*PieceW] = e2_pp_q[i][j];
        end
      end
    end
  end

  assign corr_a_row = {~e2_corr_a_q, 64'b0};
  assign corr_b_row = {~e2_corr_b_q, 64'b0};
  assign corr_k_row = row_t'(1) << 65;

  // Level 1: ten rows to seven, level 2: to five, level 3: to four, level 4: to three,
  // level 5 (with the constant): to two.
  csa_t l1_ev;
  csa_t l1_od;
  csa_t l1_cr;
  csa_t l2_a;
  csa_t l2_b;
  csa_t l3;
  csa_t l4;
  csa_t l5;

  assign l1_ev = csa32(ev_row[0], ev_row[1], ev_row[2]);
  assign l1_od = csa32(od_row[0], od_row[1], od_row[2]);
  assign l1_cr = csa32(od_row[3], corr_a_row, corr_b_row);
  assign l2_a  = csa32(l1_ev.s, l1_ev.c, l1_od.s);
  assign l2_b  = csa32(l1_od.c, l1_cr.s, l1_cr.c);
  assign l3    = csa32(l2_a.s, l2_a.c, l2_b.s);
  assign l4    = csa32(l3.s, l3.c, l2_b.c);
  assign l5    = csa32(l4.s, l4.c, corr_k_row);

  logic         e3_valid_q;
  tag_t         e3_tag_q;
  elm_br_mask_t e3_brm_q;
  row_t         e3_sum_q;
  row_t         e3_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
      e3_brm_q   <= '0;
    end else begin
      e3_valid_q <= e2_valid_q && !flush_i && !(br_kill && e2_brm_q[br_update_i.ckpt]);
      e3_brm_q   <= e2_brm_q & ~br_clear_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_q) begin
      e3_tag_q   <= e2_tag_q;
      e3_sum_q   <= l5.s;
      e3_carry_q <= l5.c;
    end
  end

  // ---------------------------------------------------------------------------------------
  // E3: carry-propagate add and result select
  // ---------------------------------------------------------------------------------------
  row_t prod;

  assign prod = e3_sum_q + e3_carry_q;

  always_comb begin
    if (e3_tag_q.word) begin
      res_data_o = {{32{prod[31]}}, prod[31:0]};
    end else if (e3_tag_q.op == MulLo) begin
      res_data_o = prod[63:0];
    end else begin
      res_data_o = prod[127:64];
    end
  end

  assign res_valid_o   = e3_valid_q && !flush_i && !(br_kill && e3_brm_q[br_update_i.ckpt]);
  assign res_pdst_o    = e3_tag_q.pdst;
  assign res_wen_o     = e3_tag_q.wen;
  assign res_rob_idx_o = e3_tag_q.rob_idx;
  assign res_br_mask_o = e3_brm_q & ~br_clear_mask;

  // ---------------------------------------------------------------------------------------
  // Assertions: valid pipeline, kill and tag transport
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic e1_live;
  logic e2_live;

  assign e1_live = valid_i && !flush_i && !(br_kill && br_mask_i[br_update_i.ckpt]);
  assign e2_live = e2_valid_q && !flush_i && !(br_kill && e2_brm_q[br_update_i.ckpt]);

  // A live multiply advances one stage per cycle; a killed one leaves the pipeline.
  a_e2_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (e2_valid_q == $past(e1_live)))
  else $error("elm_mul: E2 valid differs from the live E1 input");

  a_e3_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (e3_valid_q == $past(e2_live)))
  else $error("elm_mul: E3 valid differs from the live E2 stage");

  a_flush_kills_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !res_valid_o)
  else $error("elm_mul: result valid in a flush cycle");

  a_mispredict_kills_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (br_kill && e3_brm_q[br_update_i.ckpt]) |-> !res_valid_o)
  else $error("elm_mul: result valid under a mispredicted branch");

  // The resolved branch's bit is cleared from the mask that leaves with the result.
  a_result_mask_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (br_update_i.valid && !br_update_i.mispredict) |-> !res_br_mask_o[br_update_i.ckpt])
  else $error("elm_mul: resolved branch still in the result mask");

  // E3 holds the tag that E2 had (checked against a copy of the E2 tag)
  tag_t sva_e2_tag_q;

  always_ff @(posedge clk_i) begin
    sva_e2_tag_q <= e2_tag_q;
  end

  a_tag_e3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e3_valid_q |-> (e3_tag_q == sva_e2_tag_q))
  else $error("elm_mul: tag lost between E2 and E3");
`endif

endmodule
