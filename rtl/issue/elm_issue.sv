// elm_issue: integer and memory issue queues with wakeup, select and load-speculation replay.
// I0: each port selects its oldest ready entry (elm_int_iq: ports P0..NumAlu-1; elm_mem_iq:
// NumAddrPipes address pipes and one store-data port); the selected uops are registered into
// the I1 packets to elm_exu. Wakeups: an ALU-class uop wakes its destination in its select
// cycle (back-to-back issue), a multiply two cycles after select (three-stage multiplier), a
// divide when its write slot is granted (div_wb_gnt_o, three cycles before its write-back),
// a load in M0 from the LSU (ld_wakeup_i). Load wakeups are speculative: every value carries a
// mask of (address pipe, age) bits; the LSU cancel of M2 is registered (ldc_q, for loads of
// either class: a pipe has one load per cycle, so the bit names it) and resolves the bits of
// age three; FP store data takes the FP wakeups with their masks (an FP load's is speculative).
// Cancelled uops are dropped by elm_exu before E1 and return to waiting here; cancel_o
// withdraws the load's wakeup (in its resolve cycle) and each port's speculative wakeup two
// cycles after it was sent; rename's dispatch reads registered busy bits, so the withdrawals
// are registered and applied to the sources allocated in their cycle one cycle later (late
// cancel). Port P0 alone takes branches and CSR
// uops; the last port takes multiplies and divides and keeps its write slot free for them.
// Latency: ALU->ALU 1 cycle select to select, mul->ALU 3, load (M0 wakeup)->consumer select
// 1 (3 from the load's select). Handshake: dispatch obeys int_free_o and mem_free_o.
module elm_issue
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg   = ElmCfgApplication,
    parameter int unsigned NumWb = elm_int_wb_ports(Cfg),
    localparam int unsigned SpecW = LdShadow * Cfg.NumAddrPipes  // load-speculation mask width
) (
    // Clock and reset
    input  logic                                   clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Dispatch (D2)
    input  elm_uop_t       [Cfg.DecodeWidth-1:0]   dis_uop_i,
    input  logic           [Cfg.DecodeWidth-1:0]   dis_int_valid_i,
    input  logic           [Cfg.DecodeWidth-1:0]   dis_mem_valid_i,
    output logic           [IqCntW-1:0]            int_free_o,
    output logic           [IqCntW-1:0]            mem_free_o,
    // Load wakeups (M0) and cancels (M2) from the LSU; address pipes it reserves
    input  elm_wakeup_t    [Cfg.NumAddrPipes-1:0]  ld_wakeup_i,
    input  elm_wakeup_t    [Cfg.NumAddrPipes-1:0]  ld_cancel_i,
    input  logic           [Cfg.NumAddrPipes-1:0]  mem_block_i,
    // Store-set prediction of the previous cycle's dispatch slots (memory queue wait)
    input  elm_ssp_iq_pred_t [Cfg.DecodeWidth-1:0] ssp_pred_i,
    // FP wakeups and their load-speculation masks (next-cycle form) for FP store data
    input  elm_wakeup_t    [elm_fp_wb_ports(Cfg)-1:0] fp_wakeup_i,
    input  logic           [elm_fp_wb_ports(Cfg)-1:0][SpecW-1:0] fp_wk_spec_i,
    // All integer wakeups and cancels of this cycle, for the rename busy table
    output elm_wakeup_t    [NumWb-1:0]             wakeup_o,
    output elm_wakeup_t    [NumWb-1:0]             cancel_o,
    // ROB head: serializing uops issue only when they are the oldest
    input  elm_rob_idx_t                           rob_head_i,
    // Branch resolution and commit flush
    input  elm_br_update_t                         br_update_i,
    input  elm_flush_t                             flush_i,
    // Issue packets to elm_exu (I1, registered): integer ports
    output logic           [Cfg.NumAlu-1:0]        iss_int_valid_o,
    output elm_uop_t       [Cfg.NumAlu-1:0]        iss_int_uop_o,
    output logic           [Cfg.NumAlu-1:0][SpecW-1:0] iss_int_spec_o,
    // Issue packets to elm_exu (I1, registered): address pipes
    output logic           [Cfg.NumAddrPipes-1:0]  iss_mem_valid_o,
    output elm_uop_t       [Cfg.NumAddrPipes-1:0]  iss_mem_uop_o,
    output logic           [Cfg.NumAddrPipes-1:0][SpecW-1:0] iss_mem_spec_o,
    // Issue packet to elm_exu (I1, registered): store data
    output logic                                   iss_std_valid_o,
    output elm_uop_t                               iss_std_uop_o,
    output logic           [SpecW-1:0]             iss_std_spec_o,
    // Divider write slot: request (result ready, pdst) and grant (write-back 3 cycles later)
    input  elm_wakeup_t                            div_wb_req_i,
    input  logic                                   div_busy_i,
    output logic                                   div_wb_gnt_o
);

  localparam int unsigned P = Cfg.NumAlu;
  localparam int unsigned A = Cfg.NumAddrPipes;
  localparam int unsigned MdPort = P - 1;
  localparam int unsigned NumRc = P + 2 * A;
  localparam int unsigned NumFpWk = elm_fp_wb_ports(Cfg);
  localparam int unsigned NumFpRc = 2 * A;  // FP load wakeups of the last two cycles

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_issue: configuration does not fit the shared struct widths");
  end
  if (NumWb != P + A) begin : gen_chk_numwb
    $fatal(1, "elm_issue: NumWb must be NumAlu + NumAddrPipes");
  end

  // Load-speculation mask helpers of elm_pkg at this module's mask width
  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    return SpecW'(elm_spec_age(elm_spec_t'(m)));
  endfunction

  function automatic logic has_dst(input elm_rtype_e rd_type, input elm_preg_t pdst);
    return (rd_type == RtInt) && (pdst != '0);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Branch kill and flush of uops in flight
  // ---------------------------------------------------------------------------------------
  logic         br_kill;
  logic         br_clear;
  elm_br_mask_t br_clear_mask;

  assign br_kill = br_update_i.valid && br_update_i.mispredict;
  assign br_clear = br_update_i.valid && !br_update_i.mispredict;
  assign br_clear_mask = br_clear ? (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;

  function automatic logic killed(input elm_br_mask_t m, input logic kill, input elm_ckpt_t c,
                                  input logic flush);
    return flush || (kill && m[c]);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Load wakeups and registered cancels
  // ---------------------------------------------------------------------------------------
  logic      [A-1:0] ldwk_valid;
  logic      [A-1:0] ldwk_fp;      // FP load wakeups (their values go to the FP side)
  logic      [A-1:0] ldc_q;        // cancel of either class
  logic      [A-1:0] ldc_int_q;    // cancel of an integer load (busy-table withdrawal)
  logic      [A-1:0] ldc_fp_q;     // cancel of an FP load (FP busy-table withdrawal)
  elm_preg_t [A-1:0] ldc_pdst_q;
  logic      [A-1:0] ldf1_valid_q;  // FP load wakeups of the last cycle
  elm_preg_t [A-1:0] ldf1_pdst_q;
  logic      [A-1:0] ldf2_valid_q;  // FP load wakeups of two cycles ago
  elm_preg_t [A-1:0] ldf2_pdst_q;
  logic      [A-1:0] ld1_valid_q;  // load wakeups of the last cycle
  elm_preg_t [A-1:0] ld1_pdst_q;
  logic      [A-1:0] ld2_valid_q;  // load wakeups of two cycles ago
  elm_preg_t [A-1:0] ld2_pdst_q;

  always_comb begin
    for (int unsigned p = 0; p < A; p++) begin
      ldwk_valid[p] = ld_wakeup_i[p].valid && !ld_wakeup_i[p].fp && (ld_wakeup_i[p].pdst != '0);
      ldwk_fp[p]    = ld_wakeup_i[p].valid && ld_wakeup_i[p].fp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldc_q       <= '0;
      ldc_int_q   <= '0;
      ldc_fp_q    <= '0;
      ldc_pdst_q  <= '0;
      ldf1_valid_q <= '0;
      ldf1_pdst_q  <= '0;
      ldf2_valid_q <= '0;
      ldf2_pdst_q  <= '0;
      ld1_valid_q <= '0;
      ld1_pdst_q  <= '0;
      ld2_valid_q <= '0;
      ld2_pdst_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < A; p++) begin
        ldc_q[p]      <= ld_cancel_i[p].valid;
        ldc_int_q[p]  <= ld_cancel_i[p].valid && !ld_cancel_i[p].fp;
        ldc_fp_q[p]   <= ld_cancel_i[p].valid && ld_cancel_i[p].fp;
        ldc_pdst_q[p] <= ld_cancel_i[p].pdst;
      end
      ld1_valid_q <= ldwk_valid;
      ld2_valid_q <= ld1_valid_q;
      for (int unsigned p = 0; p < A; p++) begin
        ld1_pdst_q[p] <= ld_wakeup_i[p].pdst;
      end
      ld2_pdst_q <= ld1_pdst_q;
      ldf1_valid_q <= ldwk_fp;
      ldf2_valid_q <= ldf1_valid_q;
      for (int unsigned p = 0; p < A; p++) begin
        ldf1_pdst_q[p] <= ld_wakeup_i[p].pdst;
      end
      ldf2_pdst_q <= ldf1_pdst_q;
    end
  end

  // elm_pkg's elm_spec_hit at this module's mask width
  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------------------
  logic      [NumWb-1:0]            wk_valid;
  elm_preg_t [NumWb-1:0]            wk_pdst;
  logic      [NumWb-1:0][SpecW-1:0] wk_spec;   // consumer mask for the next cycle
  logic      [NumRc-1:0]            rc_valid;
  elm_preg_t [NumRc-1:0]            rc_pdst;
  logic      [NumRc-1:0][SpecW-1:0] rc_spec;
  logic      [NumRc-1:0]            rc_dead;
  // Withdrawals of the previous cycle (late cancel of the sources allocated in that cycle)
  logic      [NumWb-1:0]            lc_valid_q;
  elm_preg_t [NumWb-1:0]            lc_pdst_q;
  logic      [A-1:0]                fp_lc_valid_q;
  elm_preg_t [A-1:0]                fp_lc_pdst_q;

  logic     [P-1:0]            allow_1c;
  logic     [P-1:0]            allow_mul;
  logic     [P-1:0]            allow_div;
  logic     [P-1:0]            int_sel_valid;
  elm_uop_t [P-1:0]            int_sel_uop;
  logic     [P-1:0][SpecW-1:0] int_sel_spec;
  logic     [P-1:0]            int_sel_mul;
  logic     [P-1:0]            int_sel_div;
  logic     [A-1:0]            mem_sel_valid;
  elm_uop_t [A-1:0]            mem_sel_uop;
  logic     [A-1:0][SpecW-1:0] mem_sel_spec;
  logic                        std_sel_valid;
  elm_uop_t                    std_sel_uop;
  logic     [SpecW-1:0]        std_sel_spec;

  elm_int_iq #(
      .Cfg     (Cfg),
      .NumWb   (NumWb),
      .NumRc   (NumRc)
  ) u_int_iq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dis_uop_i  (dis_uop_i),
      .dis_valid_i(dis_int_valid_i),
      .free_o     (int_free_o),
      .wk_valid_i (wk_valid),
      .wk_pdst_i  (wk_pdst),
      .wk_spec_i  (wk_spec),
      .rc_valid_i (rc_valid),
      .rc_pdst_i  (rc_pdst),
      .rc_spec_i  (rc_spec),
      .rc_dead_i  (rc_dead),
      .ldc_i      (ldc_q),
      .lc_valid_i (lc_valid_q),
      .lc_pdst_i  (lc_pdst_q),
      .rob_head_i (rob_head_i),
      .allow_1c_i (allow_1c),
      .allow_mul_i(allow_mul),
      .allow_div_i(allow_div),
      .br_update_i(br_update_i),
      .flush_i    (flush_i),
      .sel_valid_o(int_sel_valid),
      .sel_uop_o  (int_sel_uop),
      .sel_spec_o (int_sel_spec),
      .sel_mul_o  (int_sel_mul),
      .sel_div_o  (int_sel_div)
  );

  logic      [NumFpWk-1:0] fp_wk_valid;
  elm_preg_t [NumFpWk-1:0] fp_wk_pdst;
  logic      [NumFpRc-1:0]            fp_rc_valid;  // recent FP load wakeups
  elm_preg_t [NumFpRc-1:0]            fp_rc_pdst;
  logic      [NumFpRc-1:0][SpecW-1:0] fp_rc_spec;   // their mask in next-cycle form

  always_comb begin
    for (int unsigned w = 0; w < NumFpWk; w++) begin
      fp_wk_valid[w] = fp_wakeup_i[w].valid && fp_wakeup_i[w].fp;
      fp_wk_pdst[w]  = fp_wakeup_i[w].pdst;
    end
    for (int unsigned p = 0; p < A; p++) begin
      fp_rc_valid[p]   = ldf1_valid_q[p];
      fp_rc_pdst[p]    = ldf1_pdst_q[p];
      fp_rc_spec[p]    = '0;
      fp_rc_spec[p][p*LdShadow+1] = 1'b1;
      fp_rc_valid[A+p] = ldf2_valid_q[p];
      fp_rc_pdst[A+p]  = ldf2_pdst_q[p];
      fp_rc_spec[A+p]  = '0;
      fp_rc_spec[A+p][p*LdShadow+2] = 1'b1;
    end
  end

  elm_mem_iq #(
      .Cfg     (Cfg),
      .NumWb   (NumWb),
      .NumRc   (NumRc)
  ) u_mem_iq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dis_uop_i   (dis_uop_i),
      .dis_valid_i (dis_mem_valid_i),
      .free_o      (mem_free_o),
      .wk_valid_i  (wk_valid),
      .wk_pdst_i   (wk_pdst),
      .wk_spec_i   (wk_spec),
      .rc_valid_i  (rc_valid),
      .rc_pdst_i   (rc_pdst),
      .rc_spec_i   (rc_spec),
      .rc_dead_i   (rc_dead),
      .fp_wk_valid_i(fp_wk_valid),
      .fp_wk_pdst_i (fp_wk_pdst),
      .fp_wk_spec_i (fp_wk_spec_i),
      .fp_rc_valid_i(fp_rc_valid),
      .fp_rc_pdst_i (fp_rc_pdst),
      .fp_rc_spec_i (fp_rc_spec),
      .ldc_i       (ldc_q),
      .lc_valid_i  (lc_valid_q),
      .lc_pdst_i   (lc_pdst_q),
      .fp_lc_valid_i(fp_lc_valid_q),
      .fp_lc_pdst_i (fp_lc_pdst_q),
      .rob_head_i  (rob_head_i),
      .mem_block_i (mem_block_i),
      .ssp_pred_i  (ssp_pred_i),
      .br_update_i (br_update_i),
      .flush_i     (flush_i),
      .addr_valid_o(mem_sel_valid),
      .addr_uop_o  (mem_sel_uop),
      .addr_spec_o (mem_sel_spec),
      .std_valid_o (std_sel_valid),
      .std_uop_o   (std_sel_uop),
      .std_spec_o  (std_sel_spec)
  );

  // ---------------------------------------------------------------------------------------
  // Multiplier and divider write-slot bookkeeping (port MdPort)
  // ---------------------------------------------------------------------------------------
  // A multiply selected in t writes back in t+5, the slot of a single-cycle uop selected in
  // t+2 and of a divide granted in t+2: both are held off while mul_sel_q2 is set. A pending
  // divide request holds off new multiplies so that its slot comes within two cycles.
  logic         mul_sel_q1;
  logic         mul_sel_q2;
  logic         div_sel_q1;
  logic         div_sel_q2;
  logic         mul1_valid_q;
  elm_preg_t    mul1_pdst_q;
  logic [SpecW-1:0] mul1_spec_q;
  elm_br_mask_t mul1_brm_q;
  logic         mul2_valid_q;
  elm_preg_t    mul2_pdst_q;
  logic [SpecW-1:0] mul2_spec_q;
  elm_br_mask_t mul2_brm_q;
  logic         mul_wk;
  logic         div_gnt;

  // The divider result is always an integer register.
  logic unused_div_fp;
  assign unused_div_fp = div_wb_req_i.fp;
  assign div_gnt = div_wb_req_i.valid && !mul_sel_q2;
  assign div_wb_gnt_o = div_gnt;
  assign mul_wk = mul2_valid_q && !spec_hit(mul2_spec_q, ldc_q) &&
      !killed(mul2_brm_q, br_kill, br_update_i.ckpt, flush_i.valid);

  always_comb begin
    allow_1c  = '1;
    allow_mul = '0;
    allow_div = '0;
    allow_1c[MdPort]  = !mul_sel_q2 && !div_gnt;
    allow_mul[MdPort] = !div_wb_req_i.valid;
    allow_div[MdPort] = !div_busy_i && !div_sel_q1 && !div_sel_q2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_sel_q1   <= 1'b0;
      mul_sel_q2   <= 1'b0;
      div_sel_q1   <= 1'b0;
      div_sel_q2   <= 1'b0;
      mul1_valid_q <= 1'b0;
      mul1_pdst_q  <= '0;
      mul1_spec_q  <= '0;
      mul1_brm_q   <= '0;
      mul2_valid_q <= 1'b0;
      mul2_pdst_q  <= '0;
      mul2_spec_q  <= '0;
      mul2_brm_q   <= '0;
    end else begin
      mul_sel_q1   <= int_sel_valid[MdPort] && int_sel_mul[MdPort];
      mul_sel_q2   <= mul_sel_q1;
      div_sel_q1   <= int_sel_valid[MdPort] && int_sel_div[MdPort];
      div_sel_q2   <= div_sel_q1;
      mul1_valid_q <= int_sel_valid[MdPort] && int_sel_mul[MdPort] &&
          has_dst(int_sel_uop[MdPort].rd_type, int_sel_uop[MdPort].pdst) &&
          !killed(int_sel_uop[MdPort].br_mask, br_kill, br_update_i.ckpt, flush_i.valid);
      mul1_pdst_q  <= int_sel_uop[MdPort].pdst;
      mul1_spec_q  <= spec_age(int_sel_spec[MdPort]);
      mul1_brm_q   <= int_sel_uop[MdPort].br_mask & ~br_clear_mask;
      mul2_valid_q <= mul1_valid_q && !spec_hit(mul1_spec_q, ldc_q) &&
          !killed(mul1_brm_q, br_kill, br_update_i.ckpt, flush_i.valid);
      mul2_pdst_q  <= mul1_pdst_q;
      mul2_spec_q  <= spec_age(mul1_spec_q);
      mul2_brm_q   <= mul1_brm_q & ~br_clear_mask;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Wakeups of this cycle: one per port (single-cycle select, multiply, divide grant) and
  // one per load pipe
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      wk_valid[k] = int_sel_valid[k] && !int_sel_mul[k] && !int_sel_div[k] &&
          has_dst(int_sel_uop[k].rd_type, int_sel_uop[k].pdst);
      wk_pdst[k] = int_sel_uop[k].pdst;
      wk_spec[k] = spec_age(int_sel_spec[k]);
      if (k == MdPort) begin
        if (mul_wk) begin
          wk_valid[k] = 1'b1;
          wk_pdst[k]  = mul2_pdst_q;
          wk_spec[k]  = spec_age(mul2_spec_q);
        end else if (div_gnt) begin
          wk_valid[k] = (div_wb_req_i.pdst != '0);
          wk_pdst[k]  = div_wb_req_i.pdst;
          wk_spec[k]  = '0;
        end
      end
    end
    for (int unsigned p = 0; p < A; p++) begin
      wk_valid[P+p] = ldwk_valid[p];
      wk_pdst[P+p] = ld_wakeup_i[p].pdst;
      wk_spec[P+p] = '0;
      wk_spec[P+p][p*LdShadow] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NumWb; w++) begin
      wakeup_o[w].valid = wk_valid[w];
      wakeup_o[w].pdst  = wk_pdst[w];
      wakeup_o[w].fp    = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Recent speculative wakeups (for uops entering the queues) and withdrawals
  // ---------------------------------------------------------------------------------------
  logic      [P-1:0]            wk1_valid_q;  // port wakeups of the last cycle
  elm_preg_t [P-1:0]            wk1_pdst_q;
  logic      [P-1:0][SpecW-1:0] wk1_spec_q;   // their mask in this cycle
  logic      [P-1:0]            wk2_valid_q;  // port wakeups of two cycles ago
  elm_preg_t [P-1:0]            wk2_pdst_q;
  logic      [P-1:0][SpecW-1:0] wk2_spec_q;
  logic      [P-1:0]            wk2_dead_q;   // cancelled in the last cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wk1_valid_q <= '0;
      wk1_pdst_q  <= '0;
      wk1_spec_q  <= '0;
      wk2_valid_q <= '0;
      wk2_pdst_q  <= '0;
      wk2_spec_q  <= '0;
      wk2_dead_q  <= '0;
    end else begin
      for (int unsigned k = 0; k < P; k++) begin
        wk1_valid_q[k] <= wk_valid[k];
        wk1_pdst_q[k]  <= wk_pdst[k];
        wk1_spec_q[k]  <= wk_spec[k];
        wk2_valid_q[k] <= wk1_valid_q[k];
        wk2_pdst_q[k]  <= wk1_pdst_q[k];
        wk2_spec_q[k]  <= spec_age(wk1_spec_q[k]);
        wk2_dead_q[k]  <= spec_hit(wk1_spec_q[k], ldc_q);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      rc_valid[k] = wk1_valid_q[k];
      rc_pdst[k]  = wk1_pdst_q[k];
      rc_spec[k]  = spec_age(wk1_spec_q[k]);
      rc_dead[k]  = spec_hit(wk1_spec_q[k], ldc_q);
    end
    for (int unsigned p = 0; p < A; p++) begin
      rc_valid[P+p] = ld1_valid_q[p];
      rc_pdst[P+p]  = ld1_pdst_q[p];
      rc_spec[P+p]  = '0;
      rc_spec[P+p][p*LdShadow+1] = 1'b1;
      rc_dead[P+p]  = 1'b0;
      rc_valid[P+A+p] = ld2_valid_q[p];
      rc_pdst[P+A+p]  = ld2_pdst_q[p];
      rc_spec[P+A+p]  = '0;
      rc_spec[P+A+p][p*LdShadow+2] = 1'b1;
      rc_dead[P+A+p]  = 1'b0;
    end
  end

  // A withdrawal loses against a new wakeup of the same register in the same cycle on any
  // port or load pipe (a replayed producer may issue again on another port): the register's
  // value is scheduled again, and neither the busy table nor the late cancel of the queues
  // may undo that wakeup.
  function automatic logic woken_now(input elm_preg_t r, input logic [NumWb-1:0] v,
                                     input elm_preg_t [NumWb-1:0] t);
    logic hit;
    hit = 1'b0;
    for (int unsigned w = 0; w < NumWb; w++) begin
      hit |= v[w] && (t[w] == r);
    end
    return hit;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      cancel_o[k].valid = wk2_valid_q[k] && (wk2_dead_q[k] || spec_hit(wk2_spec_q[k], ldc_q)) &&
          !woken_now(wk2_pdst_q[k], wk_valid, wk_pdst);
      cancel_o[k].pdst = wk2_pdst_q[k];
      cancel_o[k].fp = 1'b0;
    end
    for (int unsigned p = 0; p < A; p++) begin
      cancel_o[P+p].valid = ldc_int_q[p] && (ldc_pdst_q[p] != '0) && !woken_now(
          ldc_pdst_q[p], wk_valid, wk_pdst
      );
      cancel_o[P+p].pdst  = ldc_pdst_q[p];
      cancel_o[P+p].fp    = 1'b0;
    end
  end

  // FP load withdrawals (as elm_fp_issue sends them to the FP busy table), for the late
  // cancel of FP store data
  logic [A-1:0] fp_cancel_valid;

  always_comb begin
    for (int unsigned p = 0; p < A; p++) begin
      logic rewake;
      rewake = 1'b0;
      for (int unsigned q = 0; q < A; q++) begin
        rewake |= ldwk_fp[q] && (ld_wakeup_i[q].pdst == ldc_pdst_q[p]);
      end
      fp_cancel_valid[p] = ldc_fp_q[p] && !rewake;
    end
  end

  // Late cancel: rename's busy table shows a withdrawal from the next cycle on, so the
  // withdrawals of this cycle are registered and applied in the next cycle to the sources
  // allocated in this one (elm_iq_src).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_valid_q    <= '0;
      lc_pdst_q     <= '0;
      fp_lc_valid_q <= '0;
      fp_lc_pdst_q  <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWb; w++) begin
        lc_valid_q[w] <= cancel_o[w].valid;
        lc_pdst_q[w]  <= cancel_o[w].pdst;
      end
      fp_lc_valid_q <= fp_cancel_valid;
      fp_lc_pdst_q  <= ldc_pdst_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // I0/I1 registers: issue packets to elm_exu
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_int_valid_o <= '0;
      iss_mem_valid_o <= '0;
      iss_std_valid_o <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < P; k++) begin
        iss_int_valid_o[k] <= int_sel_valid[k] &&
            !killed(int_sel_uop[k].br_mask, br_kill, br_update_i.ckpt, flush_i.valid);
      end
      for (int unsigned p = 0; p < A; p++) begin
        iss_mem_valid_o[p] <= mem_sel_valid[p] &&
            !killed(mem_sel_uop[p].br_mask, br_kill, br_update_i.ckpt, flush_i.valid);
      end
      iss_std_valid_o <= std_sel_valid && !killed(
          std_sel_uop.br_mask, br_kill, br_update_i.ckpt, flush_i.valid
      );
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < P; k++) begin
      if (int_sel_valid[k]) begin
        iss_int_uop_o[k] <= int_sel_uop[k];
        iss_int_uop_o[k].br_mask <= int_sel_uop[k].br_mask & ~br_clear_mask;
        iss_int_spec_o[k] <= spec_age(int_sel_spec[k]);
      end
    end
    for (int unsigned p = 0; p < A; p++) begin
      if (mem_sel_valid[p]) begin
        iss_mem_uop_o[p] <= mem_sel_uop[p];
        iss_mem_uop_o[p].br_mask <= mem_sel_uop[p].br_mask & ~br_clear_mask;
        iss_mem_spec_o[p] <= spec_age(mem_sel_spec[p]);
      end
    end
    if (std_sel_valid) begin
      iss_std_uop_o <= std_sel_uop;
      iss_std_uop_o.br_mask <= std_sel_uop.br_mask & ~br_clear_mask;
      iss_std_spec_o <= spec_age(std_sel_spec);
    end
  end

`ifndef SYNTHESIS
  a_div_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_wb_gnt_o |-> div_wb_req_i.valid)
  else $error("elm_issue: divider grant without request");
  a_div_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (int_sel_valid[MdPort] && int_sel_div[MdPort]) |-> !div_busy_i && !div_sel_q1 && !div_sel_q2)
  else $error("elm_issue: divide issued to a busy divider");
  a_md_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {mul_sel_q2, div_gnt, int_sel_valid[MdPort] && !int_sel_mul[MdPort] && !int_sel_div[MdPort]}
  ))
  else $error("elm_issue: two results claim one write-back slot");
  // No dispatch in the two cycles after a mispredict or a flush (killed loads still wake)
  elm_iq_dis_kill_chk #(
      .Unit("elm_issue")
  ) u_dis_kill_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .kill_i(br_kill || flush_i.valid),
      .dis_i ((dis_int_valid_i != '0) || (dis_mem_valid_i != '0))
  );
  for (genvar p = 0; p < A; p++) begin : gen_sva_ld
    a_cancel_after_wakeup :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (ld_cancel_i[p].valid && !ld_cancel_i[p].fp) |-> $past(
        ld_wakeup_i[p].valid, 2
    ))
    else $error("elm_issue: load cancel without a wakeup two cycles before");
  end
`endif

endmodule
