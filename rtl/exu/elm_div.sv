// elm_div: non-blocking radix-4 integer divider (DIV, DIVU, REM, REMU and the W forms).
// States: Abs (W-form extension, operand signs and magnitudes), Norm (leading zeros of both
// magnitudes by elm_lzc, registered; divisor times three), Shift (the quotient has at most
// lz(divisor) - lz(dividend) + 1 bits, so the dividend bits above are preloaded into the
// partial remainder by one shift and only ceil(bits / 2) radix-4 steps run), Iter (one
// radix-4 step per cycle: the shifted remainder is compared with 1, 2 and 3 times the
// divisor in parallel), Fix (result sign),
// Done (the result waits for a write slot: req_o until gnt_i; the result goes to the port's
// write-back register two cycles after the grant, in the slot the issue unit kept free).
// Divide by zero gives all ones and the dividend, signed overflow gives the dividend and zero,
// as the RISC-V M extension defines. One divide in flight; a mispredict of its branch mask or
// a flush returns the divider to idle.
// Latency: 4 + ceil(n / 2) cycles from E1 to Done for an n-bit quotient (4 with early out).
// Handshake: start_i only when busy_o is low; req_o held until gnt_i.
module elm_div
  import elm_pkg::*;
(
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Start (E1)
    input  logic                start_i,
    input  elm_div_op_e         op_i,
    input  logic                word_i,
    input  logic         [63:0] a_i,       // dividend
    input  logic         [63:0] b_i,       // divisor
    input  elm_preg_t           pdst_i,
    input  logic                wen_i,
    input  elm_rob_idx_t        rob_idx_i,
    input  elm_br_mask_t        br_mask_i,
    output logic                busy_o,
    // Kill
    input  elm_br_update_t      br_update_i,
    input  logic                flush_i,
    // Write-slot handshake with the issue unit
    output logic                req_o,
    output elm_preg_t           req_pdst_o,
    input  logic                gnt_i,
    // Result, in the E1 cycle of the granted slot
    output logic                res_valid_o,
    output logic         [63:0] res_data_o,
    output elm_preg_t           res_pdst_o,
    output logic                res_wen_o,
    output elm_rob_idx_t        res_rob_idx_o,
    output elm_br_mask_t        res_br_mask_o
);

  typedef enum logic [2:0] {
    DivIdle  = 3'd0,
    DivAbs   = 3'd1,
    DivNorm  = 3'd2,
    DivShift = 3'd3,
    DivIter  = 3'd4,
    DivFix   = 3'd5,
    DivDone  = 3'd6
  } state_e;

  localparam int unsigned CntW = 6;  // up to 32 radix-4 steps

  state_e       state_q;
  state_e       state_d;
  elm_br_mask_t brm_q;
  logic [1:0]   gnt_q;       // grant pipeline: slot E1 two cycles after the grant
  logic         granted_q;

  // Datapath registers
  elm_div_op_e  op_q;
  logic         word_q;
  elm_preg_t    pdst_q;
  logic         wen_q;
  elm_rob_idx_t rob_q;
  logic [63:0]  a_q;         // dividend as given, then its magnitude
  logic [63:0]  b_q;         // divisor as given, then its magnitude
  logic [63:0]  orig_a_q;    // extended dividend (divide-by-zero remainder)
  logic         q_neg_q;
  logic         r_neg_q;
  logic         div_zero_q;
  logic [65:0]  b3_q;        // three times the divisor
  logic [63:0]  rem_q;       // partial remainder
  logic [63:0]  quo_q;
  logic [63:0]  nrem_q;      // dividend bits still to shift in, top first
  logic [CntW-1:0] steps_q;
  logic [63:0]  res_q;
  logic [5:0]   lz_a_q;      // leading zeros of the dividend magnitude
  logic [5:0]   lz_b_q;      // leading zeros of the divisor magnitude
  logic         a_zero_q;
  logic         b_zero_q;

  // The kill applies to the divide in flight only: an idle divider holds the mask of an older
  // divide, and a starting uop has already been filtered by the E1 kill in elm_exu.
  logic         kill;
  elm_br_mask_t br_clear_mask;

  assign kill = (state_q != DivIdle) && (flush_i || (br_update_i.valid &&
      br_update_i.mispredict && brm_q[br_update_i.ckpt]));
  assign br_clear_mask = (br_update_i.valid && !br_update_i.mispredict) ?
      (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;

  logic unused_br_fields;
  assign unused_br_fields = ^{br_update_i.rob_idx, br_update_i.taken, br_update_i.target,
                              br_update_i.pc, br_update_i.is_rvc, br_update_i.cf};

  // ---------------------------------------------------------------------------------------
  // Abs: extension and magnitudes
  // ---------------------------------------------------------------------------------------
  logic        is_signed;
  logic [63:0] ext_a;
  logic [63:0] ext_b;
  logic        a_neg;
  logic        b_neg;

  assign is_signed = (op_q == DivS) || (op_q == RemS);
  always_comb begin
    if (word_q) begin
      ext_a = is_signed ? {{32{a_q[31]}}, a_q[31:0]} : {32'b0, a_q[31:0]};
      ext_b = is_signed ? {{32{b_q[31]}}, b_q[31:0]} : {32'b0, b_q[31:0]};
    end else begin
      ext_a = a_q;
      ext_b = b_q;
    end
  end
  assign a_neg = is_signed && ext_a[63];
  assign b_neg = is_signed && ext_b[63];

  // ---------------------------------------------------------------------------------------
  // Norm: leading zeros (registered, so the subtract and the shift below start from flops)
  // ---------------------------------------------------------------------------------------
  logic [5:0]   lz_a;
  logic [5:0]   lz_b;
  logic         a_zero;
  logic         b_zero;

  elm_lzc #(
      .Width   (64),
      .Trailing(1'b0)
  ) u_lzc_a (
      .in_i   (a_q),
      .cnt_o  (lz_a),
      .empty_o(a_zero)
  );

  elm_lzc #(
      .Width   (64),
      .Trailing(1'b0)
  ) u_lzc_b (
      .in_i   (b_q),
      .cnt_o  (lz_b),
      .empty_o(b_zero)
  );

  // ---------------------------------------------------------------------------------------
  // Shift: early out by the quotient length, preload of the partial remainder
  // ---------------------------------------------------------------------------------------
  logic [7:0]   qbits;       // lz_b - lz_a + 1, signed
  logic [CntW:0] steps;
  logic [6:0]   shift;       // 2 * steps, 0..64
  logic [127:0] split;

  assign qbits = {2'b0, lz_b_q} - {2'b0, lz_a_q} + 8'd1;
  always_comb begin
    if (a_zero_q || b_zero_q || qbits[7] || (qbits == '0)) begin
      steps = '0;
    end else begin
      steps = 7'((qbits + 8'd1) >> 1);
    end
  end
  assign shift = {steps[5:0], 1'b0};
  assign split = {a_q, 64'b0} >> shift;

  // ---------------------------------------------------------------------------------------
  // Iter: one radix-4 step
  // ---------------------------------------------------------------------------------------
  logic [65:0] shifted;
  logic [66:0] sub1;
  logic [66:0] sub2;
  logic [66:0] sub3;
  logic [1:0]  digit;
  logic [65:0] rem_next;

  assign shifted = {rem_q, nrem_q[63:62]};
  assign sub1 = {1'b0, shifted} - {3'b0, b_q};
  assign sub2 = {1'b0, shifted} - {2'b0, b_q, 1'b0};
  assign sub3 = {1'b0, shifted} - {1'b0, b3_q};

  always_comb begin
    if (!sub3[66]) begin
      digit = 2'd3;
      rem_next = sub3[65:0];
    end else if (!sub2[66]) begin
      digit = 2'd2;
      rem_next = sub2[65:0];
    end else if (!sub1[66]) begin
      digit = 2'd1;
      rem_next = sub1[65:0];
    end else begin
      digit = 2'd0;
      rem_next = shifted;
    end
  end

  // The remainder stays below the divisor, so its top two bits are zero.
  logic unused_rem_top;
  assign unused_rem_top = ^rem_next[65:64];

  // ---------------------------------------------------------------------------------------
  // Fix: signs and special cases
  // ---------------------------------------------------------------------------------------
  logic        want_rem;
  logic [63:0] fix_q_val;
  logic [63:0] fix_r_val;
  logic [63:0] fix_val;

  assign want_rem = (op_q == RemS) || (op_q == RemU);
  assign fix_q_val = div_zero_q ? '1 : (q_neg_q ? (~quo_q + 64'd1) : quo_q);
  assign fix_r_val = div_zero_q ? orig_a_q : (r_neg_q ? (~rem_q + 64'd1) : rem_q);
  always_comb begin
    fix_val = want_rem ? fix_r_val : fix_q_val;
    if (word_q) begin
      fix_val = {{32{fix_val[31]}}, fix_val[31:0]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DivIdle:  if (start_i) state_d = DivAbs;
      DivAbs:   state_d = DivNorm;
      DivNorm:  state_d = DivShift;
      DivShift: state_d = (steps == '0) ? DivFix : DivIter;
      DivIter:  if (steps_q == CntW'(1)) state_d = DivFix;
      DivFix:   state_d = DivDone;
      DivDone:  if (gnt_q[1]) state_d = DivIdle;
      default:  state_d = DivIdle;
    endcase
    if (kill) begin
      state_d = DivIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DivIdle;
      brm_q     <= '0;
      gnt_q     <= '0;
      granted_q <= 1'b0;
    end else begin
      state_q <= state_d;
      // A branch resolved correctly in the start cycle clears its bit in the incoming mask
      // too: the checkpoint may be reused by a younger branch.
      if ((state_q == DivIdle) && start_i) begin
        brm_q <= br_mask_i & ~br_clear_mask;
      end else begin
        brm_q <= brm_q & ~br_clear_mask;
      end
      gnt_q     <= kill ? 2'b00 : {gnt_q[0], gnt_i};
      granted_q <= (state_d == DivDone) && (granted_q || gnt_i);
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      DivIdle: begin
        if (start_i) begin
          op_q   <= op_i;
          word_q <= word_i;
          pdst_q <= pdst_i;
          wen_q  <= wen_i;
          rob_q  <= rob_idx_i;
          a_q    <= a_i;
          b_q    <= b_i;
        end
      end
      DivAbs: begin
        orig_a_q   <= ext_a;
        q_neg_q    <= a_neg ^ b_neg;
        r_neg_q    <= a_neg;
        div_zero_q <= (ext_b == '0);
        a_q        <= a_neg ? (~ext_a + 64'd1) : ext_a;
        b_q        <= b_neg ? (~ext_b + 64'd1) : ext_b;
      end
      DivNorm: begin
        b3_q     <= {2'b0, b_q} + {1'b0, b_q, 1'b0};
        lz_a_q   <= lz_a;
        lz_b_q   <= lz_b;
        a_zero_q <= a_zero;
        b_zero_q <= b_zero;
      end
      DivShift: begin
        rem_q   <= split[127:64];
        nrem_q  <= split[63:0];
        quo_q   <= '0;
        steps_q <= steps[CntW-1:0];
      end
      DivIter: begin
        rem_q   <= rem_next[63:0];
        nrem_q  <= {nrem_q[61:0], 2'b00};
        quo_q   <= {quo_q[61:0], digit};
        steps_q <= steps_q - CntW'(1);
      end
      DivFix: begin
        res_q <= fix_val;
      end
      default: ;
    endcase
  end

  assign busy_o = (state_q != DivIdle);
  // The request is taken from registers: the resolution and the flush of this cycle do not
  // reach the issue unit's write-slot grant through it. A divide killed in the cycle of its
  // grant leaves the granted slot unused (gnt_q is cleared, no result is written); its
  // wakeup of that cycle names a register that rename frees in the same cycle and allocates
  // again only after the kill, with its busy bit set at that allocation.
  assign req_o = (state_q == DivDone) && !granted_q;
  assign req_pdst_o = wen_q ? pdst_q : '0;

  assign res_valid_o   = (state_q == DivDone) && gnt_q[1] && !kill;
  assign res_data_o    = res_q;
  assign res_pdst_o    = pdst_q;
  assign res_wen_o     = wen_q;
  assign res_rob_idx_o = rob_q;
  assign res_br_mask_o = brm_q & ~br_clear_mask;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == DivIdle)
  else $error("elm_div: start while busy");
  // A start always enters Abs: kills of the idle cycle apply to no divide.
  a_start_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> state_q == DivAbs)
  else $error("elm_div: start dropped");
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_o)
  else $error("elm_div: grant without request");
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_o && !gnt_i && !kill) |=> req_o || kill)
  else $error("elm_div: request dropped before the grant");
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_o && !gnt_i && !kill) |=> $stable(
      req_pdst_o
  ))
  else $error("elm_div: request payload changed before the grant");
`endif

endmodule
