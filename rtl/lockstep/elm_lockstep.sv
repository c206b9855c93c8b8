// elm_lockstep: split-lock top of two elm_core instances of one configuration and the
// comparators (lockstep chapter). Split mode: core A on port set A, core B on port set B.
// Lock mode (lock_mode_i high at reset): core A drives port set A; core B, the checker, runs
// port set A's inputs Delay core cycles later, its outputs are compared with core A's delayed
// ones (elm_ls_compare, elm_ls_ref) and never reach a port; port set B outputs zero. The two
// copies' corrected outputs are combined into fault_corrected_a_o, not compared (elm_ls_ref).
// The fault classes are compared as the cores' core-domain counts (fault_cls_o), the
// safe-state requests in the reference domain with a tolerance.
// Latency: a differing output sets ls_status_o.err Delay + 4 core cycles later and raises
// fault_fatal_a_o and safe_state_req_a_o at most Delay + 4 + 4 reference cycles later.
// Handshakes: those of elm_core on each port set; the fatal output is four-phase with
// fault_fatal_a_ack_i; the lockstep safe-state request is held until reset. After a lockstep
// error and the grant, port set A starts no new AXI or snoop-response handshake (a valid
// already shown stays up until its ready).
module elm_lockstep
  import elm_pkg::*;
  import elm_ls_pkg::*;
#(
    parameter elm_cfg_t    Cfg         = ElmCfgApplication,
    parameter type         axi_req_t   = elm_axi_req_t,
    parameter type         axi_rsp_t   = elm_axi_rsp_t,
    parameter type         snoop_req_t = elm_snoop_req_t,
    parameter type         snoop_rsp_t = elm_snoop_rsp_t,
    parameter type         dmi_req_t   = elm_dmi_req_t,
    parameter type         dmi_rsp_t   = elm_dmi_rsp_t,
    parameter int unsigned Delay       = 2,  // checker delay, core cycles
    parameter int unsigned FaultTol    = 4   // fault-group tolerance, reference cycles
) (
    // Clocks, reset, mode and lockstep status
    input  logic                  clk_i,                     // core clock of both cores
    input  logic                  rst_ni,                    // asynchronous reset, active low
    input  logic                  clk_ref_i,                 // safety reference clock
    input  logic                  lock_mode_i,               // static strap: 1 lock, 0 split
    input  logic                  ls_selftest_i,             // comparator self-test (clk_i)
    output elm_ls_status_t        ls_status_o,               // lockstep error record (clk_i)
    // Port set A: identity, AXI4 master, snoop channel
    input  logic           [63:0] hart_id_a_i,
    input  logic           [63:0] boot_addr_a_i,
    output axi_req_t              axi_req_a_o,
    input  axi_rsp_t              axi_rsp_a_i,
    input  snoop_req_t            snoop_req_a_i,
    output snoop_rsp_t            snoop_rsp_a_o,
    input  dmi_req_t              dmi_req_a_i,               // Debug Module Interface
    output dmi_rsp_t              dmi_rsp_a_o,
    // Port set A: interrupts (asynchronous levels) and time (clk_i)
    input  logic                  irq_m_ext_a_i,
    input  logic                  irq_s_ext_a_i,
    input  logic                  irq_m_timer_a_i,
    input  logic                  irq_s_timer_a_i,
    input  logic                  irq_m_soft_a_i,
    input  logic                  irq_s_soft_a_i,
    input  logic           [63:0] time_a_i,
    // Port set A: fault interface and safe state (clk_ref_i domain)
    output logic                  fault_corrected_a_o,
    input  logic                  fault_corrected_ack_a_i,
    output logic                  fault_uncorrected_a_o,
    input  logic                  fault_uncorrected_ack_a_i,
    output logic                  fault_fatal_a_o,
    input  logic                  fault_fatal_ack_a_i,
    output logic                  safe_state_req_a_o,
    input  logic                  safe_state_gnt_a_i,
    // Port set B (split mode only): identity, AXI4 master, snoop channel
    input  logic           [63:0] hart_id_b_i,
    input  logic           [63:0] boot_addr_b_i,
    output axi_req_t              axi_req_b_o,
    input  axi_rsp_t              axi_rsp_b_i,
    input  snoop_req_t            snoop_req_b_i,
    output snoop_rsp_t            snoop_rsp_b_o,
    input  dmi_req_t              dmi_req_b_i,               // Debug Module Interface
    output dmi_rsp_t              dmi_rsp_b_o,
    // Port set B: interrupts and time
    input  logic                  irq_m_ext_b_i,
    input  logic                  irq_s_ext_b_i,
    input  logic                  irq_m_timer_b_i,
    input  logic                  irq_s_timer_b_i,
    input  logic                  irq_m_soft_b_i,
    input  logic                  irq_s_soft_b_i,
    input  logic           [63:0] time_b_i,
    // Port set B: fault interface and safe state (clk_ref_i domain)
    output logic                  fault_corrected_b_o,
    input  logic                  fault_corrected_ack_b_i,
    output logic                  fault_uncorrected_b_o,
    input  logic                  fault_uncorrected_ack_b_i,
    output logic                  fault_fatal_b_o,
    input  logic                  fault_fatal_ack_b_i,
    output logic                  safe_state_req_b_o,
    input  logic                  safe_state_gnt_b_i
);

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_lockstep: configuration does not fit the widths of elm_pkg");
  end
  if (Delay < 1 || Delay > 8) begin : gen_chk_delay
    $fatal(1, "elm_lockstep: Delay must be 1 to 8 core cycles");
  end

  localparam int unsigned NumFaultSig = 4;  // corrected, uncorrected, fatal, safe-state request
  localparam int unsigned SigCorr = 0;
  localparam int unsigned SigUncorr = 1;
  localparam int unsigned SigFatal = 2;
  localparam int unsigned SigReq = 3;
  // reference-domain levels of elm_ls_ref: {safe-state request, corrected}
  localparam int unsigned NumRefSig = 2;

  // checker inputs of the core domain, delayed together
  typedef struct packed {
    axi_rsp_t    axi_rsp;
    snoop_req_t  snoop_req;
    dmi_req_t    dmi_req;
    elm_irq_t    irq;
    logic [63:0] time_v;
  } ls_in_t;

  // main core outputs of the core domain, delayed for the compare
  typedef struct packed {
    axi_req_t       axi_req;
    snoop_rsp_t     snoop_rsp;
    dmi_rsp_t       dmi_rsp;
    elm_fault_cls_t fault_cls;
  } ls_out_t;

  // reference-domain inputs of a core
  typedef struct packed {
    logic corrected_ack;
    logic uncorrected_ack;
    logic fatal_ack;
    logic gnt;
  } ls_ref_in_t;

  // -----------------------------------------------------------------------------------------
  // Reset, mode and the checker's reset delay
  // -----------------------------------------------------------------------------------------
  logic rst_n;  // clk_i-domain reset of the top and of core A
  logic rst_ref_n;  // clk_ref_i-domain reset of the top
  logic rst_b_n;  // reset of core B: released Delay cycles after rst_n

  elm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  elm_rst_sync u_rst_sync_ref (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ni),
      .rst_no(rst_ref_n)
  );

  logic [Delay-1:0] rst_dly_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rst_dly_q <= '0;
    end else begin
      rst_dly_q <= Delay'({rst_dly_q, 1'b1});
    end
  end

  assign rst_b_n = rst_dly_q[Delay-1];

  // The mode strap is loaded on every edge in reset and on the first edge after it, and held
  // afterwards (the strap is static around the reset, the clock runs during reset). The load
  // enable is a flop of its own (set by the reset, cleared at the first edge after it), not
  // the synchronized reset net, whose fanout is every reset flop of the top.
  logic lock_q, lock_ld_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lock_ld_q <= 1'b1;
    end else begin
      lock_ld_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lock_ld_q) begin
      lock_q <= lock_mode_i;
    end
  end

  // A change of the strap outside reset: the difference crosses one synchronizer (reset value
  // 0: no change read in the cycles after the release).
  logic mode_chg;

  elm_sync u_sync_mode (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (lock_mode_i ^ lock_q),
      .q_o   (mode_chg)
  );

  // -----------------------------------------------------------------------------------------
  // Inputs: port set A's interrupt lines synchronized once for both copies; the checker's
  // inputs delayed
  // -----------------------------------------------------------------------------------------
  elm_irq_t irq_a_raw, irq_a;

  assign irq_a_raw = '{
          m_ext: irq_m_ext_a_i,
          s_ext: irq_s_ext_a_i,
          m_timer: irq_m_timer_a_i,
          s_timer: irq_s_timer_a_i,
          m_soft: irq_m_soft_a_i,
          s_soft: irq_s_soft_a_i
      };

  for (genvar i = 0; i < $bits(elm_irq_t); i++) begin : gen_irq_sync
    elm_sync u_sync_irq (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .d_i   (irq_a_raw[i]),
        .q_o   (irq_a[i])
    );
  end

  ls_in_t in_a, in_a_dly;

  assign in_a = '{
          axi_rsp: axi_rsp_a_i,
          snoop_req: snoop_req_a_i,
          dmi_req: dmi_req_a_i,
          irq: irq_a,
          time_v: time_a_i
      };

  elm_ls_delay #(
      .Depth (Delay),
      .data_t(ls_in_t)
  ) u_dly_in (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (in_a),
      .q_o   (in_a_dly)
  );

  // reference-domain inputs of the checker: one register of their own
  ls_ref_in_t ref_in_a, ref_in_a_q;

  assign ref_in_a = '{
          corrected_ack: fault_corrected_ack_a_i,
          uncorrected_ack: fault_uncorrected_ack_a_i,
          fatal_ack: fault_fatal_ack_a_i,
          gnt: safe_state_gnt_a_i
      };

  always_ff @(posedge clk_ref_i or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      ref_in_a_q <= '0;
    end else begin
      ref_in_a_q <= ref_in_a;
    end
  end

  // core B's inputs: the checker's in lock mode, port set B's in split mode
  logic [63:0] hart_id_b, boot_addr_b, time_b;
  axi_rsp_t axi_rsp_b;
  snoop_req_t snoop_req_b;
  dmi_req_t dmi_req_b;
  elm_irq_t irq_b;
  ls_ref_in_t ref_in_b;

  always_comb begin
    if (lock_q) begin
      hart_id_b   = hart_id_a_i;
      boot_addr_b = boot_addr_a_i;
      axi_rsp_b   = in_a_dly.axi_rsp;
      snoop_req_b = in_a_dly.snoop_req;
      dmi_req_b   = in_a_dly.dmi_req;
      irq_b       = in_a_dly.irq;
      time_b      = in_a_dly.time_v;
      ref_in_b    = ref_in_a_q;
    end else begin
      hart_id_b   = hart_id_b_i;
      boot_addr_b = boot_addr_b_i;
      axi_rsp_b   = axi_rsp_b_i;
      snoop_req_b = snoop_req_b_i;
      dmi_req_b   = dmi_req_b_i;
      irq_b       = '{
          m_ext: irq_m_ext_b_i,
          s_ext: irq_s_ext_b_i,
          m_timer: irq_m_timer_b_i,
          s_timer: irq_s_timer_b_i,
          m_soft: irq_m_soft_b_i,
          s_soft: irq_s_soft_b_i
      };
      time_b      = time_b_i;
      ref_in_b    = '{
          corrected_ack: fault_corrected_ack_b_i,
          uncorrected_ack: fault_uncorrected_ack_b_i,
          fatal_ack: fault_fatal_ack_b_i,
          gnt: safe_state_gnt_b_i
      };
    end
  end

  // -----------------------------------------------------------------------------------------
  // The two cores (separate blocks for placement apart)
  // -----------------------------------------------------------------------------------------
  axi_req_t axi_req_a, axi_req_b;
  snoop_rsp_t snoop_rsp_a, snoop_rsp_b;
  dmi_rsp_t dmi_rsp_a, dmi_rsp_b;
  elm_fault_cls_t fault_cls_a, fault_cls_b;
  logic [NumFaultSig-1:0] flt_a, flt_b;  // {safe_state_req, fatal, uncorrected, corrected}

  elm_core #(
      .Cfg        (Cfg),
      .axi_req_t  (axi_req_t),
      .axi_rsp_t  (axi_rsp_t),
      .snoop_req_t(snoop_req_t),
      .snoop_rsp_t(snoop_rsp_t),
      .dmi_req_t  (dmi_req_t),
      .dmi_rsp_t  (dmi_rsp_t)
  ) u_core_a (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .clk_ref_i              (clk_ref_i),
      .hart_id_i              (hart_id_a_i),
      .boot_addr_i            (boot_addr_a_i),
      .axi_req_o              (axi_req_a),
      .axi_rsp_i              (axi_rsp_a_i),
      .snoop_req_i            (snoop_req_a_i),
      .snoop_rsp_o            (snoop_rsp_a),
      .irq_m_ext_i            (irq_a.m_ext),
      .irq_s_ext_i            (irq_a.s_ext),
      .irq_m_timer_i          (irq_a.m_timer),
      .irq_s_timer_i          (irq_a.s_timer),
      .irq_m_soft_i           (irq_a.m_soft),
      .irq_s_soft_i           (irq_a.s_soft),
      .time_i                 (time_a_i),
      .fault_corrected_o      (flt_a[SigCorr]),
      .fault_corrected_ack_i  (fault_corrected_ack_a_i),
      .fault_uncorrected_o    (flt_a[SigUncorr]),
      .fault_uncorrected_ack_i(fault_uncorrected_ack_a_i),
      .fault_fatal_o          (flt_a[SigFatal]),
      .fault_fatal_ack_i      (fault_fatal_ack_a_i),
      .safe_state_req_o       (flt_a[SigReq]),
      .safe_state_gnt_i       (safe_state_gnt_a_i),
      .fault_cls_o            (fault_cls_a),
      .dmi_req_i              (dmi_req_a_i),
      .dmi_rsp_o              (dmi_rsp_a)
  );

  elm_core #(
      .Cfg        (Cfg),
      .axi_req_t  (axi_req_t),
      .axi_rsp_t  (axi_rsp_t),
      .snoop_req_t(snoop_req_t),
      .snoop_rsp_t(snoop_rsp_t),
      .dmi_req_t  (dmi_req_t),
      .dmi_rsp_t  (dmi_rsp_t)
  ) u_core_b (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_b_n),
      .clk_ref_i              (clk_ref_i),
      .hart_id_i              (hart_id_b),
      .boot_addr_i            (boot_addr_b),
      .axi_req_o              (axi_req_b),
      .axi_rsp_i              (axi_rsp_b),
      .snoop_req_i            (snoop_req_b),
      .snoop_rsp_o            (snoop_rsp_b),
      .irq_m_ext_i            (irq_b.m_ext),
      .irq_s_ext_i            (irq_b.s_ext),
      .irq_m_timer_i          (irq_b.m_timer),
      .irq_s_timer_i          (irq_b.s_timer),
      .irq_m_soft_i           (irq_b.m_soft),
      .irq_s_soft_i           (irq_b.s_soft),
      .time_i                 (time_b),
      .fault_corrected_o      (flt_b[SigCorr]),
      .fault_corrected_ack_i  (ref_in_b.corrected_ack),
      .fault_uncorrected_o    (flt_b[SigUncorr]),
      .fault_uncorrected_ack_i(ref_in_b.uncorrected_ack),
      .fault_fatal_o          (flt_b[SigFatal]),
      .fault_fatal_ack_i      (ref_in_b.fatal_ack),
      .safe_state_req_o       (flt_b[SigReq]),
      .safe_state_gnt_i       (ref_in_b.gnt),
      .fault_cls_o            (fault_cls_b),
      .dmi_req_i              (dmi_req_b),
      .dmi_rsp_o              (dmi_rsp_b)
  );

  // -----------------------------------------------------------------------------------------
  // Compare: core A's outputs delayed, core B's as they come (both registered in stage C0)
  // -----------------------------------------------------------------------------------------
  ls_out_t out_a, out_a_dly;

  assign out_a = '{
          axi_req: axi_req_a,
          snoop_rsp: snoop_rsp_a,
          dmi_rsp: dmi_rsp_a,
          fault_cls: fault_cls_a
      };

  elm_ls_delay #(
      .Depth (Delay),
      .data_t(ls_out_t)
  ) u_dly_out (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (out_a),
      .q_o   (out_a_dly)
  );

  // The compare starts with the checker's reset release: from then on the delayed outputs of
  // core A are those of its cycles out of reset (core B's outputs in reset, e.g. constant
  // readies, are not those of the delay line's reset value).
  logic cmp_en;

  assign cmp_en = lock_q && rst_b_n;

  // self-test: the first rising edge of ls_selftest_i after reset, in lock mode (one-shot)
  logic st_prev_q, st_done_q, inject;

  assign inject = cmp_en && ls_selftest_i && !st_prev_q && !st_done_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      st_prev_q <= 1'b0;
      st_done_q <= 1'b0;
    end else begin
      st_prev_q <= ls_selftest_i;
      st_done_q <= st_done_q || inject;
    end
  end

  logic [LsNumCoreGroups-1:0] grp_mis;

  elm_ls_compare #(
      .Cfg        (Cfg),
      .axi_req_t  (axi_req_t),
      .snoop_rsp_t(snoop_rsp_t),
      .dmi_rsp_t  (dmi_rsp_t)
  ) u_compare (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .en_i     (cmp_en),
      .inject_i (inject),
      .axi_a_i  (out_a_dly.axi_req),
      .axi_b_i  (axi_req_b),
      .snoop_a_i(out_a_dly.snoop_rsp),
      .snoop_b_i(snoop_rsp_b),
      .dmi_a_i  (out_a_dly.dmi_rsp),
      .dmi_b_i  (dmi_rsp_b),
      .cls_a_i  (out_a_dly.fault_cls),
      .cls_b_i  (fault_cls_b),
      .grp_mis_o(grp_mis)
  );

  logic ls_err, flt_mis_ref;
  logic corr_port, corr_a, corr_b, corr_both;

  elm_ls_record u_record (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .lock_i       (lock_q),
      .grp_mis_i    (grp_mis),
      .flt_mis_ref_i(flt_mis_ref),
      .mode_chg_i   (mode_chg),
      .inject_i     (inject),
      .corr_ref_i   ({corr_both, corr_b, corr_a}),
      .err_o        (ls_err),
      .status_o     (ls_status_o)
  );

  // The uncorrected and fatal levels are not compared: their four-phase outputs may coalesce an
  // event with an episode in one copy only (the lockstep chapter); their classes are compared
  // as counts above. The safe-state request (set once, held until reset, no acknowledge) stays
  // compared in the reference domain: it also carries the commit watchdog, a reference-domain
  // source without a count.
  logic ls_fatal, ls_req;
  logic [NumRefSig-1:0] ref_sig_a, ref_sig_b;

  assign ref_sig_a = {flt_a[SigReq], flt_a[SigCorr]};
  assign ref_sig_b = {flt_b[SigReq], flt_b[SigCorr]};

  elm_ls_ref #(
      .NumSig  (NumRefSig),
      .FaultTol(FaultTol)
  ) u_ref (
      .clk_ref_i  (clk_ref_i),
      .rst_ref_ni (rst_ref_n),
      .en_i       (lock_q),
      .err_i      (ls_err),
      .selftest_i (st_done_q),
      .sig_a_i    (ref_sig_a),
      .sig_b_i    (ref_sig_b),
      .fatal_ack_i(fault_fatal_ack_a_i),
      .corr_ack_i (fault_corrected_ack_a_i),
      .flt_mis_o  (flt_mis_ref),
      .corr_o     (corr_port),
      .corr_a_o   (corr_a),
      .corr_b_o   (corr_b),
      .corr_both_o(corr_both),
      .fatal_o    (ls_fatal),
      .req_o      (ls_req)
  );

  // -----------------------------------------------------------------------------------------
  // Outputs. After a lockstep error and the grant, port set A starts no new AXI (AR, AW, W) or
  // snoop response (CR, CD) handshake. A valid already shown without its ready stays up until
  // the handshake (neither AXI nor the snoop channel lets a master withdraw a valid), as in the
  // single-core safe-state block: iso_pend_q marks a channel whose port valid was high without
  // ready at the last edge. Core A holds valid and payload until ready, so only the valid is
  // gated.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned IsoAr = 0;
  localparam int unsigned IsoAw = 1;
  localparam int unsigned IsoW = 2;
  localparam int unsigned IsoCr = 3;
  localparam int unsigned IsoCd = 4;
  localparam int unsigned NumIso = 5;

  logic gnt_a, iso_q;
  logic [NumIso-1:0] iso_valid_int;  // core A's valids
  logic [NumIso-1:0] iso_ready;  // the port's readies
  logic [NumIso-1:0] iso_valid_out;  // the valids at port set A
  logic [NumIso-1:0] iso_pend_q;

  elm_sync u_sync_gnt (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (safe_state_gnt_a_i),
      .q_o   (gnt_a)
  );

  always_comb begin
    iso_valid_int[IsoAr] = axi_req_a.ar_valid;
    iso_valid_int[IsoAw] = axi_req_a.aw_valid;
    iso_valid_int[IsoW]  = axi_req_a.w_valid;
    iso_valid_int[IsoCr] = snoop_rsp_a.cr_valid;
    iso_valid_int[IsoCd] = snoop_rsp_a.cd_valid;
    iso_ready[IsoAr]     = axi_rsp_a_i.ar_ready;
    iso_ready[IsoAw]     = axi_rsp_a_i.aw_ready;
    iso_ready[IsoW]      = axi_rsp_a_i.w_ready;
    iso_ready[IsoCr]     = snoop_req_a_i.cr_ready;
    iso_ready[IsoCd]     = snoop_req_a_i.cd_ready;
  end

  assign iso_valid_out = iso_valid_int & ({NumIso{!iso_q}} | iso_pend_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      iso_q      <= 1'b0;
      iso_pend_q <= '0;
    end else begin
      iso_q      <= iso_q || (ls_err && gnt_a);
      iso_pend_q <= iso_valid_out & ~iso_ready;
    end
  end

  always_comb begin
    axi_req_a_o            = axi_req_a;
    snoop_rsp_a_o          = snoop_rsp_a;
    axi_req_a_o.ar_valid   = iso_valid_out[IsoAr];
    axi_req_a_o.aw_valid   = iso_valid_out[IsoAw];
    axi_req_a_o.w_valid    = iso_valid_out[IsoW];
    snoop_rsp_a_o.cr_valid = iso_valid_out[IsoCr];
    snoop_rsp_a_o.cd_valid = iso_valid_out[IsoCd];
  end

  // The Debug Module's port stays open after a lockstep error, for diagnosis.
  assign dmi_rsp_a_o           = dmi_rsp_a;
  // lock mode: one corrected event of either copy (elm_ls_ref); split mode: core A's output
  assign fault_corrected_a_o   = corr_port;
  assign fault_uncorrected_a_o = flt_a[SigUncorr];
  assign fault_fatal_a_o       = flt_a[SigFatal] || ls_fatal;
  assign safe_state_req_a_o    = flt_a[SigReq] || ls_req;

  // the checker's outputs never reach a port
  assign axi_req_b_o           = lock_q ? '0 : axi_req_b;
  assign snoop_rsp_b_o         = lock_q ? '0 : snoop_rsp_b;
  assign dmi_rsp_b_o           = lock_q ? '0 : dmi_rsp_b;
  assign fault_corrected_b_o   = !lock_q && flt_b[SigCorr];
  assign fault_uncorrected_b_o = !lock_q && flt_b[SigUncorr];
  assign fault_fatal_b_o       = !lock_q && flt_b[SigFatal];
  assign safe_state_req_b_o    = !lock_q && flt_b[SigReq];

`ifndef SYNTHESIS
  // the mode holds from reset to reset
  a_mode_static :
  assert property (@(posedge clk_i) disable iff (!rst_n || lock_ld_q) $stable(lock_q))
  else $error("elm_lockstep: the mode register changed outside reset");
  // in lock mode port set B is silent
  a_b_silent :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   lock_q |-> (axi_req_b_o == '0) && (snoop_rsp_b_o == '0) &&
                       (dmi_rsp_b_o == '0))
  else $error("elm_lockstep: the checker's outputs reached port set B");
  // isolated: no valid rises at port set A, and a valid shown stays until its handshake
  for (genvar c = 0; c < NumIso; c++) begin : gen_sva_iso
    a_iso_no_new :
    assert property (@(posedge clk_i) disable iff (!rst_n)
                     iso_q && !iso_pend_q[c] |-> !iso_valid_out[c])
    else $error("elm_lockstep: a new valid left the isolated port (channel %0d)", c);
    a_iso_hold :
    assert property (@(posedge clk_i) disable iff (!rst_n)
                     iso_valid_out[c] && !iso_ready[c] |=> iso_valid_out[c])
    else $error("elm_lockstep: a valid of port set A dropped before its ready (channel %0d)", c);
  end
`endif

endmodule
