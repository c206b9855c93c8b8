// elm_fp_issue: FP issue: the FP queue (elm_fp_iq), its wakeups and the I1 issue packets.
// FP wakeups are scheduled by the producer's latency so that a consumer selected in the
// cycle after the wakeup meets the result on its bus at its FPU request: an FMA selected in
// t wakes in t + FpFmaLatency - 1, a misc uop with an FP destination in t + FpMiscLatency - 1,
// a divide/square root when its write slot is granted (result three cycles later), an FP load
// speculatively in M0 (ld_wakeup_i: its consumer, selected in M0 + 1, meets the data on the
// load pipe's bus in EX, M0 + 3). An FP load's wakeup carries the mask bit (pipe, age 1); the
// LSU cancel of M2 is registered (ldc_q) and resolves the bits of age three: a cancelled
// consumer is dropped by elm_fp_exu before its FPU request and returns to waiting in the
// queue; fp_cancel_o withdraws the load's wakeup from the rename busy table. A consumer wakes
// its own consumers at least LdShadow - 1 cycles after its select, once resolved (killed there
// on a cancel), so every FP wakeup but the loads' is final (fp_wk_spec_o gives the masks).
// Integer sources of FP uops wait for the integer result buses; at dispatch a table of
// integer registers whose value is written (set by a result bus, cleared when a uop with that
// destination dispatches, all set by a flush) gives their state.
// fp_wakeup_o goes to the rename busy table and to the memory queue's FP store data.
// Latency: select in I0, packets registered for I1; FP load to consumer select to select 3.
// Handshake: dispatch obeys fp_free_o; divides issue only while div_busy_i is low and not in
// the two cycles after a divide issue.
module elm_fp_issue
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg      = ElmCfgApplication,
    localparam int unsigned NumFpWk  = elm_fp_wb_ports(Cfg),
    localparam int unsigned NumIntWk = elm_int_wb_ports(Cfg),
    localparam int unsigned W        = Cfg.DecodeWidth,
    localparam int unsigned A        = Cfg.NumAddrPipes,
    localparam int unsigned SpecW    = LdShadow * Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Dispatch (D2): every dispatched uop and the FP-queue valid mask
    input  elm_uop_t       [W-1:0]          dis_uop_i,
    input  logic           [W-1:0]          dis_rob_valid_i,
    input  logic           [W-1:0]          dis_fp_valid_i,
    output logic           [IqCntW-1:0]     fp_free_o,
    // Integer result buses (register-file writes of this cycle)
    input  elm_wb_t        [NumIntWk-1:0]   int_bus_i,
    // Load wakeups (M0) and cancels (M2) from the LSU (FP loads: fp set)
    input  elm_wakeup_t    [A-1:0]          ld_wakeup_i,
    input  elm_wakeup_t    [A-1:0]          ld_cancel_i,
    // Divide/square-root unit: busy, write-slot request and grant
    input  logic                            div_busy_i,
    input  elm_wakeup_t                     div_wb_req_i,
    output logic                            div_wb_gnt_o,
    // FP-to-integer result buffer has room for one more uop
    input  logic                            f2i_allow_i,
    // FP wakeups of this cycle (rename busy table, memory queue), their load-speculation
    // masks (the consumer's next-cycle form) and the withdrawn FP load wakeups
    output elm_wakeup_t    [NumFpWk-1:0]    fp_wakeup_o,
    output logic           [NumFpWk-1:0][SpecW-1:0] fp_wk_spec_o,
    output elm_wakeup_t    [NumFpWk-1:0]    fp_cancel_o,
    // Branch resolution and commit flush
    input  elm_br_update_t                  br_update_i,
    input  elm_flush_t                      flush_i,
    // Issue packets (I1, registered): port 0 FMA, port 1 misc and divide
    output logic           [1:0]            iss_valid_o,
    output elm_uop_t       [1:0]            iss_uop_o,
    output logic           [1:0][SpecW-1:0] iss_spec_o
);

  localparam int unsigned PortFma = 0;
  localparam int unsigned PortMisc = 1;
  localparam int unsigned WkDiv = 2;
  localparam int unsigned WkLd = 3;
  localparam int unsigned FmaWkDelay = FpFmaLatency - 1;  // cycles from select to wakeup
  localparam int unsigned MiscWkDelay = FpMiscLatency - 1;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_fp_issue: configuration does not fit the shared struct widths");
  end
  if (FmaWkDelay < 1 || MiscWkDelay < 1) begin : gen_chk_lat
    $fatal(1, "elm_fp_issue: FP latencies must be at least 2");
  end
  // A consumer of a speculative FP load wakes its own consumers only after the load resolved.
  if (FmaWkDelay < LdShadow - 1 || MiscWkDelay < LdShadow - 1) begin : gen_chk_shadow
    $fatal(1, "elm_fp_issue: FP wakeups must come after the load shadow");
  end
  if (NumFpWk != WkLd + A) begin : gen_chk_wk
    $fatal(1, "elm_fp_issue: FP wakeup count does not match the ports");
  end

  // ---------------------------------------------------------------------------------------
  // Kill helpers
  // ---------------------------------------------------------------------------------------
  logic         br_kill;
  elm_br_mask_t clear_bit;

  assign br_kill = br_update_i.valid && br_update_i.mispredict;
  assign clear_bit = (br_update_i.valid && !br_update_i.mispredict) ?
      (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;

  function automatic logic killed(input elm_br_mask_t m, input logic kill, input elm_ckpt_t c,
                                  input logic flush);
    return flush || (kill && m[c]);
  endfunction

  // Load-speculation mask helpers of elm_pkg at this module's mask width
  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    return SpecW'(elm_spec_age(elm_spec_t'(m)));
  endfunction

  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  // ---------------------------------------------------------------------------------------
  // FP load wakeups (M0), recent ones and registered cancels
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NumRc = 2 * A;  // FP load wakeups of the last two cycles

  logic      [A-1:0]            ldwk_valid;
  logic      [A-1:0]            ldc_q;       // cancel of a load of either class
  logic      [A-1:0]            ldc_fp_q;    // cancel of an FP load
  elm_preg_t [A-1:0]            ldc_pdst_q;
  logic      [A-1:0]            ld1_valid_q;
  elm_preg_t [A-1:0]            ld1_pdst_q;
  logic      [A-1:0]            ld2_valid_q;
  elm_preg_t [A-1:0]            ld2_pdst_q;
  logic      [NumRc-1:0]        rc_valid;
  elm_preg_t [NumRc-1:0]        rc_pdst;
  logic      [NumRc-1:0][SpecW-1:0] rc_spec;

  always_comb begin
    for (int unsigned p = 0; p < A; p++) begin
      ldwk_valid[p] = ld_wakeup_i[p].valid && ld_wakeup_i[p].fp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldc_q       <= '0;
      ldc_fp_q    <= '0;
      ldc_pdst_q  <= '0;
      ld1_valid_q <= '0;
      ld1_pdst_q  <= '0;
      ld2_valid_q <= '0;
      ld2_pdst_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < A; p++) begin
        ldc_q[p]      <= ld_cancel_i[p].valid;
        ldc_fp_q[p]   <= ld_cancel_i[p].valid && ld_cancel_i[p].fp;
        ldc_pdst_q[p] <= ld_cancel_i[p].pdst;
        ld1_pdst_q[p] <= ld_wakeup_i[p].pdst;
      end
      ld1_valid_q <= ldwk_valid;
      ld2_valid_q <= ld1_valid_q;
      ld2_pdst_q  <= ld1_pdst_q;
    end
  end

  // Recent FP load wakeups for uops entering the queue (masks in next-cycle form)
  always_comb begin
    for (int unsigned p = 0; p < A; p++) begin
      rc_valid[p] = ld1_valid_q[p];
      rc_pdst[p]  = ld1_pdst_q[p];
      rc_spec[p]  = '0;
      rc_spec[p][p*LdShadow+1] = 1'b1;
      rc_valid[A+p] = ld2_valid_q[p];
      rc_pdst[A+p]  = ld2_pdst_q[p];
      rc_spec[A+p]  = '0;
      rc_spec[A+p][p*LdShadow+2] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Integer registers whose value is written
  // ---------------------------------------------------------------------------------------
  logic [MaxPhysRegs-1:0] int_wr_q;
  logic [MaxPhysRegs-1:0] int_wr_now;  // with this cycle's result buses
  logic [MaxPhysRegs-1:0] int_alloc;
  logic [NumIntWk-1:0]    int_wk_valid;
  elm_preg_t [NumIntWk-1:0] int_wk_pdst;

  always_comb begin
    int_wr_now = int_wr_q;
    int_alloc  = '0;
    for (int unsigned w = 0; w < NumIntWk; w++) begin
      int_wk_valid[w] = int_bus_i[w].valid && !int_bus_i[w].fp;
      int_wk_pdst[w]  = int_bus_i[w].pdst;
      if (int_wk_valid[w]) begin
        int_wr_now[int_bus_i[w].pdst] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < W; s++) begin
      if (dis_rob_valid_i[s] && (dis_uop_i[s].rd_type == RtInt) && (dis_uop_i[s].pdst != '0)) begin
        int_alloc[dis_uop_i[s].pdst] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_wr_q <= '1;
    end else if (flush_i.valid) begin
      int_wr_q <= '1;
    end else begin
      int_wr_q <= int_wr_now & ~int_alloc;
    end
  end

  // Source readiness at dispatch. An integer source produced by an older uop of the same
  // group is not written yet; an FP source uses the registered rename busy bit and this
  // cycle's FP wakeups, inherits the mask of a recent FP load wakeup (elm_iq_alloc_src), and
  // takes this cycle's FP withdrawals one cycle later (late cancel in elm_iq_src).
  logic [W-1:0][2:0]            dis_rdy;
  logic [W-1:0][2:0][SpecW-1:0] dis_spec;
  logic [W-1:0][2:0]            fp_src_rdy;

  function automatic logic src_ready(input elm_rtype_e t, input logic fp_rdy, input logic written,
                                     input logic older_wr);
    unique case (t)
      RtFp:    return fp_rdy;
      RtInt:   return written && !older_wr;
      default: return 1'b1;
    endcase
  endfunction

  logic      [NumFpWk-1:0]            fp_wk_valid;
  elm_preg_t [NumFpWk-1:0]            fp_wk_pdst;
  logic      [NumFpWk-1:0][SpecW-1:0] fp_wk_spec;

  for (genvar s = 0; s < W; s++) begin : gen_dis_src
    for (genvar k = 0; k < 3; k++) begin : gen_src
      elm_rtype_e rtype;
      elm_preg_t  preg;
      logic       busy;
      logic [SpecW-1:0] spec;
      always_comb begin
        unique case (k)
          0: begin
            rtype = dis_uop_i[s].rs1_type;
            preg  = dis_uop_i[s].prs1;
            busy  = dis_uop_i[s].prs1_busy;
          end
          1: begin
            rtype = dis_uop_i[s].rs2_type;
            preg  = dis_uop_i[s].prs2;
            busy  = dis_uop_i[s].prs2_busy;
          end
          default: begin
            rtype = dis_uop_i[s].rs3_type;
            preg  = dis_uop_i[s].prs3;
            busy  = dis_uop_i[s].prs3_busy;
          end
        endcase
      end
      elm_iq_alloc_src #(
          .NumWb(NumFpWk),
          .NumRc(NumRc),
          .SpecW(SpecW)
      ) u_alloc (
          .needed_i  (rtype == RtFp),
          .preg_i    (preg),
          .busy_i    (busy),
          .wk_valid_i(fp_wk_valid),
          .wk_pdst_i (fp_wk_pdst),
          .wk_spec_i (fp_wk_spec),
          .rc_valid_i(rc_valid),
          .rc_pdst_i (rc_pdst),
          .rc_spec_i (rc_spec),
          .rc_dead_i ('0),
          .rdy_o     (fp_src_rdy[s][k]),
          .spec_o    (spec)
      );
      assign dis_spec[s][k] = (rtype == RtFp) ? spec : '0;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < W; s++) begin
      logic [2:0] older;
      older = '0;
      for (int unsigned o = 0; o < s; o++) begin
        if (dis_rob_valid_i[o] && (dis_uop_i[o].rd_type == RtInt)) begin
          older[0] |= (dis_uop_i[o].pdst == dis_uop_i[s].prs1);
          older[1] |= (dis_uop_i[o].pdst == dis_uop_i[s].prs2);
          older[2] |= (dis_uop_i[o].pdst == dis_uop_i[s].prs3);
        end
      end
      dis_rdy[s][0] = src_ready(dis_uop_i[s].rs1_type, fp_src_rdy[s][0],
                                int_wr_now[dis_uop_i[s].prs1], older[0]);
      dis_rdy[s][1] = src_ready(dis_uop_i[s].rs2_type, fp_src_rdy[s][1],
                                int_wr_now[dis_uop_i[s].prs2], older[1]);
      dis_rdy[s][2] = src_ready(dis_uop_i[s].rs3_type, fp_src_rdy[s][2],
                                int_wr_now[dis_uop_i[s].prs3], older[2]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------------------
  logic      [1:0]         sel_valid;
  elm_uop_t  [1:0]         sel_uop;
  logic      [1:0][SpecW-1:0] sel_spec;
  logic                    allow_div;
  logic                    div_sel_q1;
  logic                    div_sel_q2;
  // FP withdrawals of the previous cycle: the late cancel of the sources allocated in it
  // (rename's FP busy table shows a withdrawal from the next cycle on)
  logic      [NumFpWk-1:0] lc_valid_q;
  elm_preg_t [NumFpWk-1:0] lc_pdst_q;

  // The busy flag of the unit rises the cycle after its start, two cycles after select.
  assign allow_div = !div_busy_i && !div_sel_q1 && !div_sel_q2;

  elm_fp_iq #(
      .Cfg     (Cfg),
      .NumFpWk (NumFpWk),
      .NumIntWk(NumIntWk)
  ) u_fp_iq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dis_uop_i     (dis_uop_i),
      .dis_valid_i   (dis_fp_valid_i),
      .dis_rdy_i     (dis_rdy),
      .dis_spec_i    (dis_spec),
      .free_o        (fp_free_o),
      .fp_wk_valid_i (fp_wk_valid),
      .fp_wk_pdst_i  (fp_wk_pdst),
      .fp_wk_spec_i  (fp_wk_spec),
      .int_wk_valid_i(int_wk_valid),
      .int_wk_pdst_i (int_wk_pdst),
      .ldc_i         (ldc_q),
      .lc_valid_i    (lc_valid_q),
      .lc_pdst_i     (lc_pdst_q),
      .allow_div_i   (allow_div),
      .allow_f2i_i   (f2i_allow_i),
      .br_update_i   (br_update_i),
      .flush_i       (flush_i),
      .sel_valid_o   (sel_valid),
      .sel_uop_o     (sel_uop),
      .sel_spec_o    (sel_spec)
  );

  // ---------------------------------------------------------------------------------------
  // Wakeup schedule: a delay line per port from select to wakeup, killed on the way by branch
  // mask, flush and load cancel (the mask ages one bit per stage)
  // ---------------------------------------------------------------------------------------
  logic         [FmaWkDelay-1:0]  fma_wk_q;
  elm_preg_t    [FmaWkDelay-1:0]  fma_pdst_q;
  elm_br_mask_t [FmaWkDelay-1:0]  fma_brm_q;
  logic         [FmaWkDelay-1:0][SpecW-1:0] fma_spec_q;
  logic         [MiscWkDelay-1:0] misc_wk_q;
  elm_preg_t    [MiscWkDelay-1:0] misc_pdst_q;
  elm_br_mask_t [MiscWkDelay-1:0] misc_brm_q;
  logic         [MiscWkDelay-1:0][SpecW-1:0] misc_spec_q;
  logic                           fma_wk_in;
  logic                           misc_wk_in;

  assign fma_wk_in = sel_valid[PortFma] && (sel_uop[PortFma].rd_type == RtFp) &&
      !killed(sel_uop[PortFma].br_mask, br_kill, br_update_i.ckpt, flush_i.valid);
  assign misc_wk_in = sel_valid[PortMisc] && (sel_uop[PortMisc].fu == FuFmisc) &&
      (sel_uop[PortMisc].rd_type == RtFp) &&
      !killed(sel_uop[PortMisc].br_mask, br_kill, br_update_i.ckpt, flush_i.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fma_wk_q   <= '0;
      misc_wk_q  <= '0;
      div_sel_q1 <= 1'b0;
      div_sel_q2 <= 1'b0;
    end else begin
      fma_wk_q[0]  <= fma_wk_in;
      misc_wk_q[0] <= misc_wk_in;
      for (int unsigned d = 1; d < FmaWkDelay; d++) begin
        fma_wk_q[d] <= fma_wk_q[d-1] && !spec_hit(fma_spec_q[d-1], ldc_q) &&
            !killed(fma_brm_q[d-1], br_kill, br_update_i.ckpt, flush_i.valid);
      end
      for (int unsigned d = 1; d < MiscWkDelay; d++) begin
        misc_wk_q[d] <= misc_wk_q[d-1] && !spec_hit(misc_spec_q[d-1], ldc_q) &&
            !killed(misc_brm_q[d-1], br_kill, br_update_i.ckpt, flush_i.valid);
      end
      div_sel_q1 <= sel_valid[PortMisc] && (sel_uop[PortMisc].fu == FuFdiv);
      div_sel_q2 <= div_sel_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    fma_pdst_q[0]  <= sel_uop[PortFma].pdst;
    fma_brm_q[0]   <= sel_uop[PortFma].br_mask & ~clear_bit;
    fma_spec_q[0]  <= spec_age(sel_spec[PortFma]);
    misc_pdst_q[0] <= sel_uop[PortMisc].pdst;
    misc_brm_q[0]  <= sel_uop[PortMisc].br_mask & ~clear_bit;
    misc_spec_q[0] <= spec_age(sel_spec[PortMisc]);
    for (int unsigned d = 1; d < FmaWkDelay; d++) begin
      fma_pdst_q[d] <= fma_pdst_q[d-1];
      fma_brm_q[d]  <= fma_brm_q[d-1] & ~clear_bit;
      fma_spec_q[d] <= spec_age(fma_spec_q[d-1]);
    end
    for (int unsigned d = 1; d < MiscWkDelay; d++) begin
      misc_pdst_q[d] <= misc_pdst_q[d-1];
      misc_brm_q[d]  <= misc_brm_q[d-1] & ~clear_bit;
      misc_spec_q[d] <= spec_age(misc_spec_q[d-1]);
    end
  end

  // The divide/square-root unit has its own result bus: its request is granted at once.
  assign div_wb_gnt_o = div_wb_req_i.valid;

  logic unused_div_fp;
  assign unused_div_fp = div_wb_req_i.fp;

  // Port wakeups are final: the mask of the last stage is resolved in this cycle (at least
  // LdShadow - 1 stages after select), a cancel kills the wakeup here.
  always_comb begin
    fp_wk_valid[PortFma] = fma_wk_q[FmaWkDelay-1] &&
        !spec_hit(fma_spec_q[FmaWkDelay-1], ldc_q) &&
        !killed(fma_brm_q[FmaWkDelay-1], br_kill, br_update_i.ckpt, flush_i.valid);
    fp_wk_pdst[PortFma] = fma_pdst_q[FmaWkDelay-1];
    fp_wk_valid[PortMisc] = misc_wk_q[MiscWkDelay-1] &&
        !spec_hit(misc_spec_q[MiscWkDelay-1], ldc_q) &&
        !killed(misc_brm_q[MiscWkDelay-1], br_kill, br_update_i.ckpt, flush_i.valid);
    fp_wk_pdst[PortMisc] = misc_pdst_q[MiscWkDelay-1];
    fp_wk_valid[WkDiv] = div_wb_gnt_o;  // its results are always FP
    fp_wk_pdst[WkDiv] = div_wb_req_i.pdst;
    fp_wk_spec = '0;
    for (int unsigned p = 0; p < A; p++) begin
      fp_wk_valid[WkLd+p] = ldwk_valid[p];
      fp_wk_pdst[WkLd+p] = ld_wakeup_i[p].pdst;
      fp_wk_spec[WkLd+p][p*LdShadow] = 1'b1;
    end
    for (int unsigned w = 0; w < NumFpWk; w++) begin
      fp_wakeup_o[w] = '{valid: fp_wk_valid[w], pdst: fp_wk_pdst[w], fp: 1'b1};
    end
  end

  assign fp_wk_spec_o = fp_wk_spec;

  // Withdrawals of FP load wakeups (busy table); a withdrawal loses against a new wakeup of
  // the same register in the same cycle (the load's replay).
  always_comb begin
    fp_cancel_o = '0;
    for (int unsigned p = 0; p < A; p++) begin
      logic rewake;
      rewake = 1'b0;
      for (int unsigned q = 0; q < A; q++) begin
        rewake |= ldwk_valid[q] && (ld_wakeup_i[q].pdst == ldc_pdst_q[p]);
      end
      fp_cancel_o[WkLd+p] = '{valid: ldc_fp_q[p] && !rewake, pdst: ldc_pdst_q[p], fp: 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_valid_q <= '0;
      lc_pdst_q  <= '0;
    end else begin
      for (int unsigned w = 0; w < NumFpWk; w++) begin
        lc_valid_q[w] <= fp_cancel_o[w].valid;
        lc_pdst_q[w]  <= fp_cancel_o[w].pdst;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // I0/I1 registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_o <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        iss_valid_o[k] <= sel_valid[k] &&
            !killed(sel_uop[k].br_mask, br_kill, br_update_i.ckpt, flush_i.valid);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (sel_valid[k]) begin
        iss_uop_o[k] <= sel_uop[k];
        iss_uop_o[k].br_mask <= sel_uop[k].br_mask & ~clear_bit;
        iss_spec_o[k] <= spec_age(sel_spec[k]);
      end
    end
  end

`ifndef SYNTHESIS
  a_div_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sel_valid[PortMisc] && (sel_uop[PortMisc].fu == FuFdiv)) |-> allow_div)
  else $error("elm_fp_issue: divide issued to a busy unit");
  // No dispatch in the two cycles after a mispredict or a flush (killed loads still wake)
  elm_iq_dis_kill_chk #(
      .Unit("elm_fp_issue")
  ) u_dis_kill_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .kill_i(br_kill || flush_i.valid),
      .dis_i (dis_fp_valid_i != '0)
  );
  for (genvar p = 0; p < A; p++) begin : gen_sva_ld
    a_cancel_after_wakeup :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (ld_cancel_i[p].valid && ld_cancel_i[p].fp) |-> ld2_valid_q[p])
    else $error("elm_fp_issue: FP load cancel without an FP wakeup two cycles before");
  end
  // The port wakeups leave no load speculation behind (see the shadow check).
  logic sva_fma_final;
  logic sva_misc_final;
  assign sva_fma_final = !fma_wk_q[FmaWkDelay-1] || (spec_age(fma_spec_q[FmaWkDelay-1]) == '0);
  assign sva_misc_final = !misc_wk_q[MiscWkDelay-1] ||
      (spec_age(misc_spec_q[MiscWkDelay-1]) == '0);
  a_port_wk_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sva_fma_final && sva_misc_final)
  else $error("elm_fp_issue: FP port wakeup still speculative");
  a_port_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!sel_valid[PortFma] || (sel_uop[PortFma].fu == FuFma)) &&
      (!sel_valid[PortMisc] || (sel_uop[PortMisc].fu inside {FuFmisc, FuFdiv})))
  else $error("elm_fp_issue: uop selected on the wrong port");
`endif

endmodule
