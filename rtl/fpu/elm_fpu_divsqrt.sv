// elm_fpu_divsqrt: non-blocking iterative FDIV and FSQRT, binary32 and binary64, correctly
// rounded, all flags. One operation at a time (busy_o); other FP work proceeds meanwhile.
// States: Unpack (classify, special results, subnormal significands normalized by elm_lzc),
// Init (recurrence set-up), Iter (digit recurrence, no divide operator), Round (elm_fpu_round
// on the quotient or root with a sticky bit for a nonzero remainder), Done (write slot).
// Divide: radix-4 restoring recurrence on the normalized significands with divisor 2 * mb, so
// the partial remainder stays below the divisor; each step compares four times the remainder
// with one, two and three divisors in parallel; 28 steps (binary64) or 14 (binary32) give 55
// or 27 quotient bits, the leading one in the top two.
// Square root: radix-2 restoring recurrence (one root bit a step: the remainder with the next
// two radicand bits against 4 * root + 1) on the significand made even-exponent; 56 steps
// (binary64) or 28 (binary32) give 56 or 28 root bits, the leading one at the top.
// Kill: the registered kill (a mispredict of a bit of its branch mask or a flush in the previous
// cycle) returns the unit to Idle; a request killed so in its own cycle does not start. Done
// holds req_o until gnt_i; the response is valid two cycles after the grant, as for the
// integer divider.
// Latency: start to Done 4 + steps cycles (binary64 divide 32, sqrt 60; binary32 18, 32), and
// 2 (Unpack to Done) for a special result. Handshake: start only while busy_o is low.
module elm_fpu_divsqrt
  import elm_pkg::*;
  import elm_fpu_pkg::*;
#(
    parameter type req_t = elm_fpu_req_t,
    parameter type rsp_t = elm_fpu_rsp_t
) (
    // Clock and reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // Start: an FpDiv or FpSqrt request, only while busy_o is low
    input  req_t           req_i,
    output logic           busy_o,
    // Kill (registered in elm_fpu): the mispredicted checkpoint and the flush of the
    // previous cycle; the correct resolution of this cycle
    input  elm_br_mask_t   kill_mask_i,
    input  logic           kill_all_i,
    input  elm_br_mask_t   clear_mask_i,
    // Write-slot handshake
    output elm_wakeup_t    wb_req_o,
    input  logic           wb_gnt_i,
    // Response, two cycles after the grant
    output rsp_t           rsp_o
);

  typedef enum logic [2:0] {
    DsIdle   = 3'd0,
    DsUnpack = 3'd1,
    DsInit   = 3'd2,
    DsIter   = 3'd3,
    DsRound  = 3'd4,
    DsDone   = 3'd5
  } state_e;

  localparam int unsigned CntW = 6;
  localparam int unsigned RemW = ManW + 4;  // divide remainder, 4 * (2 * mb) fits
  localparam int unsigned RootW = ManW + 3;  // 56 root bits
  localparam int unsigned SqRemW = RootW + 2;
  localparam int unsigned RadW = ManW + 1;  // radicand significand, one bit for an odd exponent
  localparam int unsigned QW = RootW + 2;  // magnitude given to the rounder

  state_e       state_q;
  state_e       state_d;
  elm_br_mask_t brm_q;
  logic [1:0]   gnt_q;
  logic         granted_q;

  // Request fields
  logic         sqrt_q;
  logic         dbl_q;
  logic [2:0]   rm_q;
  logic [63:0]  a_q;
  logic [63:0]  b_q;
  elm_preg_t    pdst_q;
  logic         pdst_fp_q;
  elm_rob_idx_t rob_q;

  // Unpacked operands
  logic            sign_q;
  logic [ManW-1:0] na_q;
  logic [ManW-1:0] nb_q;
  fexp_t           qa_q;
  fexp_t           qb_q;
  logic            spc_q;

  // Recurrence state
  logic [RemW-1:0]   rem_q;
  logic [RemW-1:0]   d1_q;    // 2 * mb
  logic [RemW-1:0]   d3_q;    // 3 * (2 * mb)
  logic [QW-1:0]     quo_q;   // quotient or root
  logic [SqRemW-1:0] srem_q;
  logic [RadW-1:0]   rad_q;   // radicand bits still to bring down, top first
  logic [CntW-1:0]   cnt_q;
  fexp_t             e_q;     // weight of the result's bit 0

  // Result
  logic [63:0] res_q;
  logic [4:0]  flags_q;

  // ---------------------------------------------------------------------------------------
  // Kill
  // ---------------------------------------------------------------------------------------
  elm_br_mask_t kill_mask;
  elm_br_mask_t clear_mask;
  logic         kill;
  logic         start;

  assign kill_mask = kill_mask_i;
  assign clear_mask = clear_mask_i;
  assign kill = (state_q != DsIdle) && (kill_all_i || ((brm_q & kill_mask) != '0));
  assign start = (state_q == DsIdle) && req_i.valid && !kill_all_i &&
      ((req_i.br_mask & kill_mask) == '0);

  logic unused_req;
  assign unused_req = ^{req_i.c, req_i.word};

  // ---------------------------------------------------------------------------------------
  // Unpack: specials and normalization
  // ---------------------------------------------------------------------------------------
  fp_unp_t     ua;
  fp_unp_t     ub;
  logic [5:0]  lza;
  logic [5:0]  lzb;
  logic        unused_za;
  logic        unused_zb;
  logic        spc_hit;
  logic [63:0] spc_val;
  logic [4:0]  spc_flags;

  assign ua = fp_unpack(a_q, dbl_q);
  assign ub = fp_unpack(b_q, dbl_q);

  elm_lzc #(
      .Width   (ManW),
      .Trailing(1'b0)
  ) u_lzc_a (
      .in_i   (ua.mant),
      .cnt_o  (lza),
      .empty_o(unused_za)
  );

  elm_lzc #(
      .Width   (ManW),
      .Trailing(1'b0)
  ) u_lzc_b (
      .in_i   (ub.mant),
      .cnt_o  (lzb),
      .empty_o(unused_zb)
  );

  always_comb begin
    spc_hit   = 1'b1;
    spc_flags = '0;
    spc_val   = canon_nan(dbl_q);
    if (sqrt_q) begin
      if (ua.is_nan) begin
        spc_flags[FlagNv] = ua.is_snan;
      end else if (ua.is_zero) begin
        spc_val = fp_pack(dbl_q, ua.sign, ua.mag);
      end else if (ua.sign) begin
        spc_flags[FlagNv] = 1'b1;
      end else if (ua.is_inf) begin
        spc_val = fp_inf(dbl_q, 1'b0);
      end else begin
        spc_hit = 1'b0;
      end
    end else begin
      if (ua.is_nan || ub.is_nan) begin
        spc_flags[FlagNv] = ua.is_snan || ub.is_snan;
      end else if ((ua.is_inf && ub.is_inf) || (ua.is_zero && ub.is_zero)) begin
        spc_flags[FlagNv] = 1'b1;
      end else if (ua.is_inf) begin
        spc_val = fp_inf(dbl_q, ua.sign ^ ub.sign);
      end else if (ub.is_inf || ua.is_zero) begin
        spc_val = fp_pack(dbl_q, ua.sign ^ ub.sign, '0);
      end else if (ub.is_zero) begin
        spc_val = fp_inf(dbl_q, ua.sign ^ ub.sign);
        spc_flags[FlagDz] = 1'b1;
      end else begin
        spc_hit = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Init: recurrence set-up
  // ---------------------------------------------------------------------------------------
  logic            odd_q;     // sqrt: exponent odd, radicand doubled
  logic [CntW-1:0] steps;
  fexp_t           e_init;

  assign odd_q = qa_q[0];

  always_comb begin
    if (sqrt_q) begin
      steps  = dbl_q ? CntW'(56) : CntW'(28);
      // e = q'/2 + 27 - steps with q' the even exponent (arithmetic shift of q - odd)
      e_init = ((qa_q - fexp_t'(odd_q)) >>> 1) + fexp_t'(27) - fexp_t'(steps);
    end else begin
      steps  = dbl_q ? CntW'(28) : CntW'(14);
      e_init = qa_q - qb_q + fexp_t'(1) - fexp_t'({steps, 1'b0});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Iter: one radix-4 divide step or one radix-2 square-root step
  // ---------------------------------------------------------------------------------------
  logic [RemW-1:0] r4;
  logic [RemW:0]   sub1;
  logic [RemW:0]   sub2;
  logic [RemW:0]   sub3;
  logic [1:0]      digit;
  logic [RemW-1:0] rem_next;

  assign r4   = {rem_q[RemW-3:0], 2'b00};
  assign sub1 = {1'b0, r4} - {1'b0, d1_q};
  assign sub2 = {1'b0, r4} - {1'b0, d1_q[RemW-2:0], 1'b0};
  assign sub3 = {1'b0, r4} - {1'b0, d3_q};

  always_comb begin
    if (!sub3[RemW]) begin
      digit    = 2'd3;
      rem_next = sub3[RemW-1:0];
    end else if (!sub2[RemW]) begin
      digit    = 2'd2;
      rem_next = sub2[RemW-1:0];
    end else if (!sub1[RemW]) begin
      digit    = 2'd1;
      rem_next = sub1[RemW-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = r4;
    end
  end

  logic [SqRemW-1:0] s_rem;
  logic [SqRemW-1:0] s_trial;
  logic [SqRemW:0]   s_sub;
  logic              s_bit;

  assign s_rem   = {srem_q[SqRemW-3:0], rad_q[RadW-1:RadW-2]};
  assign s_trial = {quo_q[RootW-1:0], 2'b01};
  assign s_sub   = {1'b0, s_rem} - {1'b0, s_trial};
  assign s_bit   = !s_sub[SqRemW];

  // The remainders stay below their bounds (divide: below 2 * mb; root: at most 2 * root),
  // so the bits shifted out at the top are zero.
  logic unused_rem_top;
  assign unused_rem_top = ^{rem_q[RemW-1:RemW-2], srem_q[SqRemW-1:SqRemW-2], quo_q[QW-1:RootW]};

  // ---------------------------------------------------------------------------------------
  // Round
  // ---------------------------------------------------------------------------------------
  logic [63:0] rnd_res;
  logic        rnd_of;
  logic        rnd_uf;
  logic        rnd_nx;
  logic        rem_nz;

  assign rem_nz = sqrt_q ? (srem_q != '0) : (rem_q != '0);

  elm_fpu_round #(
      .Width(QW)
  ) u_round (
      .dbl_i      (dbl_q),
      .rm_i       (rm_q),
      .sign_i     (sign_q),
      .mag_i      (quo_q),
      .exp_i      (e_q),
      .sticky_i   (rem_nz),
      .zero_sign_i(sign_q),
      .res_o      (rnd_res),
      .of_o       (rnd_of),
      .uf_o       (rnd_uf),
      .nx_o       (rnd_nx)
  );

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DsIdle:   if (start) state_d = DsUnpack;
      DsUnpack: state_d = spc_hit ? DsDone : DsInit;
      DsInit:   state_d = DsIter;
      DsIter:   if (cnt_q == CntW'(1)) state_d = DsRound;
      DsRound:  state_d = DsDone;
      DsDone:   if (gnt_q[1]) state_d = DsIdle;
      default:  state_d = DsIdle;
    endcase
    if (kill) begin
      state_d = DsIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DsIdle;
      brm_q     <= '0;
      gnt_q     <= '0;
      granted_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start) begin
        brm_q <= req_i.br_mask & ~clear_mask;
      end else begin
        brm_q <= brm_q & ~clear_mask;
      end
      gnt_q     <= kill ? 2'b00 : {gnt_q[0], wb_gnt_i};
      granted_q <= (state_d == DsDone) && (granted_q || wb_gnt_i);
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      DsIdle: begin
        if (start) begin
          sqrt_q    <= (req_i.op == FpSqrt);
          dbl_q     <= req_i.fp_double;
          rm_q      <= req_i.rm;
          a_q       <= req_i.a;
          b_q       <= req_i.b;
          pdst_q    <= req_i.pdst;
          pdst_fp_q <= req_i.pdst_fp;
          rob_q     <= req_i.rob_idx;
        end
      end
      DsUnpack: begin
        sign_q  <= sqrt_q ? 1'b0 : (ua.sign ^ ub.sign);
        na_q    <= ua.mant << lza;
        nb_q    <= ub.mant << lzb;
        qa_q    <= ua.q - fexp_t'(lza);
        qb_q    <= ub.q - fexp_t'(lzb);
        spc_q   <= spc_hit;
        res_q   <= spc_val;
        flags_q <= spc_flags;
      end
      DsInit: begin
        rem_q  <= RemW'(na_q);
        d1_q   <= RemW'({nb_q, 1'b0});
        d3_q   <= RemW'({nb_q, 1'b0}) + RemW'({nb_q, 2'b0});
        quo_q  <= '0;
        srem_q <= '0;
        rad_q  <= odd_q ? {na_q, 1'b0} : {1'b0, na_q};
        cnt_q  <= steps;
        e_q    <= e_init;
      end
      DsIter: begin
        cnt_q <= cnt_q - CntW'(1);
        if (sqrt_q) begin
          srem_q <= s_bit ? s_sub[SqRemW-1:0] : s_rem;
          quo_q  <= {quo_q[QW-2:0], s_bit};
          rad_q  <= {rad_q[RadW-3:0], 2'b00};
        end else begin
          rem_q <= rem_next;
          quo_q <= {quo_q[QW-3:0], digit};
        end
      end
      DsRound: begin
        res_q   <= rnd_res;
        flags_q <= {2'b0, rnd_of, rnd_uf, rnd_nx};
      end
      default: ;
    endcase
  end

  assign busy_o = (state_q != DsIdle);
  always_comb begin
    wb_req_o       = '0;
    wb_req_o.valid = (state_q == DsDone) && !granted_q && !kill;
    wb_req_o.pdst  = pdst_q;
    wb_req_o.fp    = pdst_fp_q;
  end

  always_comb begin
    rsp_o         = '0;
    rsp_o.valid   = (state_q == DsDone) && gnt_q[1] && !kill;
    rsp_o.data    = res_q;
    rsp_o.fflags  = flags_q;
    rsp_o.pdst    = pdst_q;
    rsp_o.pdst_fp = pdst_fp_q;
    rsp_o.rob_idx = rob_q;
    rsp_o.br_mask = brm_q & ~clear_mask;
  end

  // The subnormal flag and the packed divisor have no use: both operands are normalized.
  logic unused_spc;
  assign unused_spc = ^{spc_q, ua.is_sub, ub.is_sub, ub.mag};

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> state_q == DsIdle)
  else $error("elm_fpu_divsqrt: request while busy");
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_gnt_i |-> wb_req_o.valid)
  else $error("elm_fpu_divsqrt: grant without request");
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wb_req_o.valid && !wb_gnt_i && !kill) |=> wb_req_o.valid || kill)
  else $error("elm_fpu_divsqrt: request dropped before the grant");
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wb_req_o.valid && !wb_gnt_i && !kill) |=> $stable(
      wb_req_o.pdst
  ))
  else $error("elm_fpu_divsqrt: request payload changed before the grant");
  // The normalized quotient has its leading one in the top two bits, the root at the top.
  a_quo_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == DsRound) |-> (sqrt_q ? quo_q[QW-3] : (quo_q[QW-3:QW-4] != 2'b00)) ||
      !dbl_q)
  else $error("elm_fpu_divsqrt: result significand not normalized");
`endif

endmodule
