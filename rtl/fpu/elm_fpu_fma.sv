// elm_fpu_fma: four-stage fused multiply-add pipe for FMADD, FMSUB, FNMSUB, FNMADD, FMUL, FADD
// and FSUB in binary32 and binary64, with one rounding (singles run in the binary64
// significand layout and are rounded to binary32 at the end).
// F1 (request cycle): unpack and classify, special cases, normalization of subnormal factors
//    (leading-zero count and shift), 53 AND partial-product rows, seven levels of 3:2 counters
//    down to four rows; product exponent and the addend's alignment distance.
// F2: two more counter levels to a sum and a carry row and one 106-bit carry-propagate add
//    (the exact product); in parallel the addend is shifted right into the 161-bit window
//    (its top at bit 160, two bits above the product) with a sticky bit for bits shifted out.
// F3: the 163-bit sum P + C or P - C in both polarities (two adders side by side, the
//    negative one selected by the sign of the other), so the magnitude is ready without a
//    second pass; a far larger addend keeps the product as a sticky bit only.
// F4: elm_fpu_round (leading-zero count, normalizing or denormalizing shift, increment,
//    overflow and underflow), special-result select, response register.
// Kill: each stage drops its uop on kill_all_i or a mispredict of a bit in its branch mask; a
// correct resolution clears the bit. The response valid is also masked in the output cycle.
// Latency: request in cycle t, rsp_o valid in t+4; one operation a cycle. Handshake: none.
module elm_fpu_fma
  import elm_pkg::*;
  import elm_fpu_pkg::*;
#(
    parameter type req_t = elm_fpu_req_t,
    parameter type rsp_t = elm_fpu_rsp_t
) (
    // Clock and reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // Request (F1)
    input  req_t           req_i,
    // Kill (registered in elm_fpu): the mispredicted checkpoint and the flush of the
    // previous cycle; the correct resolution of this cycle
    input  elm_br_mask_t   kill_mask_i,
    input  logic           kill_all_i,
    input  elm_br_mask_t   clear_mask_i,
    // Response (four cycles after the request) and the tag of the next cycle's response
    output rsp_t           rsp_o,
    output elm_wakeup_t    tag_o
);

  localparam int unsigned ProdW = 2 * ManW;  // 106-bit exact product
  localparam int unsigned WinW = 3 * ManW + 2;  // 161-bit alignment window
  localparam int unsigned SumW = WinW + 2;  // with carry and sign
  localparam int unsigned MagW = WinW + 1;
  localparam int unsigned CTop = 2 * ManW + 2;  // window bit of the addend LSB before the shift
  localparam int unsigned ShW = 8;
  localparam int unsigned RedRows = 4;  // rows left after F1

  typedef struct packed {
    logic         valid;
    elm_preg_t    pdst;
    logic         pdst_fp;
    elm_rob_idx_t rob_idx;
    elm_br_mask_t br_mask;
  } meta_t;

  // Control carried down the pipe
  typedef struct packed {
    logic        dbl;
    logic [2:0]  rm;
    logic        sp;         // effective product sign
    logic        sc;         // effective addend sign
    logic        eff_sub;
    logic        c_far;        // addend far above the product: product as sticky only
    logic        zero_sign;
    fexp_t       e;          // weight of window bit 0
    fp_special_t spc;
  } ctl_t;

  // ---------------------------------------------------------------------------------------
  // Kill
  // ---------------------------------------------------------------------------------------
  elm_br_mask_t kill_mask;
  elm_br_mask_t clear_mask;

  assign kill_mask = kill_mask_i;
  assign clear_mask = clear_mask_i;


  function automatic meta_t meta_next(meta_t m, elm_br_mask_t km, elm_br_mask_t cm, logic fl);
    meta_t n;
    n = m;
    n.valid = m.valid && !fl && ((m.br_mask & km) == '0);
    n.br_mask = m.br_mask & ~cm;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // F1: unpack, specials, normalization, partial products, first counter levels
  // ---------------------------------------------------------------------------------------
  meta_t   m0;
  ctl_t    c0;
  fp_unp_t ua;
  fp_unp_t ub_op;
  fp_unp_t uc_op;
  fp_unp_t ub;                // multiplier operand (1.0 for FADD/FSUB)
  fp_unp_t uc;                // addend operand (rs2 for FADD/FSUB)
  fp_unp_t one;
  logic    is_add;
  logic    is_mul;
  logic    neg_p;
  logic    neg_c;
  logic    c_zero;

  assign m0 = '{
          valid: req_i.valid,
          pdst: req_i.pdst,
          pdst_fp: req_i.pdst_fp,
          rob_idx: req_i.rob_idx,
          br_mask: req_i.br_mask
      };

  always_comb begin
    one      = '0;
    one.mant = {1'b1, 52'b0};
    one.q    = fexp_t'(-52);
    one.mag  = {1'b0, 11'h3ff, 51'b0};
  end

  assign ua     = fp_unpack(req_i.a, req_i.fp_double);
  assign ub_op  = fp_unpack(req_i.b, req_i.fp_double);
  assign uc_op  = fp_unpack(req_i.c, req_i.fp_double);
  assign is_add = (req_i.op == FpAdd) || (req_i.op == FpSub);
  assign is_mul = (req_i.op == FpMul);
  assign ub     = is_add ? one : ub_op;
  assign uc     = is_add ? ub_op : uc_op;
  assign neg_p  = (req_i.op == FpNmsub) || (req_i.op == FpNmadd);
  assign neg_c  = (req_i.op == FpMsub) || (req_i.op == FpNmadd) || (req_i.op == FpSub);
  assign c_zero = is_mul || uc.is_zero;

  // Normalized factors: a subnormal's leading zeros move into its exponent.
  logic [ManW-1:0] na;
  logic [ManW-1:0] nb;
  logic [5:0]      lza;
  logic [5:0]      lzb;
  logic            unused_za;
  logic            unused_zb;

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

  assign na = ua.mant << lza;
  assign nb = ub.mant << lzb;

  // Partial products and the first counter levels
  logic [ManW-1:0][ProdW-1:0]    pp;
  logic [RedRows-1:0][ProdW-1:0] red1;

  always_comb begin
    for (int unsigned j = 0; j < ManW; j++) begin
      pp[j] = nb[j] ? (ProdW'(na) << j) : '0;
    end
  end

  elm_fpu_csa #(
      .Width (ProdW),
      .NumIn (ManW),
      .NumOut(RedRows)
  ) u_csa1 (
      .rows_i(pp),
      .rows_o(red1)
  );

  // Exponents and alignment: k = weight distance of the addend LSB above the product LSB.
  fexp_t          qp;
  fexp_t          k;
  fexp_t          rs_raw;
  logic [ShW-1:0] rs;
  logic           sp;
  logic           sc;

  assign qp     = ua.q - fexp_t'(lza) + ub.q - fexp_t'(lzb);
  assign k      = uc.q - qp;
  assign rs_raw = fexp_t'(CTop) - k;
  assign sp     = ua.sign ^ ub.sign ^ neg_p;
  assign sc     = is_mul ? sp : (uc.sign ^ neg_c);

  always_comb begin
    if (rs_raw < 0) begin
      rs = '0;
    end else if (rs_raw > fexp_t'(WinW)) begin
      rs = ShW'(WinW);
    end else begin
      rs = ShW'(rs_raw);
    end
  end

  always_comb begin
    c0.dbl     = req_i.fp_double;
    c0.rm      = req_i.rm;
    c0.sp      = sp;
    c0.sc      = sc;
    c0.eff_sub = !c_zero && (sp != sc);
    c0.c_far     = !c_zero && (rs_raw < 0);
    c0.e       = c0.c_far ? (uc.q - fexp_t'(CTop)) : qp;
    if (is_mul || (sp == sc)) begin
      c0.zero_sign = sp;
    end else begin
      c0.zero_sign = (req_i.rm == RmRdn);
    end
    c0.spc = fp_fma_special(ua, ub, uc, !is_mul, sp, sc, req_i.fp_double);
  end

  // F1 -> F2 registers
  meta_t                         m1_q;
  ctl_t                          c1_q;
  logic [RedRows-1:0][ProdW-1:0] red1_q;
  logic [ManW-1:0]               mc1_q;
  logic [ShW-1:0]                rs1_q;

  // ---------------------------------------------------------------------------------------
  // F2: product to two rows and one carry-propagate add; addend alignment
  // ---------------------------------------------------------------------------------------
  logic [1:0][ProdW-1:0]       red2;
  logic [ProdW-1:0]            prod;
  logic [WinW+ManW-1:0]        align_full;
  logic [WinW-1:0]             c_al;
  logic                        c_stk;

  elm_fpu_csa #(
      .Width (ProdW),
      .NumIn (RedRows),
      .NumOut(2)
  ) u_csa2 (
      .rows_i(red1_q),
      .rows_o(red2)
  );

  assign prod       = red2[0] + red2[1];
  assign align_full = {mc1_q, {(WinW + ManW - ManW) {1'b0}}} >> rs1_q;
  assign c_al       = align_full[WinW+ManW-1:ManW];
  assign c_stk      = (align_full[ManW-1:0] != '0);

  // F2 -> F3 registers
  meta_t            m2_q;
  ctl_t             c2_q;
  logic [ProdW-1:0] prod2_q;
  logic [WinW-1:0]  cal2_q;
  logic             cstk2_q;

  // ---------------------------------------------------------------------------------------
  // F3: sum in both polarities
  // ---------------------------------------------------------------------------------------
  // With a sticky addend the subtraction is done one LSB further (no +1), so the magnitude is
  // the floor of the exact value and the sticky bit stands for the positive remainder. With a
  // far addend the product is the sticky part, and the negative magnitude is C - 1.
  logic [SumW-1:0] sx;
  logic [SumW-1:0] sy;
  logic            stk3;
  logic [SumW-1:0] pos;
  logic [SumW-1:0] neg;
  logic            is_neg;
  logic [MagW-1:0] mag3;
  logic            sign3;

  assign sx     = c2_q.c_far ? '0 : SumW'(prod2_q);
  assign sy     = SumW'(cal2_q);
  assign stk3   = c2_q.c_far || cstk2_q;
  assign pos    = c2_q.eff_sub ? (sx + ~sy + SumW'(!stk3)) : (sx + sy);
  assign neg    = sy + ~sx + SumW'(!c2_q.c_far);
  assign is_neg = c2_q.eff_sub && pos[SumW-1];
  assign mag3   = is_neg ? neg[MagW-1:0] : pos[MagW-1:0];
  assign sign3  = is_neg ? c2_q.sc : c2_q.sp;

  // The selected magnitude is below 2^162: the top bit of either sum is its sign.
  logic unused_sum_top;
  assign unused_sum_top = ^{pos[SumW-2], neg[SumW-1:SumW-2]};

  // F3 -> F4 registers
  meta_t           m3_q;
  ctl_t            c3_q;
  logic [MagW-1:0] mag3_q;
  logic            sign3_q;
  logic            stk3_q;

  // The integer-width flag has no use in this pipe; F4 uses only the rounding controls.
  logic unused_ctl;
  assign unused_ctl = ^{req_i.word, c3_q.sp, c3_q.sc, c3_q.eff_sub, c3_q.c_far};

  // ---------------------------------------------------------------------------------------
  // F4: normalize and round, special results
  // ---------------------------------------------------------------------------------------
  logic [63:0] rnd_res;
  logic        rnd_of;
  logic        rnd_uf;
  logic        rnd_nx;
  logic [63:0] res4;
  logic [4:0]  flags4;

  elm_fpu_round #(
      .Width(MagW)
  ) u_round (
      .dbl_i      (c3_q.dbl),
      .rm_i       (c3_q.rm),
      .sign_i     (sign3_q),
      .mag_i      (mag3_q),
      .exp_i      (c3_q.e),
      .sticky_i   (stk3_q),
      .zero_sign_i(c3_q.zero_sign),
      .res_o      (rnd_res),
      .of_o       (rnd_of),
      .uf_o       (rnd_uf),
      .nx_o       (rnd_nx)
  );

  always_comb begin
    if (c3_q.spc.hit) begin
      res4   = c3_q.spc.value;
      flags4 = {c3_q.spc.nv, 4'b0};
    end else begin
      res4   = rnd_res;
      flags4 = {c3_q.spc.nv, 1'b0, rnd_of, rnd_uf, rnd_nx};
    end
  end

  // F4 -> response registers
  meta_t       m4_q;
  logic [63:0] res4_q;
  logic [4:0]  flags4_q;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  meta_t m0_n;
  meta_t m1_n;
  meta_t m2_n;
  meta_t m3_n;

  assign m0_n = meta_next(m0, kill_mask, clear_mask, kill_all_i);
  assign m1_n = meta_next(m1_q, kill_mask, clear_mask, kill_all_i);
  assign m2_n = meta_next(m2_q, kill_mask, clear_mask, kill_all_i);
  assign m3_n = meta_next(m3_q, kill_mask, clear_mask, kill_all_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_q <= '0;
      m2_q <= '0;
      m3_q <= '0;
      m4_q <= '0;
    end else begin
      m1_q <= m0_n;
      m2_q <= m1_n;
      m3_q <= m2_n;
      m4_q <= m3_n;
    end
  end

  // Datapath registers load only with a live uop.
  always_ff @(posedge clk_i) begin
    if (m0_n.valid) begin
      c1_q   <= c0;
      red1_q <= red1;
      mc1_q  <= c_zero ? '0 : uc.mant;
      rs1_q  <= rs;
    end
    if (m1_n.valid) begin
      c2_q    <= c1_q;
      prod2_q <= prod;
      cal2_q  <= c_al;
      cstk2_q <= c_stk;
    end
    if (m2_n.valid) begin
      c3_q    <= c2_q;
      mag3_q  <= mag3;
      sign3_q <= sign3;
      stk3_q  <= stk3;
    end
    if (m3_n.valid) begin
      res4_q   <= res4;
      flags4_q <= flags4;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response: the output cycle is killed like the stages
  // ---------------------------------------------------------------------------------------
  meta_t m4_n;
  assign m4_n = meta_next(m4_q, kill_mask, clear_mask, kill_all_i);

  always_comb begin
    rsp_o         = '0;
    rsp_o.valid   = m4_n.valid;
    rsp_o.data    = res4_q;
    rsp_o.fflags  = flags4_q;
    rsp_o.pdst    = m4_n.pdst;
    rsp_o.pdst_fp = m4_n.pdst_fp;
    rsp_o.rob_idx = m4_n.rob_idx;
    rsp_o.br_mask = m4_n.br_mask;
  end

  assign tag_o = '{valid: m3_n.valid && m3_n.pdst_fp, pdst: m3_n.pdst, fp: 1'b1};

`ifndef SYNTHESIS
  // The product of two normalized significands has its leading one at bit 104 or 105.
  a_prod_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m2_q.valid && !c2_q.spc.hit && !c2_q.c_far && (prod2_q != '0)) |->
      (prod2_q[ProdW-1:ProdW-2] != 2'b00))
  else $error("elm_fpu_fma: product not normalized");
  a_rsp_meta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_o.valid |-> (m4_q.valid && ((m4_q.br_mask & kill_mask) == '0) && !kill_all_i))
  else $error("elm_fpu_fma: killed response delivered");
  a_fflags_special :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m3_n.valid && c3_q.spc.hit) |=> (flags4_q[3:0] == '0))
  else $error("elm_fpu_fma: special result with rounding flags");
`endif

endmodule
