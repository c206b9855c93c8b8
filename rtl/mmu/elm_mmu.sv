// elm_mmu: second level of translation behind the ITLB and the DTLB: the L2 TLB (elm_l2tlb),
// Cfg.NumWalkers walkers with the walk cache and the D-cache port (elm_mmu_walk) and the fill
// stage that computes PMP and PMA of each page (elm_phys_check) before a micro-TLB is filled.
// Misses (valid/ready; the ITLB has one outstanding, the DTLB one per address pipe) each own a
// request slot (1 + NumAddrPipes): identity misses go straight to the fill stage; a translated
// miss looks up the pipelined L2 TLB (one lookup a cycle, answer 3 cycles later, tagged with
// the slot), and on an L2 miss takes a free walker; a miss of a page that a walker is already
// walking waits for that walk; an A/D update miss always walks. Results pass the fill stage
// (elm_mmu_fill: F1 PMP and PMA of the page and of its 4 KB splinter, F2 registered fill),
// one per cycle. Slots share the L2 TLB, the walkers and the fill stage round-robin.
// Translation control, SFENCE.VMA and flush_i are registered at the input; SFENCE.VMA and
// flush_i flush the L2 TLB and the walk cache and make every request in flight stale: it ends
// in a retry answer and fills nothing; a change of the translation control makes the slots
// and walks stale too (no A/D update under another control). D-cache atomic port: one request
// at a time, shared by the walkers, client tag DcaClient. Error events of the L2 TLB, of each
// walk-cache port and of the walk-cache scrub are queued per source (elm_mmu_err) and leave
// on err_o one a cycle; the injection done pulses leave from registers of the arrays.
module elm_mmu
  import elm_pkg::*;
  import elm_isa_pkg::*;
#(
    parameter elm_cfg_t   Cfg       = ElmCfgApplication,
    parameter logic [1:0] DcaClient = 2'd2
) (
    input  logic             clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Translation control, flushes and PMP state from the commit unit
    input  elm_csr_ctrl_t    csr_ctrl_i,
    input  logic             flush_i,
    input  elm_sfence_t      sfence_i,
    input  elm_pmp_state_t   pmp_i,
    // ITLB miss and fill
    input  logic             itlb_miss_valid_i,
    input  elm_tlb_miss_t    itlb_miss_i,
    output logic             itlb_miss_ready_o,
    output elm_tlb_fill_t    itlb_fill_o,
    // DTLB miss and fill
    input  logic             dtlb_miss_valid_i,
    input  elm_tlb_miss_t    dtlb_miss_i,
    output logic             dtlb_miss_ready_o,
    output elm_tlb_fill_t    dtlb_fill_o,
    // D-cache atomic port (PTE reads, A/D compare-and-swap)
    output logic             dca_req_valid_o,
    output elm_dca_req_t     dca_req_o,
    input  logic             dca_req_ready_i,
    input  elm_dca_rsp_t     dca_rsp_i,
    // Error records, fault injection of the L2 TLB and the walk cache (done pulses: bit 0
    // L2 TLB, bit 1 walk cache), performance events
    output elm_err_event_t   err_o,
    input  elm_inj_t         inj_l2tlb_i,
    input  elm_inj_t         inj_wc_i,
    output logic [1:0]       inj_done_o,
    output logic             perf_itlb_miss_o,
    output logic             perf_dtlb_miss_o,
    output logic             perf_l2tlb_miss_o,
    output logic             perf_walk_o
);

  localparam int unsigned NW = Cfg.NumWalkers;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned NumSrc = 1 + NP;  // slot 0: ITLB, 1 to NP: DTLB (one per pipe)
  localparam int unsigned SrcW = $clog2(NumSrc);
  localparam int unsigned WkrW = (NW > 1) ? $clog2(NW) : 1;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_mmu: configuration does not fit the shared struct widths");
  end
  if ((NW < 1) || (NW > MaxWalkers)) begin : gen_chk_walkers
    $fatal(1, "elm_mmu: NumWalkers must be 1 to MaxWalkers");
  end
  if ((NP < 1) || (NP > 2)) begin : gen_chk_pipes
    $fatal(1, "elm_mmu: NumAddrPipes must be 1 or 2");
  end

  typedef enum logic [2:0] {
    SIdle,
    SNew,      // miss taken: identity fill, L2 TLB lookup, merge or walk
    SL2,       // L2 TLB lookup in flight (answer tagged with the slot index)
    SWalkReq,  // L2 TLB missed: merge with a walk of the same page or start a walker
    SWait,     // waiting for walker wkr_q
    SFill      // result ready for the fill stage
  } slot_e;

  // ---------------------------------------------------------------------------------------------
  // Input registers. The translation control, SFENCE.VMA and the PMP flush come from the commit
  // unit's logic; the slots, the L2 TLB and the walk cache act on them one cycle later, so
  // that none of them reaches the L2 TLB through the slot logic in the same cycle. This is
  // exact: a slot in SNew at cycle x holds a miss of a lookup made at x - 2 or earlier, and uses
  // the control of x - 1; a flush seen one cycle late still makes every request stale. Two
  // users keep the flush of its own cycle (stale_evt, a few loads each): the walkers, so that
  // a walk never starts an A/D compare-and-swap from a PTE it evaluates after the flush, and
  // the fill stage, so that no translation of before a flush reaches a micro-TLB after it.
  // ---------------------------------------------------------------------------------------------
  // The translation control fields the walks use
  typedef struct packed {
    priv_e       priv;
    logic        mprv;
    priv_e       mpp;
    logic        sum_bit;  // mstatus.SUM
    logic        mxr_bit;  // mstatus.MXR
    logic [15:0] satp_asid;
    logic [43:0] satp_ppn;
    logic [3:0]  satp_mode;  // compared only (a change makes the requests stale)
  } xlat_ctrl_t;

  xlat_ctrl_t    csr_q;
  elm_sfence_t   sfence_q;
  logic          flush_q;
  logic          stale_evt;    // flush or SFENCE.VMA in this cycle (walkers, fill stage)
  logic          stale_evt_q;  // the same, one cycle later (everything else)

  assign stale_evt = flush_i || sfence_i.valid;

  logic        sfence_valid_q;
  elm_sfence_t sfence_arg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q        <= 1'b0;
      sfence_valid_q <= 1'b0;
    end else begin
      flush_q        <= flush_i;
      sfence_valid_q <= sfence_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    csr_q.priv      <= csr_ctrl_i.priv;
    csr_q.mprv      <= csr_ctrl_i.mprv;
    csr_q.mpp       <= csr_ctrl_i.mpp;
    csr_q.sum_bit   <= csr_ctrl_i.sum;
    csr_q.mxr_bit   <= csr_ctrl_i.mxr;
    csr_q.satp_asid <= csr_ctrl_i.satp_asid;
    csr_q.satp_ppn  <= csr_ctrl_i.satp_ppn;
    csr_q.satp_mode <= csr_ctrl_i.satp_mode;
    if (sfence_i.valid) begin
      sfence_arg_q <= sfence_i;
    end
  end

  always_comb begin
    sfence_q       = sfence_arg_q;
    sfence_q.valid = sfence_valid_q;
  end

  assign stale_evt_q = flush_q || sfence_valid_q;

  // A change of the translation control (privilege, MPRV/MPP, SUM, MXR, satp mode, ASID, root)
  // makes the requests in flight stale, as a flush does for the slots and walkers (not for the
  // L2 TLB and the walk cache, whose entries carry their ASID): a walk takes its control from
  // csr_q when it starts, so a miss of the old control must not walk, or set A or D, under the
  // new one. ctl_chg_q is registered from two registered copies: a walk granted in the cycle
  // csr_q changes is marked stale in the next, long before its leaf can be evaluated.
  xlat_ctrl_t csr_prev_q;
  logic       ctl_chg_q;

  always_ff @(posedge clk_i) begin
    csr_prev_q <= csr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_chg_q <= 1'b0;
    end else begin
      ctl_chg_q <= (csr_q != csr_prev_q);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request slots: one for the ITLB, one per DTLB address pipe (the DTLB keeps one outstanding
  // miss per pipe and sends them on its one miss port; a DTLB miss takes the lowest idle DTLB
  // slot)
  // ---------------------------------------------------------------------------------------------
  logic             [NumSrc-1:0] in_valid;
  logic             [NumSrc-1:0] in_ready;

  slot_e            [NumSrc-1:0] st_q;
  slot_e            [NumSrc-1:0] st_d;
  elm_tlb_miss_t    [NumSrc-1:0] miss_q;
  logic             [NumSrc-1:0] stale_q;
  logic             [NumSrc-1:0] stale_now;  // stale, or a flush seen this cycle
  logic [NumSrc-1:0][WkrW-1:0]   wkr_q;
  logic [NumSrc-1:0][WkrW-1:0]   wkr_d;
  elm_tlb_fill_e    [NumSrc-1:0] res_kind_q;
  elm_tlb_fill_e    [NumSrc-1:0] res_kind_d;
  elm_l2tlb_entry_t [NumSrc-1:0] res_ent_q;
  elm_l2tlb_entry_t [NumSrc-1:0] res_ent_d;
  logic             [NumSrc-1:0] res_load;
  logic             [NumSrc-1:0] dslot_idle;

  always_comb begin
    dslot_idle = '0;
    for (int unsigned s = 1; s < NumSrc; s++) begin
      dslot_idle[s] = (st_q[s] == SIdle);
    end
    // the ITLB miss goes to slot 0, the DTLB miss to the lowest idle DTLB slot
    in_valid    = '0;
    in_valid[0] = itlb_miss_valid_i;
    for (int s = NumSrc - 1; s >= 1; s--) begin
      if (dslot_idle[s]) begin
        in_valid[NumSrc-1:1] = '0;
        in_valid[s] = dtlb_miss_valid_i;
      end
    end
  end
  assign itlb_miss_ready_o = (st_q[0] == SIdle);
  assign dtlb_miss_ready_o = |dslot_idle;

  for (genvar s = 0; s < NumSrc; s++) begin : gen_in_ready
    assign in_ready[s]  = (st_q[s] == SIdle);
    assign stale_now[s] = stale_q[s] || stale_evt_q || ctl_chg_q;
  end

  // Walkers (declared here for the merge compare)
  logic         [NW-1:0] wk_busy;
  elm_ptw_cmd_t [NW-1:0] wk_cmd;
  logic         [NW-1:0] wk_stale;
  logic         [NW-1:0] wk_done;
  elm_tlb_fill_e    [NW-1:0] wk_done_kind;
  elm_l2tlb_entry_t [NW-1:0] wk_done_ent;
  logic         [NW-1:0] wk_start;
  elm_ptw_cmd_t [NW-1:0] wk_start_cmd;
  logic         [NW-1:0] wk_cas_busy;

  // Merge: a walker walking the same page for another miss (not an A/D update, not stale)
  logic [NumSrc-1:0][NW-1:0] merge_hit;
  logic [NumSrc-1:0]         merge_any;
  logic [NumSrc-1:0][WkrW-1:0] merge_idx;

  for (genvar s = 0; s < NumSrc; s++) begin : gen_merge
    always_comb begin
      merge_any[s] = 1'b0;
      merge_idx[s] = '0;
      for (int w = NW - 1; w >= 0; w--) begin
        merge_hit[s][w] = wk_busy[w] && !wk_done[w] && !wk_stale[w] && !wk_cmd[w].ad_update &&
            !miss_q[s].ad_update && (wk_cmd[w].vpn == miss_q[s].page[VpnW-1:0]) &&
            (wk_cmd[w].asid == csr_q.satp_asid);
        if (merge_hit[s][w]) begin
          merge_any[s] = 1'b1;
          merge_idx[s] = WkrW'(w);
        end
      end
    end
  end

  // Requests toward the shared resources
  logic [NumSrc-1:0] want_l2;
  logic [NumSrc-1:0] want_walk;
  logic [NumSrc-1:0] want_fill;
  logic [NumSrc-1:0] gnt_l2;
  logic [NumSrc-1:0] gnt_walk;
  logic [NumSrc-1:0] gnt_fill;
  logic [NumSrc-1:0][WkrW-1:0] gnt_wkr;
  logic [SrcW-1:0]   prio_q;     // slot with the first priority (round-robin)
  logic [NumSrc-1:0][SrcW-1:0] order;  // slots in priority order, prio_q first

  always_comb begin
    for (int unsigned k = 0; k < NumSrc; k++) begin
      order[k] = (32'(prio_q) + k >= NumSrc) ? SrcW'(32'(prio_q) + k - NumSrc)
                                             : SrcW'(32'(prio_q) + k);
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : gen_want
    assign want_l2[s] = (st_q[s] == SNew) && !stale_now[s] && !miss_q[s].ident &&
        !miss_q[s].ad_update && !merge_any[s];
    assign want_walk[s] = !stale_now[s] && !merge_any[s] &&
        (((st_q[s] == SNew) && !miss_q[s].ident && miss_q[s].ad_update) ||
         (st_q[s] == SWalkReq));
    assign want_fill[s] = (st_q[s] == SFill);
  end

  // ---------------------------------------------------------------------------------------------
  // L2 TLB: pipelined, one lookup a cycle (the slot first in priority order that wants one),
  // answered three cycles later with the slot index as its tag
  // ---------------------------------------------------------------------------------------------
  logic             l2_req_valid;
  logic             l2_req_ready;
  logic [SrcW-1:0]  l2_sel;
  logic             l2_rsp_valid;
  logic [SrcW-1:0]  l2_rsp_tag;
  logic             l2_rsp_hit;
  elm_l2tlb_entry_t l2_rsp_ent;
  logic             l2_fill_valid;
  logic             l2_fill_ready;
  elm_l2tlb_entry_t l2_fill_ent;
  elm_err_event_t   l2_err;

  always_comb begin
    l2_sel = '0;
    for (int k = NumSrc - 1; k >= 0; k--) begin
      if (want_l2[order[k]]) begin
        l2_sel = order[k];
      end
    end
  end

  assign l2_req_valid = |want_l2;

  always_comb begin
    gnt_l2 = '0;
    gnt_l2[l2_sel] = l2_req_valid && l2_req_ready;
  end

  elm_l2tlb #(
      .Cfg (Cfg),
      .TagW(SrcW)
  ) u_l2tlb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (l2_req_valid),
      .req_ready_o (l2_req_ready),
      .req_vpn_i   (miss_q[l2_sel].page[VpnW-1:0]),
      .req_asid_i  (csr_q.satp_asid),
      .req_tag_i   (l2_sel),
      .rsp_valid_o (l2_rsp_valid),
      .rsp_tag_o   (l2_rsp_tag),
      .rsp_hit_o   (l2_rsp_hit),
      .rsp_entry_o (l2_rsp_ent),
      .fill_valid_i(l2_fill_valid),
      .fill_ready_o(l2_fill_ready),
      .fill_entry_i(l2_fill_ent),
      .flush_i     (flush_q),
      .sfence_i    (sfence_q),
      .err_o       (l2_err),
      .inj_i       (inj_l2tlb_i),
      .inj_done_o  (inj_done_o[0])
  );

  // ---------------------------------------------------------------------------------------------
  // Walker assignment: in priority order, each slot that wants a walk takes the lowest free
  // walker.
  // ---------------------------------------------------------------------------------------------
  elm_ptw_cmd_t [NumSrc-1:0] src_cmd;

  for (genvar s = 0; s < NumSrc; s++) begin : gen_cmd
    always_comb begin
      src_cmd[s]           = '0;
      src_cmd[s].vpn       = miss_q[s].page[VpnW-1:0];
      src_cmd[s].asid      = csr_q.satp_asid;
      src_cmd[s].root      = csr_q.satp_ppn;
      src_cmd[s].access    = miss_q[s].access;
      src_cmd[s].eff_priv  = csr_q.priv;
      if ((s != 0) && csr_q.mprv) begin
        src_cmd[s].eff_priv = csr_q.mpp;
      end
      src_cmd[s].sum       = csr_q.sum_bit;
      src_cmd[s].mxr       = csr_q.mxr_bit;
      // A may be set speculatively for a fetch; data accesses update only at the ROB head
      src_cmd[s].ad_allow  = (s == 0) || miss_q[s].at_head || miss_q[s].ad_update;
      src_cmd[s].ad_update = miss_q[s].ad_update;
    end
  end

  always_comb begin
    logic [NW-1:0]   free;
    logic [SrcW-1:0] src;
    free         = ~wk_busy;
    gnt_walk     = '0;
    gnt_wkr      = '0;
    wk_start     = '0;
    wk_start_cmd = '0;
    for (int unsigned k = 0; k < NumSrc; k++) begin
      src = order[k];
      for (int unsigned w = 0; w < NW; w++) begin
        if (want_walk[src] && !gnt_walk[src] && free[w]) begin
          gnt_walk[src]   = 1'b1;
          gnt_wkr[src]    = WkrW'(w);
          free[w]         = 1'b0;
          wk_start[w]     = 1'b1;
          wk_start_cmd[w] = src_cmd[src];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot state machines
  // ---------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NumSrc; s++) begin : gen_slot
    logic l2_ans;

    assign l2_ans = l2_rsp_valid && (l2_rsp_tag == SrcW'(s));

    always_comb begin
      st_d[s]       = st_q[s];
      wkr_d[s]      = wkr_q[s];
      res_kind_d[s] = res_kind_q[s];
      res_ent_d[s]  = res_ent_q[s];
      res_load[s]   = 1'b0;
      case (st_q[s])
        SIdle: begin
          if (in_valid[s]) begin
            st_d[s] = SNew;
          end
        end
        SNew, SWalkReq: begin
          if (stale_now[s]) begin
            res_kind_d[s] = FillRetry;
            res_load[s]   = 1'b1;
            st_d[s]       = SFill;
          end else if ((st_q[s] == SNew) && miss_q[s].ident) begin
            res_kind_d[s] = FillEntry;
            res_load[s]   = 1'b1;
            st_d[s]       = SFill;
          end else if (merge_any[s]) begin
            wkr_d[s] = merge_idx[s];
            st_d[s]  = SWait;
          end else if (gnt_walk[s]) begin
            wkr_d[s] = gnt_wkr[s];
            st_d[s]  = SWait;
          end else if (gnt_l2[s]) begin
            st_d[s] = SL2;
          end
        end
        SL2: begin
          if (l2_ans) begin
            if (stale_now[s]) begin
              res_kind_d[s] = FillRetry;
              res_load[s]   = 1'b1;
              st_d[s]       = SFill;
            end else if (l2_rsp_hit) begin
              res_kind_d[s] = FillEntry;
              res_ent_d[s]  = l2_rsp_ent;
              res_load[s]   = 1'b1;
              st_d[s]       = SFill;
            end else begin
              st_d[s] = SWalkReq;
            end
          end
        end
        SWait: begin
          if (wk_done[wkr_q[s]]) begin
            res_kind_d[s] = stale_now[s] ? FillRetry : wk_done_kind[wkr_q[s]];
            res_ent_d[s]  = wk_done_ent[wkr_q[s]];
            res_load[s]   = 1'b1;
            st_d[s]       = SFill;
          end
        end
        SFill: begin
          if (gnt_fill[s]) begin
            st_d[s] = SIdle;
          end
        end
        default: st_d[s] = SIdle;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        st_q[s]    <= SIdle;
        stale_q[s] <= 1'b0;
      end else begin
        st_q[s] <= st_d[s];
        if (st_q[s] == SIdle) begin
          stale_q[s] <= 1'b0;
        end else if (stale_evt_q || ctl_chg_q) begin
          stale_q[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid[s] && in_ready[s]) begin
        miss_q[s] <= (s == 0) ? itlb_miss_i : dtlb_miss_i;
      end
      wkr_q[s] <= wkr_d[s];
      if (res_load[s]) begin
        res_kind_q[s] <= res_kind_d[s];
        res_ent_q[s]  <= res_ent_d[s];
      end
    end
  end

  // Round-robin: the first priority moves on when its slot is granted something or wants
  // nothing, so a slot that waits keeps it until it is served
  logic prio_move;

  assign prio_move = gnt_l2[prio_q] || gnt_walk[prio_q] || gnt_fill[prio_q] ||
      !(want_l2[prio_q] || want_walk[prio_q] || want_fill[prio_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else if (prio_move) begin
      prio_q <= (prio_q == SrcW'(NumSrc - 1)) ? '0 : prio_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Walkers, walk cache, L2 TLB fill select, D-cache atomic port (elm_mmu_walk)
  // ---------------------------------------------------------------------------------------------
  elm_err_event_t [NW:0] wc_err;  // walk-cache lookup ports, then its scrub

  elm_mmu_walk #(
      .Cfg      (Cfg),
      .DcaClient(DcaClient)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stale_evt_i    (stale_evt),
      .ctl_chg_i      (ctl_chg_q),
      .wc_flush_i     (stale_evt_q),
      .pmp_i          (pmp_i),
      .start_i        (wk_start),
      .start_cmd_i    (wk_start_cmd),
      .busy_o         (wk_busy),
      .cmd_o          (wk_cmd),
      .stale_o        (wk_stale),
      .done_o         (wk_done),
      .done_kind_o    (wk_done_kind),
      .done_ent_o     (wk_done_ent),
      .cas_busy_o     (wk_cas_busy),
      .l2_fill_valid_o(l2_fill_valid),
      .l2_fill_o      (l2_fill_ent),
      .l2_fill_ready_i(l2_fill_ready),
      .dca_req_valid_o(dca_req_valid_o),
      .dca_req_o      (dca_req_o),
      .dca_req_ready_i(dca_req_ready_i),
      .dca_rsp_i      (dca_rsp_i),
      .wc_err_o       (wc_err),
      .inj_wc_i       (inj_wc_i),
      .inj_done_o     (inj_done_o[1])
  );

  // ---------------------------------------------------------------------------------------------
  // Fill stage (elm_mmu_fill): one slot result per cycle
  // ---------------------------------------------------------------------------------------------
  logic [SrcW-1:0] fill_sel;

  always_comb begin
    fill_sel = '0;
    for (int k = NumSrc - 1; k >= 0; k--) begin
      if (want_fill[order[k]]) begin
        fill_sel = order[k];
      end
    end
  end

  always_comb begin
    gnt_fill = '0;
    gnt_fill[fill_sel] = |want_fill;
  end

  elm_mmu_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (|want_fill),
      .src_i      (fill_sel != '0),
      .stale_i    (stale_now[fill_sel]),
      .kind_i     (res_kind_q[fill_sel]),
      .miss_i     (miss_q[fill_sel]),
      .entry_i    (res_ent_q[fill_sel]),
      .stale_evt_i(stale_evt || stale_evt_q),
      .pmp_i      (pmp_i),
      .itlb_fill_o(itlb_fill_o),
      .dtlb_fill_o(dtlb_fill_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Errors and performance events
  // ---------------------------------------------------------------------------------------------
  // Every source reports through its own queue: events of one cycle leave one after another.
  elm_mmu_err #(
      .NumSrc(2 + NW),
      .Depth (4)
  ) u_err (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .err_i ({wc_err, l2_err}),
      .err_o (err_o)
  );

  assign perf_itlb_miss_o  = itlb_miss_valid_i && itlb_miss_ready_o;
  assign perf_dtlb_miss_o  = dtlb_miss_valid_i && dtlb_miss_ready_o;
  assign perf_l2tlb_miss_o = l2_rsp_valid && !l2_rsp_hit;
  assign perf_walk_o       = |wk_start;

  logic unused_mmu;
  assign unused_mmu = ^{wk_cas_busy, csr_ctrl_i.tvm, csr_ctrl_i.tw, csr_ctrl_i.tsr,
                        csr_ctrl_i.fs, csr_ctrl_i.frm};

`ifndef SYNTHESIS
  a_itlb_miss_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (itlb_miss_valid_i && !itlb_miss_ready_o) |=> itlb_miss_valid_i)
  else $error("elm_mmu: ITLB miss request withdrawn before it was accepted");

  a_dtlb_miss_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dtlb_miss_valid_i && !dtlb_miss_ready_o) |=> dtlb_miss_valid_i)
  else $error("elm_mmu: DTLB miss request withdrawn before it was accepted");

  a_l2_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_rsp_valid |-> (st_q[l2_rsp_tag] == SL2))
  else $error("elm_mmu: L2 TLB response without a lookup");

  a_l2_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (l2_req_valid && l2_req_ready) |-> (st_q[l2_sel] == SNew))
  else $error("elm_mmu: L2 TLB lookup of a slot that is not new");

  a_dtlb_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_valid[NumSrc-1:1]))
  else $error("elm_mmu: a DTLB miss offered to two slots");

  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wk_start & wk_busy) == '0)
  else $error("elm_mmu: walk started on a busy walker");
`endif

endmodule
