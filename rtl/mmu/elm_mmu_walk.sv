// elm_mmu_walk: the page-table walkers of elm_mmu (Cfg.NumWalkers elm_ptw), the walk cache
// they share (elm_walk_cache, one lookup and one fill port per walker), the L2 TLB fill select
// (the lowest-numbered walker that offers one) and the arbiter of the D-cache atomic port.
// Walks: start_i[w] takes start_cmd_i[w] on an idle walker (busy_o low); done_o[w] pulses with
// the result (done_kind_o, done_ent_o). stale_evt_i (SFENCE.VMA or flush of this cycle) marks
// the walks stale, ctl_chg_i (the translation control changed) those that have not offered
// their L2 TLB fill; wc_flush_i (the flush, registered) flushes the walk cache.
// D-cache atomic port: a walker is chosen when the port is free and keeps it until its
// response (one request at a time, client tag DcaClient); valid/ready, request held until
// accepted. L2 TLB fill: valid/ready, held until taken or stale (elm_ptw).
// Error events: wc_err_o, one per walk-cache lookup port and one of its scrub.
module elm_mmu_walk
  import elm_pkg::*;
#(
    parameter elm_cfg_t   Cfg       = ElmCfgApplication,
    parameter logic [1:0] DcaClient = 2'd2,
    localparam int unsigned NW = Cfg.NumWalkers
) (
    // Clock and reset
    input  logic                       clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Flush or SFENCE.VMA: this cycle (walkers), registered (walk cache); PMP state
    input  logic                       stale_evt_i,
    input  logic                       ctl_chg_i,
    input  logic                       wc_flush_i,
    input  elm_pmp_state_t             pmp_i,
    // Walks: start, state, result
    input  logic             [NW-1:0]  start_i,
    input  elm_ptw_cmd_t     [NW-1:0]  start_cmd_i,
    output logic             [NW-1:0]  busy_o,
    output elm_ptw_cmd_t     [NW-1:0]  cmd_o,
    output logic             [NW-1:0]  stale_o,
    output logic             [NW-1:0]  done_o,
    output elm_tlb_fill_e    [NW-1:0]  done_kind_o,
    output elm_l2tlb_entry_t [NW-1:0]  done_ent_o,
    output logic             [NW-1:0]  cas_busy_o,
    // L2 TLB fill
    output logic                       l2_fill_valid_o,
    output elm_l2tlb_entry_t           l2_fill_o,
    input  logic                       l2_fill_ready_i,
    // D-cache atomic port (PTE reads, A/D compare-and-swap)
    output logic                       dca_req_valid_o,
    output elm_dca_req_t               dca_req_o,
    input  logic                       dca_req_ready_i,
    input  elm_dca_rsp_t               dca_rsp_i,
    // Walk-cache error events and fault injection
    output elm_err_event_t   [NW:0]    wc_err_o,
    input  elm_inj_t                   inj_wc_i,
    output logic                       inj_done_o
);

  localparam int unsigned WkrW = (NW > 1) ? $clog2(NW) : 1;

  if ((NW < 1) || (NW > MaxWalkers)) begin : gen_chk_walkers
    $fatal(1, "elm_mmu_walk: NumWalkers must be 1 to MaxWalkers");
  end

  logic [NW-1:0]                wc_lookup;
  logic [NW-1:0][VpnW-1:0]      wc_vpn;
  logic [NW-1:0][AsidW-1:0]     wc_asid;
  logic [NW-1:0]                wc_hit;
  logic [NW-1:0]                wc_level0;
  logic [NW-1:0][PageNumW-1:0]      wc_ppn;
  logic [NW-1:0]                wc_global;
  logic [NW-1:0]                wc_fill;
  logic [NW-1:0]                wc_fill_level0;
  logic [NW-1:0][PageNumW-1:0]      wc_fill_ppn;
  logic [NW-1:0]                wc_fill_global;
  logic [NW-1:0]                wk_dca_valid;
  elm_dca_req_t [NW-1:0]        wk_dca_req;
  logic [NW-1:0]                wk_dca_ready;
  logic [NW-1:0]                wk_dca_rsp_valid;
  logic [NW-1:0]                wk_l2_valid;
  elm_l2tlb_entry_t [NW-1:0]    wk_l2_ent;
  logic [NW-1:0]                wk_l2_ready;

  for (genvar w = 0; w < NW; w++) begin : gen_walker
    elm_ptw #(
        .Cfg(Cfg)
    ) u_ptw (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (start_i[w]),
        .cmd_i           (start_cmd_i[w]),
        .busy_o          (busy_o[w]),
        .cmd_o           (cmd_o[w]),
        .stale_o         (stale_o[w]),
        .stale_i         (stale_evt_i || (ctl_chg_i && !wk_l2_valid[w])),
        .pmp_i           (pmp_i),
        .wc_lookup_o     (wc_lookup[w]),
        .wc_vpn_o        (wc_vpn[w]),
        .wc_asid_o       (wc_asid[w]),
        .wc_hit_i        (wc_hit[w]),
        .wc_level0_i     (wc_level0[w]),
        .wc_ppn_i        (wc_ppn[w]),
        .wc_global_i     (wc_global[w]),
        .wc_fill_o       (wc_fill[w]),
        .wc_fill_level0_o(wc_fill_level0[w]),
        .wc_fill_ppn_o   (wc_fill_ppn[w]),
        .wc_fill_global_o(wc_fill_global[w]),
        .dca_valid_o     (wk_dca_valid[w]),
        .dca_req_o       (wk_dca_req[w]),
        .dca_ready_i     (wk_dca_ready[w]),
        .dca_rsp_valid_i (wk_dca_rsp_valid[w]),
        .dca_rsp_i       (dca_rsp_i),
        .l2_fill_valid_o (wk_l2_valid[w]),
        .l2_fill_o       (wk_l2_ent[w]),
        .l2_fill_ready_i (wk_l2_ready[w]),
        .done_o          (done_o[w]),
        .done_kind_o     (done_kind_o[w]),
        .done_entry_o    (done_ent_o[w]),
        .cas_busy_o      (cas_busy_o[w])
    );
  end

  elm_walk_cache #(
      .Cfg     (Cfg),
      .NumPorts(NW)
  ) u_walk_cache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(wc_lookup),
      .lookup_vpn_i  (wc_vpn),
      .lookup_asid_i (wc_asid),
      .hit_o         (wc_hit),
      .hit_level0_o  (wc_level0),
      .hit_ppn_o     (wc_ppn),
      .hit_global_o  (wc_global),
      .fill_valid_i  (wc_fill),
      .fill_vpn_i    (wc_vpn),
      .fill_level0_i (wc_fill_level0),
      .fill_ppn_i    (wc_fill_ppn),
      .fill_global_i (wc_fill_global),
      .fill_asid_i   (wc_asid),
      .flush_i       (wc_flush_i),
      .err_o         (wc_err_o),
      .inj_i         (inj_wc_i),
      .inj_done_o    (inj_done_o)
  );

  // L2 TLB fill: the lowest-numbered walker that offers one
  always_comb begin
    l2_fill_valid_o = 1'b0;
    l2_fill_o       = '0;
    wk_l2_ready     = '0;
    for (int w = NW - 1; w >= 0; w--) begin
      if (wk_l2_valid[w]) begin
        l2_fill_valid_o = 1'b1;
        l2_fill_o       = wk_l2_ent[w];
        wk_l2_ready     = '0;
        wk_l2_ready[w]  = l2_fill_ready_i;
      end
    end
  end

  // D-cache atomic port: a walker is chosen when the port is free and keeps it until its
  // response (one request at a time).
  logic            dca_busy_q;    // request presented or outstanding
  logic            dca_sent_q;    // accepted, response outstanding
  logic [WkrW-1:0] dca_owner_q;
  logic [WkrW-1:0] dca_pick;
  logic [WkrW-1:0] dca_owner;
  logic            dca_rsp_ours;

  always_comb begin
    dca_pick = '0;
    for (int w = NW - 1; w >= 0; w--) begin
      if (wk_dca_valid[w]) begin
        dca_pick = WkrW'(w);
      end
    end
  end

  assign dca_owner = dca_busy_q ? dca_owner_q : dca_pick;
  assign dca_req_valid_o = !dca_sent_q && wk_dca_valid[dca_owner];
  assign dca_rsp_ours = dca_rsp_i.valid && (dca_rsp_i.client == DcaClient);

  always_comb begin
    dca_req_o        = wk_dca_req[dca_owner];
    dca_req_o.client = DcaClient;
  end

  always_comb begin
    wk_dca_ready     = '0;
    wk_dca_rsp_valid = '0;
    wk_dca_ready[dca_owner] = dca_req_valid_o && dca_req_ready_i;
    wk_dca_rsp_valid[dca_owner_q] = dca_sent_q && dca_rsp_ours;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dca_busy_q  <= 1'b0;
      dca_sent_q  <= 1'b0;
      dca_owner_q <= '0;
    end else begin
      if (dca_sent_q && dca_rsp_ours) begin
        dca_busy_q <= 1'b0;
        dca_sent_q <= 1'b0;
      end else if (dca_req_valid_o) begin
        dca_busy_q  <= 1'b1;
        dca_owner_q <= dca_owner;
        dca_sent_q  <= dca_req_ready_i;
      end
    end
  end


`ifndef SYNTHESIS
  a_dca_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dca_req_valid_o && !dca_req_ready_i) |=> (dca_req_valid_o && $stable(
      dca_req_o
  )))
  else $error("elm_mmu_walk: D-cache request changed before it was accepted");

  a_dca_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dca_rsp_ours |-> dca_sent_q)
  else $error("elm_mmu_walk: D-cache response without a request");

`endif

endmodule
