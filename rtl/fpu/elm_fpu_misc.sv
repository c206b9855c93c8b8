// elm_fpu_misc: three-stage add/convert/compare pipe: FADD, FSUB, FCVT.S.D, FCVT.D.S,
// FCVT.S/D.W/WU/L/LU (rounded), FCVT.W/WU/L/LU.S/D (rounded, saturating), and through
// elm_fpu_sgncmp the sign injections, FMIN/FMAX, compares, FCLASS and moves.
// M1 (request cycle): unpack and classify; special cases; the add operands in the window of
//    elm_fpu_fma (rs1 as the exact product rs1 * 1.0, rs2 shifted right into place with a
//    sticky bit); the integer source of FCVT.F.I made positive; the shift distance of
//    FCVT.I.F; the results of elm_fpu_sgncmp.
// M2: the 163-bit sum in both polarities (add; a conversion passes its magnitude through);
//    FCVT.I.F: shift right to the binary point, rounding increment.
// M3: elm_fpu_round for add and FCVT to FP; FCVT.I.F: range check, saturation, negation,
//    sign extension of a 32-bit result; result select and response register.
// Kill: as elm_fpu_fma (each stage, the request cycle and the output cycle included, on the
// registered kill of the previous cycle's resolution). tag_o: as elm_fpu_fma (FP destinations
// only).
// Latency: request in cycle t, rsp_o valid in t+3; one operation a cycle. Handshake: none.
module elm_fpu_misc
  import elm_pkg::*;
  import elm_fpu_pkg::*;
#(
    parameter type req_t = elm_fpu_req_t,
    parameter type rsp_t = elm_fpu_rsp_t
) (
    // Clock and reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // Request (M1)
    input  req_t           req_i,
    // Kill (registered in elm_fpu): the mispredicted checkpoint and the flush of the
    // previous cycle; the correct resolution of this cycle
    input  elm_br_mask_t   kill_mask_i,
    input  logic           kill_all_i,
    input  elm_br_mask_t   clear_mask_i,
    // Response (three cycles after the request) and the tag of the next cycle's response
    output rsp_t           rsp_o,
    output elm_wakeup_t    tag_o
);

  localparam int unsigned ProdW = 2 * ManW;
  localparam int unsigned WinW = 3 * ManW + 2;
  localparam int unsigned SumW = WinW + 2;
  localparam int unsigned MagW = WinW + 1;
  localparam int unsigned CTop = 2 * ManW + 2;
  localparam int unsigned ShW = 8;
  // FCVT.I.F: the significand at the top of a vector whose bit IntLsb has weight 2^0
  localparam int unsigned CvtW = ManW + 128;
  localparam int unsigned IntLsb = 117;
  localparam int unsigned CvtTopQ = 11;  // the q at which the significand needs no shift

  typedef enum logic [1:0] {
    ResSimple = 2'd0,  // elm_fpu_sgncmp
    ResRound  = 2'd1,  // add, FCVT to FP
    ResInt    = 2'd2   // FCVT to integer
  } res_sel_e;

  typedef struct packed {
    logic         valid;
    elm_preg_t    pdst;
    logic         pdst_fp;
    elm_rob_idx_t rob_idx;
    elm_br_mask_t br_mask;
  } meta_t;

  typedef struct packed {
    res_sel_e    sel;
    logic        dbl;
    logic [2:0]  rm;
    logic        sp;
    logic        sc;
    logic        eff_sub;
    logic        c_far;
    logic        zero_sign;
    fexp_t       e;
    fp_special_t spc;
    // FCVT.I.F
    logic        i_signed;
    logic        i_word;
    logic        i_nan;
    logic        i_big;      // |value| >= 2^64 or infinite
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
  // M1: unpack, specials, operand preparation
  // ---------------------------------------------------------------------------------------
  meta_t      m0;
  ctl_t       c0;
  elm_fp_op_e op;
  logic       dbl;
  logic       src_dbl;      // format of the FP source (FCVT.S.D reads a binary64)
  fp_unp_t    ua;
  fp_unp_t    ub;
  fp_unp_t    one;
  logic       is_add;
  logic       is_cvtff;
  logic       is_cvtif;
  logic       is_cvtfi;

  assign m0 = '{
          valid: req_i.valid,
          pdst: req_i.pdst,
          pdst_fp: req_i.pdst_fp,
          rob_idx: req_i.rob_idx,
          br_mask: req_i.br_mask
      };

  assign op       = req_i.op;
  assign dbl      = req_i.fp_double;
  assign is_add   = (op == FpAdd) || (op == FpSub);
  assign is_cvtff = (op == FpCvtFF);
  assign is_cvtif = (op == FpCvtIF) || (op == FpCvtIFu);
  assign is_cvtfi = (op == FpCvtFI) || (op == FpCvtFIu);
  assign src_dbl  = is_cvtff ? !dbl : dbl;
  assign ua       = fp_unpack(req_i.a, src_dbl);
  assign ub       = fp_unpack(req_i.b, dbl);

  always_comb begin
    one      = '0;
    one.mant = {1'b1, 52'b0};
    one.q    = fexp_t'(-52);
  end

  // Sign injection, min/max, compares, classify, moves
  logic [63:0] simple_res;
  logic        simple_nv;

  elm_fpu_sgncmp u_sgncmp (
      .op_i (op),
      .dbl_i(dbl),
      .a_i  (req_i.a),
      .ua_i (ua),
      .ub_i (ub),
      .res_o(simple_res),
      .nv_o (simple_nv)
  );

  // Add: rs1 * 1.0 is the product term (rs1's significand at the product's weight), rs2 the
  // addend. An unnormalized subnormal rs1 is exact here: its addend is never to its right.
  fexp_t          qp;
  fexp_t          k;
  fexp_t          rs_raw;
  logic [ShW-1:0] rs;
  logic           sp;
  logic           sc;
  logic           c_zero;

  assign qp     = ua.q - fexp_t'(ManW - 1);
  assign k      = ub.q - qp;
  assign rs_raw = fexp_t'(CTop) - k;
  assign sp     = ua.sign;
  assign sc     = ub.sign ^ (op == FpSub);
  assign c_zero = ub.is_zero;

  always_comb begin
    if (rs_raw < 0) begin
      rs = '0;
    end else if (rs_raw > fexp_t'(WinW)) begin
      rs = ShW'(WinW);
    end else begin
      rs = ShW'(rs_raw);
    end
  end

  logic [WinW+ManW-1:0] align_full;
  assign align_full = {(c_zero ? '0 : ub.mant), {WinW{1'b0}}} >> rs;

  // FCVT.F.I: integer source and its magnitude
  logic        i_signed_src;
  logic [63:0] isrc;
  logic        isrc_neg;
  logic [63:0] isrc_mag;

  assign i_signed_src = (op == FpCvtIF);
  always_comb begin
    if (req_i.word) begin
      isrc = i_signed_src ? {{32{req_i.a[31]}}, req_i.a[31:0]} : {32'b0, req_i.a[31:0]};
    end else begin
      isrc = req_i.a;
    end
  end
  assign isrc_neg = i_signed_src && isrc[63];
  assign isrc_mag = isrc_neg ? (~isrc + 64'd1) : isrc;

  // FCVT.I.F: right shift that puts the binary point at bit IntLsb
  fexp_t          cs_raw;
  logic [ShW-1:0] cs;

  assign cs_raw = fexp_t'(CvtTopQ) - ua.q;
  always_comb begin
    if (cs_raw < 0) begin
      cs = '0;
    end else if (cs_raw > fexp_t'(128)) begin
      cs = ShW'(128);
    end else begin
      cs = ShW'(cs_raw);
    end
  end

  // Operands of the M2 sum: x + y or x - y
  logic [ProdW-1:0] x0;
  logic [WinW-1:0]  y0;
  logic             stk0;

  always_comb begin
    c0          = '0;
    c0.dbl      = dbl;
    c0.rm       = req_i.rm;
    c0.i_signed = (op == FpCvtFI);
    c0.i_word   = req_i.word;
    c0.i_nan    = ua.is_nan;
    c0.i_big    = ua.is_inf || (cs_raw < 0);
    x0          = '0;
    y0          = '0;
    stk0        = 1'b0;
    if (is_add) begin
      c0.sel       = ResRound;
      c0.sp        = sp;
      c0.sc        = sc;
      c0.eff_sub   = !c_zero && (sp != sc);
      c0.c_far     = !c_zero && (rs_raw < 0);
      c0.e         = c0.c_far ? (ub.q - fexp_t'(CTop)) : qp;
      c0.zero_sign = (sp == sc) ? sp : (req_i.rm == RmRdn);
      c0.spc       = fp_fma_special(ua, one, ub, 1'b1, sp, sc, dbl);
      x0           = ProdW'({ua.mant, {(ManW - 1) {1'b0}}});
      y0           = align_full[WinW+ManW-1:ManW];
      stk0         = (align_full[ManW-1:0] != '0);
    end else if (is_cvtif) begin
      c0.sel       = ResRound;
      c0.sp        = isrc_neg;
      c0.zero_sign = 1'b0;
      x0           = ProdW'(isrc_mag);
    end else if (is_cvtff) begin
      c0.sel       = ResRound;
      c0.sp        = ua.sign;
      c0.zero_sign = ua.sign;
      c0.e         = ua.q;
      x0           = ProdW'(ua.mant);
      c0.spc.hit   = ua.is_nan || ua.is_inf;
      c0.spc.nv    = ua.is_snan;
      c0.spc.value = ua.is_nan ? canon_nan(dbl) : fp_inf(dbl, ua.sign);
    end else if (is_cvtfi) begin
      c0.sel = ResInt;
      c0.sp  = ua.sign;
    end else begin
      c0.sel       = ResSimple;
      c0.spc.nv    = simple_nv;
      c0.spc.value = simple_res;
    end
  end

  // M1 -> M2 registers
  meta_t            m1_q;
  ctl_t             c1_q;
  logic [ProdW-1:0] x1_q;
  logic [WinW-1:0]  y1_q;
  logic             stk1_q;
  logic [ManW-1:0]  cm1_q;      // FCVT.I.F significand
  logic [ShW-1:0]   cs1_q;

  // ---------------------------------------------------------------------------------------
  // M2: sum in both polarities; FCVT.I.F shift and increment
  // ---------------------------------------------------------------------------------------
  logic [SumW-1:0] sx;
  logic [SumW-1:0] sy;
  logic            stk2;
  logic [SumW-1:0] pos;
  logic [SumW-1:0] neg;
  logic            is_neg;
  logic [MagW-1:0] mag2;
  logic            sign2;

  assign sx     = c1_q.c_far ? '0 : SumW'(x1_q);
  assign sy     = SumW'(y1_q);
  assign stk2   = c1_q.c_far || stk1_q;
  assign pos    = c1_q.eff_sub ? (sx + ~sy + SumW'(!stk2)) : (sx + sy);
  assign neg    = sy + ~sx + SumW'(!c1_q.c_far);
  assign is_neg = c1_q.eff_sub && pos[SumW-1];
  assign mag2   = is_neg ? neg[MagW-1:0] : pos[MagW-1:0];
  assign sign2  = is_neg ? c1_q.sc : c1_q.sp;

  logic unused_sum_top;
  assign unused_sum_top = ^{pos[SumW-2], neg[SumW-1:SumW-2]};

  logic [CvtW-1:0] cvt_sh;
  logic [63:0]     cvt_int;
  logic            cvt_r;
  logic            cvt_st;
  logic            cvt_inc;
  logic [64:0]     cvt_mag;

  assign cvt_sh  = {cm1_q, 128'b0} >> cs1_q;
  assign cvt_int = cvt_sh[CvtW-1:IntLsb];
  assign cvt_r   = cvt_sh[IntLsb-1];
  assign cvt_st  = (cvt_sh[IntLsb-2:0] != '0);
  assign cvt_inc = fp_round_inc(c1_q.rm, c1_q.sp, cvt_int[0], cvt_r, cvt_st);
  assign cvt_mag = {1'b0, cvt_int} + 65'(cvt_inc);

  // M2 -> M3 registers
  meta_t           m2_q;
  ctl_t            c2_q;
  logic [MagW-1:0] mag2_q;
  logic            sign2_q;
  logic            stk2_q;
  logic [64:0]     cmag2_q;
  logic            cnx2_q;

  // ---------------------------------------------------------------------------------------
  // M3: rounding; FCVT.I.F range, saturation and sign; result select
  // ---------------------------------------------------------------------------------------
  logic [63:0] rnd_res;
  logic        rnd_of;
  logic        rnd_uf;
  logic        rnd_nx;

  elm_fpu_round #(
      .Width(MagW)
  ) u_round (
      .dbl_i      (c2_q.dbl),
      .rm_i       (c2_q.rm),
      .sign_i     (sign2_q),
      .mag_i      (mag2_q),
      .exp_i      (c2_q.e),
      .sticky_i   (stk2_q),
      .zero_sign_i(c2_q.zero_sign),
      .res_o      (rnd_res),
      .of_o       (rnd_of),
      .uf_o       (rnd_uf),
      .nx_o       (rnd_nx)
  );

  // Range of the rounded magnitude: positive limit 2^(n-1) - 1 or 2^n - 1, negative limit
  // 2^(n-1) or 0, for n = 32 or 64.
  logic        i_neg;
  logic        i_ovf;
  logic [63:0] i_val;
  logic [63:0] i_sat;
  logic [63:0] i_res;
  logic        i_nv;

  assign i_neg = c2_q.sp && !c2_q.i_nan;

  always_comb begin
    unique case ({
      c2_q.i_word, c2_q.i_signed
    })
      2'b01: begin  // L
        i_ovf = i_neg ? (cmag2_q[64] || (cmag2_q[63] && (cmag2_q[62:0] != '0)))
                      : (cmag2_q[64:63] != '0);
      end
      2'b00: begin  // LU
        i_ovf = i_neg ? (cmag2_q != '0) : cmag2_q[64];
      end
      2'b11: begin  // W
        i_ovf = i_neg ? ((cmag2_q[64:32] != '0) || (cmag2_q[31] && (cmag2_q[30:0] != '0)))
                      : (cmag2_q[64:31] != '0);
      end
      default: begin  // WU
        i_ovf = i_neg ? (cmag2_q != '0) : (cmag2_q[64:32] != '0);
      end
    endcase
  end

  always_comb begin
    unique case ({
      c2_q.i_word, c2_q.i_signed
    })
      2'b01:   i_sat = i_neg ? {1'b1, 63'b0} : {1'b0, {63{1'b1}}};
      2'b00:   i_sat = i_neg ? '0 : '1;
      2'b11:   i_sat = i_neg ? {{33{1'b1}}, 31'b0} : {33'b0, {31{1'b1}}};
      default: i_sat = i_neg ? '0 : '1;
    endcase
  end

  assign i_nv  = c2_q.i_nan || c2_q.i_big || i_ovf;
  assign i_val = c2_q.sp ? (~cmag2_q[63:0] + 64'd1) : cmag2_q[63:0];
  always_comb begin
    if (i_nv) begin
      i_res = i_sat;
    end else if (c2_q.i_word) begin
      i_res = {{32{i_val[31]}}, i_val[31:0]};
    end else begin
      i_res = i_val;
    end
  end

  logic [63:0] res3;
  logic [4:0]  flags3;

  always_comb begin
    unique case (c2_q.sel)
      ResRound: begin
        if (c2_q.spc.hit) begin
          res3   = c2_q.spc.value;
          flags3 = {c2_q.spc.nv, 4'b0};
        end else begin
          res3   = rnd_res;
          flags3 = {1'b0, 1'b0, rnd_of, rnd_uf, rnd_nx};
        end
      end
      ResInt: begin
        res3   = i_res;
        flags3 = {i_nv, 3'b0, !i_nv && cnx2_q};
      end
      default: begin
        res3   = c2_q.spc.value;
        flags3 = {c2_q.spc.nv, 4'b0};
      end
    endcase
  end

  // M3 -> response registers
  meta_t       m3_q;
  logic [63:0] res3_q;
  logic [4:0]  flags3_q;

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
    end else begin
      m1_q <= m0_n;
      m2_q <= m1_n;
      m3_q <= m2_n;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m0_n.valid) begin
      c1_q   <= c0;
      x1_q   <= x0;
      y1_q   <= y0;
      stk1_q <= stk0;
      cm1_q  <= ua.mant;
      cs1_q  <= cs;
    end
    if (m1_n.valid) begin
      c2_q    <= c1_q;
      mag2_q  <= mag2;
      sign2_q <= sign2;
      stk2_q  <= stk2;
      cmag2_q <= cvt_mag;
      cnx2_q  <= cvt_r || cvt_st;
    end
    if (m2_n.valid) begin
      res3_q   <= res3;
      flags3_q <= flags3;
    end
  end

  always_comb begin
    rsp_o         = '0;
    rsp_o.valid   = m3_n.valid;
    rsp_o.data    = res3_q;
    rsp_o.fflags  = flags3_q;
    rsp_o.pdst    = m3_n.pdst;
    rsp_o.pdst_fp = m3_n.pdst_fp;
    rsp_o.rob_idx = m3_n.rob_idx;
    rsp_o.br_mask = m3_n.br_mask;
  end

  assign tag_o = '{valid: m2_n.valid && m2_n.pdst_fp, pdst: m2_n.pdst, fp: 1'b1};

  logic unused_ctl;
  assign unused_ctl = ^{req_i.c, c2_q.sc, c2_q.eff_sub, c2_q.c_far};

`ifndef SYNTHESIS
  a_rsp_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_o.valid |-> (m3_q.valid && ((m3_q.br_mask & kill_mask) == '0) && !kill_all_i))
  else $error("elm_fpu_misc: killed response delivered");
  a_int_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m2_n.valid && (c2_q.sel == ResInt)) |=> (flags3_q[3:1] == '0))
  else $error("elm_fpu_misc: conversion to integer with DZ, OF or UF");
`endif

endmodule
