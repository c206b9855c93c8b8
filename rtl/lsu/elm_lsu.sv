// elm_lsu: load-store unit.
// Load queue (elm_ldq) and store queue (elm_stq, its committed part the store buffer),
// allocated at dispatch in program order; Cfg.NumAddrPipes address pipes (elm_lsu_pipe:
// M0 address add and D-cache index, M1 DTLB lookup and store-queue search, M2 tag, forwarding
// merge, align; write-back in M0 + 3); the data TLB u_dtlb with one port per pipe; replay and
// write-back slot picks that reserve issue slots through mem_block_o (elm_lsu_replay);
// device accesses at the ROB head (elm_lsu_device); LR/SC/AMOs at the ROB head through the
// D-cache atomic port (elm_lsu_amo); store-buffer drain into the D-cache.
// Completion ports: one per address pipe (loads in M3) and the last one for the unit's own
// completions (stores, refetch reports), oldest first; a pending report goes before stores.
// No completion port carries the kill of its own cycle: the ROB drops a completion of an entry
// that the mispredict of that cycle kills, and every port has the kill of the cycle before.
// mem_block_o[p] in cycle t: the issue unit selects nothing for pipe p in t+1, so no
// mem_issue_i[p] arrives in t+3 (that slot carries a replay or a refill write-back).
// Loads wake their consumers in M0 (ld_wakeup_o) and cancel in M2 (ld_cancel_o) when they
// will not write back in M0 + 3.
module elm_lsu
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Dispatch: allocate load/store queue entries (uops with fu FuLd, FuSt, FuAmo)
    input  elm_uop_t        [Cfg.DecodeWidth-1:0]    dis_uop_i,
    input  logic            [Cfg.DecodeWidth-1:0]    dis_valid_i,
    output elm_ldq_idx_t                             ldq_tail_o,
    output logic            [LdqIdxW:0]              ldq_free_o,
    output elm_stq_idx_t                             stq_tail_o,
    output logic            [StqIdxW:0]              stq_free_o,
    // Issue (M0) after register read
    input  elm_mem_issue_t  [Cfg.NumAddrPipes-1:0]   mem_issue_i,
    input  elm_std_issue_t                           std_issue_i,
    output logic            [Cfg.NumAddrPipes-1:0]   mem_block_o,   // no select for pipe next
    // Store-set prediction of the previous cycle's dispatch slots (memory issue queue wait)
    output elm_ssp_iq_pred_t [Cfg.DecodeWidth-1:0]   ssp_iq_pred_o,
    // Speculative load wakeup (M0), cancel (M2), write-back (M0 + 3) and completion
    output elm_wakeup_t     [Cfg.NumAddrPipes-1:0]   ld_wakeup_o,
    output elm_wakeup_t     [Cfg.NumAddrPipes-1:0]   ld_cancel_o,
    output elm_wb_t         [Cfg.NumAddrPipes-1:0]   ld_wb_o,
    output elm_complete_t   [Cfg.NumAddrPipes:0]     complete_o,
    // DTLB control: full flush (PMP change) and SFENCE.VMA
    input  elm_csr_ctrl_t                            csr_ctrl_i,
    input  logic                                     tlb_flush_i,
    input  elm_sfence_t                              tlb_sfence_i,
    // DTLB miss toward the MMU, its fill, and the DTLB's parity error record
    output logic                                     dtlb_miss_valid_o,
    output elm_tlb_miss_t                            dtlb_miss_o,
    input  logic                                     dtlb_miss_ready_i,
    input  elm_tlb_fill_t                            dtlb_fill_i,
    output elm_err_event_t                           dtlb_err_o,
    input  elm_inj_t                                 dtlb_inj_i,   // DTLB fault injection
    output logic                                     dtlb_inj_done_o,
    // D-cache load pipes, refill beats and committed stores
    output elm_dc_ld_req_t  [Cfg.NumAddrPipes-1:0]   dc_ld_req_o,
    output elm_dc_ld_tag_t  [Cfg.NumAddrPipes-1:0]   dc_ld_tag_o,
    input  elm_dc_ld_rsp_t  [Cfg.NumAddrPipes-1:0]   dc_ld_rsp_i,
    input  elm_dc_refill_t                           dc_refill_i,
    output logic [Cfg.NumAddrPipes-1:0][PaddrW-PageOffW-1:0] dc_ld_vpage_o,  // M2: VA [55:12]
    // D-cache prefetcher's next-page lookup in an idle DTLB slot; answer one cycle later
    input  logic                                     pf_xlat_valid_i,
    input  logic            [63:0]                   pf_xlat_vaddr_i,
    output logic                                     pf_xlat_ready_o,
    output logic                                     pf_xlat_rsp_valid_o,
    output logic                                     pf_xlat_rsp_ok_o,   // hit, may be read
    output logic            [PaddrW-PageOffW-1:0]    pf_xlat_rsp_page_o,
    output logic                                     pf_xlat_flush_o,    // translations dropped
    output logic                                     dc_st_valid_o,
    output elm_dc_st_req_t                           dc_st_req_o,
    input  logic                                     dc_st_ready_i,
    input  logic                                     dc_st_idle_i,   // merge buffer empty
    // Snoop invalidation seen by the D-cache (load-load ordering)
    input  logic                                     snoop_inv_valid_i,
    input  logic            [PaddrW-1:LineOffW]      snoop_inv_line_i,
    // A/D update of the MMU accepted by the D-cache's atomic port: it writes a word that a
    // drained store kept as a forwarding source may hold (the kept stores are released)
    input  logic                                     dca_ext_wr_i,
    // Device accesses through the bus interface unit
    output logic                                     dev_req_valid_o,
    output elm_biu_req_t                             dev_req_o,
    input  logic                                     dev_req_ready_i,
    input  elm_biu_rsp_t                             dev_rsp_i,
    // D-cache atomic port (LR, SC, AMOs at the ROB head) and reservation clear on flushes
    output logic                                     dca_req_valid_o,
    output elm_dca_req_t                             dca_req_o,
    input  logic                                     dca_req_ready_i,
    input  elm_dca_rsp_t                             dca_rsp_i,
    output logic                                     dca_resv_clear_o,
    // Commit
    input  elm_retire_t     [Cfg.CommitWidth-1:0]    retire_i,
    input  elm_rob_idx_t                             rob_head_i,
    output logic                                     sb_empty_o,
    output logic                                     dev_ld_pending_o,
    // Load and store address triggers: trigger state in, oldest fire record out
    input  elm_lsu_trig_cfg_t                        trig_cfg_i,
    output elm_lsu_trig_rec_t                        trig_rec_o,
    // Branch resolution and commit flush
    input  elm_br_update_t                           br_update_i,
    input  elm_flush_t                               flush_i
);

  import elm_isa_pkg::*;
  import elm_lsu_pkg::*;

  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned NL = Cfg.LdqEntries;
  localparam int unsigned NS = Cfg.StqEntries;
  localparam int unsigned LIdxW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned SIdxW = (NS > 1) ? $clog2(NS) : 1;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_lsu: configuration does not fit the shared struct widths");
  end
  if (Cfg.DcacheMshrs > (1 << MshrIdW)) begin : gen_chk_mshr
    $fatal(1, "elm_lsu: DcacheMshrs exceeds the MSHR identifier width");
  end

  // ---------------------------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------------------------
  lsu_lq_entry_t [NL-1:0] lq_entries;
  logic [NL-1:0] lq_valid;
  logic [NL-1:0] lq_slot_req;
  elm_ldq_idx_t lq_head;
  lsu_sq_entry_t [NS-1:0] sq_entries;
  logic [NS-1:0] sq_valid;
  logic [NS-1:0] sq_fwd_valid;
  elm_stq_idx_t sq_keep;
  logic [NS-1:0] sq_slot_req;
  elm_stq_idx_t sq_head;
  elm_stq_idx_t sq_cmt;
  elm_stq_idx_t sq_tail;
  lsu_lq_upd_t [NP-1:0] lq_upd;
  lsu_sq_upd_t [NP-1:0] sq_upd;
  lsu_sq_upd_t [NP-1:0] sq_byp;
  lsu_st_chk_t [NP-1:0] st_chk;
  lsu_inject_t [NP-1:0] pick;
  lsu_inject_t [NP-1:0] inject_next;
  lsu_sq_event_t std_evt;
  lsu_sq_event_t drain_evt;
  elm_tlb_req_t [NP-1:0] tlb_req;
  elm_tlb_req_t [NP-1:0] pipe_tlb_req;
  logic [NP-1:0] pf_slot;
  logic [NP-1:0] pipe_slot_busy;
  elm_tlb_rsp_t [NP-1:0] tlb_rsp;
  elm_rob_idx_t [NP-1:0] tlb_rob_idx;
  logic [NP-1:0] tlb_at_head;
  logic sb_empty;
  logic dev_ld_sent;
  logic dev_st_sent;
  logic dev_ld_done;
  logic dev_st_done;
  logic [LdqIdxW-1:0] dev_idx;
  lsu_row_t dev_rdata;
  logic dev_err;
  logic dev_pending;
  logic amo_sent;
  logic amo_done;
  logic [XLEN-1:0] amo_data;
  logic amo_exc;
  exc_cause_e amo_cause;
  logic amo_pending;
  lsu_ssp_pred_t [Cfg.DecodeWidth-1:0] ssp_pred;
  lsu_ssp_train_t ssp_train;
  logic rpt_valid;
  elm_rob_idx_t rpt_rob_idx;
  elm_br_mask_t rpt_br_mask;
  logic rpt_take;
  logic st_cmpl_valid;
  elm_complete_t st_cmpl;
  elm_br_mask_t st_cmpl_br_mask;
  logic st_cmpl_take;

  lsu_br_t br;
  logic flush;
  logic unused_inputs;

  assign br.kill = br_update_i.valid && br_update_i.mispredict;
  assign br.clear = br_update_i.valid;
  assign br.ckpt = br_update_i.ckpt;
  assign flush = flush_i.valid;
  // Fields of the branch update and flush that only the front end and the ROB use.
  assign unused_inputs = ^{br_update_i.rob_idx, br_update_i.taken, br_update_i.target,
                           br_update_i.pc, br_update_i.is_rvc, br_update_i.cf, flush_i.pc,
                           st_cmpl.valid, st_cmpl.refetch, st_cmpl.fflags,
                           csr_ctrl_i};
  assign stq_tail_o = sq_tail;
  assign sb_empty_o = sb_empty;

  // ---------------------------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------------------------
  elm_ldq #(
      .Cfg(Cfg)
  ) u_ldq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dis_uop_i        (dis_uop_i),
      .dis_valid_i      (dis_valid_i),
      .tail_o           (ldq_tail_o),
      .free_o           (ldq_free_o),
      .entries_o        (lq_entries),
      .valid_o          (lq_valid),
      .head_o           (lq_head),
      .slot_req_o       (lq_slot_req),
      .pred_i           (ssp_pred),
      .train_o          (ssp_train),
      .sq_addr_i        (sq_upd),
      .upd_i            (lq_upd),
      .pick_i           (pick),
      .st_chk_i         (st_chk),
      .stq_head_i       (sq_head),
      .dc_refill_i      (dc_refill_i),
      .std_evt_i        (std_evt),
      .drain_evt_i      (drain_evt),
      .amo_sent_i       (amo_sent),
      .amo_done_i       (amo_done),
      .amo_data_i       (amo_data),
      .amo_exc_i        (amo_exc),
      .amo_cause_i      (amo_cause),
      .dev_sent_i       (dev_ld_sent),
      .dev_idx_i        (dev_idx),
      .dev_done_i       (dev_ld_done),
      .dev_data_i       (dev_rdata),
      .dev_err_i        (dev_err),
      .snoop_inv_valid_i(snoop_inv_valid_i),
      .snoop_inv_line_i (snoop_inv_line_i),
      .rpt_valid_o      (rpt_valid),
      .rpt_rob_idx_o    (rpt_rob_idx),
      .rpt_br_mask_o    (rpt_br_mask),
      .rpt_take_i       (rpt_take),
      .retire_i         (retire_i),
      .br_i             (br),
      .flush_i          (flush)
  );

  elm_stq #(
      .Cfg(Cfg)
  ) u_stq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dis_uop_i     (dis_uop_i),
      .dis_valid_i   (dis_valid_i),
      .tail_o        (sq_tail),
      .free_o        (stq_free_o),
      .entries_o     (sq_entries),
      .valid_o       (sq_valid),
      .fwd_valid_o   (sq_fwd_valid),
      .keep_o        (sq_keep),
      .head_o        (sq_head),
      .cmt_o         (sq_cmt),
      .slot_req_o    (sq_slot_req),
      .upd_i         (sq_upd),
      .pick_i        (pick),
      .std_issue_i   (std_issue_i),
      .std_evt_o     (std_evt),
      .dc_st_valid_o (dc_st_valid_o),
      .dc_st_req_o   (dc_st_req_o),
      .dc_st_ready_i (dc_st_ready_i),
      .dc_st_idle_i  (dc_st_idle_i),
      .snoop_inv_i   (snoop_inv_valid_i),
      .ext_wr_i      (dca_ext_wr_i),
      .drain_evt_o   (drain_evt),
      .sb_empty_o    (sb_empty),
      .dev_sent_i    (dev_st_sent),
      .dev_idx_i     (dev_idx[StqIdxW-1:0]),
      .dev_done_i    (dev_st_done),
      .dev_err_i     (dev_err),
      .cmpl_valid_o  (st_cmpl_valid),
      .cmpl_o        (st_cmpl),
      .cmpl_br_mask_o(st_cmpl_br_mask),
      .cmpl_take_i   (st_cmpl_take),
      .st_chk_i      (st_chk),
      .retire_i      (retire_i),
      .br_i          (br),
      .flush_i       (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Store-set dependence prediction
  // ---------------------------------------------------------------------------------------------
  elm_lsu_ssp #(
      .Cfg(Cfg)
  ) u_ssp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dis_uop_i  (dis_uop_i),
      .dis_valid_i(dis_valid_i),
      .pred_o     (ssp_pred),
      .iq_pred_o  (ssp_iq_pred_o),
      .train_i    (ssp_train),
      .flush_i    (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Replay and write-back slots
  // ---------------------------------------------------------------------------------------------
  elm_lsu_replay #(
      .Cfg(Cfg)
  ) u_replay (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lq_req_i    (lq_slot_req),
      .lq_entries_i(lq_entries),
      .lq_head_i   (lq_head),
      .sq_req_i    (sq_slot_req),
      .sq_entries_i(sq_entries),
      .sq_head_i   (sq_head),
      .pick_o      (pick),
      .mem_block_o (mem_block_o),
      .inject_next_o(inject_next),
      .flush_i     (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Data TLB and address pipes
  // ---------------------------------------------------------------------------------------------
  elm_tlb #(
      .Cfg     (Cfg),
      .Entries (Cfg.DtlbEntries),
      .NumPorts(NP),
      .IsInstr (1'b0)
  ) u_dtlb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_ctrl_i  (csr_ctrl_i),
      .flush_i     (tlb_flush_i),
      .sfence_i    (tlb_sfence_i),
      .req_i       (tlb_req),
      .at_head_i   (tlb_at_head),
      .rsp_o       (tlb_rsp),
      .miss_valid_o(dtlb_miss_valid_o),
      .miss_o      (dtlb_miss_o),
      .miss_ready_i(dtlb_miss_ready_i),
      .fill_i      (dtlb_fill_i),
      .err_o       (dtlb_err_o),
      .inj_i       (dtlb_inj_i),
      .inj_done_o  (dtlb_inj_done_o)
  );

  // A/D bits are set only for the access at the ROB head (never for a prefetch lookup)
  for (genvar p = 0; p < NP; p++) begin : gen_tlb_head
    assign tlb_at_head[p] = (tlb_rob_idx[p] == rob_head_i) && !pf_slot[p];
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch translation: the D-cache prefetcher's next-page lookup takes a DTLB port whose
  // pipe has no lookup uop in M1 (the highest such port: pipe 0 keeps the first claim on the
  // DTLB's miss register), so it never delays a demand lookup. The choice comes from
  // registers only (M1 valid and kind, the prefetcher's request), so the address multiplexer
  // in front of the DTLB CAM does not wait for the branch kill. The answer is the port's
  // registered response in the next cycle: ok only for a hit without fault whose PMA is
  // cacheable, readable and not a device (the entry's permissions, PMP and PMA for a load);
  // anything else is dropped by the prefetcher. No fault or record reaches the pipe: its M2
  // stage is empty in that cycle.
  // ---------------------------------------------------------------------------------------------
  logic [NP-1:0] pf_slot_q;
  elm_tlb_rsp_t pf_rsp;

  always_comb begin
    pf_slot = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (pf_xlat_valid_i && !pipe_slot_busy[p]) begin
        pf_slot = '0;
        pf_slot[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : gen_pf_slot
    always_comb begin
      tlb_req[p] = pipe_tlb_req[p];
      if (pf_slot[p]) begin
        tlb_req[p].valid  = 1'b1;
        tlb_req[p].vaddr  = pf_xlat_vaddr_i;
        tlb_req[p].access = AccLoad;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_slot_q <= '0;
    end else begin
      pf_slot_q <= pf_slot;
    end
  end

  always_comb begin
    pf_rsp = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (pf_slot_q[p]) begin
        pf_rsp = tlb_rsp[p];
      end
    end
  end

  assign pf_xlat_ready_o     = |pf_slot;
  assign pf_xlat_rsp_valid_o = |pf_slot_q;
  assign pf_xlat_rsp_ok_o    = pf_rsp.valid && pf_rsp.hit && !pf_rsp.page_fault &&
                               !pf_rsp.access_fault && pf_rsp.pma.hit && pf_rsp.pma.read &&
                               pf_rsp.pma.cacheable && !pf_rsp.pma.device;
  assign pf_xlat_rsp_page_o  = pf_rsp.paddr[PaddrW-1:PageOffW];
  assign pf_xlat_flush_o     = tlb_flush_i || tlb_sfence_i.valid;

  // Virtual page of each pipe's M2 access (its M1 lookup), for the prefetcher's next page
  for (genvar p = 0; p < NP; p++) begin : gen_vpage
    always_ff @(posedge clk_i) begin
      if (pipe_tlb_req[p].valid) begin
        dc_ld_vpage_o[p] <= pipe_tlb_req[p].vaddr[PaddrW-1:PageOffW];
      end
    end
  end

  // Load and store address triggers: each pipe's M1 access, its match and M2 fire
  logic [NP-1:0] trig_m1_valid;
  logic [NP-1:0][XLEN-1:0] trig_m1_vaddr;
  logic [NP-1:0][1:0] trig_m1_size;
  logic [NP-1:0] trig_m1_load;
  logic [NP-1:0] trig_m1_store;
  elm_trig_res_t [NP-1:0] trig_m1_res;
  logic [NP-1:0] trig_evt_valid;
  elm_rob_idx_t [NP-1:0] trig_evt_rob_idx;
  elm_br_mask_t [NP-1:0] trig_evt_br_mask;
  elm_trig_res_t [NP-1:0] trig_evt_res;

  for (genvar p = 0; p < NP; p++) begin : gen_pipe
    elm_lsu_pipe #(
        .Cfg(Cfg)
    ) u_pipe (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .mem_issue_i (mem_issue_i[p]),
        .inject_next_i(inject_next[p]),
        .lq_entries_i(lq_entries),
        .lq_valid_i  (lq_valid),
        .sq_entries_i(sq_entries),
        .sq_valid_i  (sq_valid),
        .sq_fwd_valid_i(sq_fwd_valid),
        .sq_keep_i   (sq_keep),
        .sq_head_i   (sq_head),
        .sq_bypass_i (sq_byp),
        .std_evt_i   (std_evt),
        .drain_evt_i (drain_evt),
        .tlb_req_o   (pipe_tlb_req[p]),
        .tlb_rsp_i   (tlb_rsp[p]),
        .tlb_rob_idx_o(tlb_rob_idx[p]),
        .tlb_slot_busy_o(pipe_slot_busy[p]),
        .dc_ld_req_o (dc_ld_req_o[p]),
        .dc_ld_tag_o (dc_ld_tag_o[p]),
        .dc_ld_rsp_i (dc_ld_rsp_i[p]),
        .dc_refill_i (dc_refill_i),
        .ld_wakeup_o (ld_wakeup_o[p]),
        .ld_cancel_o (ld_cancel_o[p]),
        .ld_wb_o     (ld_wb_o[p]),
        .complete_o  (complete_o[p]),
        .lq_upd_o    (lq_upd[p]),
        .sq_upd_o    (sq_upd[p]),
        .sq_byp_o    (sq_byp[p]),
        .st_chk_o    (st_chk[p]),
        .trig_m1_valid_o(trig_m1_valid[p]),
        .trig_m1_vaddr_o(trig_m1_vaddr[p]),
        .trig_m1_size_o (trig_m1_size[p]),
        .trig_m1_load_o (trig_m1_load[p]),
        .trig_m1_store_o(trig_m1_store[p]),
        .trig_m1_res_i  (trig_m1_res[p]),
        .trig_evt_valid_o(trig_evt_valid[p]),
        .trig_evt_rob_idx_o(trig_evt_rob_idx[p]),
        .trig_evt_br_mask_o(trig_evt_br_mask[p]),
        .trig_evt_res_o (trig_evt_res[p]),
        .br_i        (br),
        .flush_i     (flush)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Load and store address triggers
  // ---------------------------------------------------------------------------------------------

  elm_lsu_trig #(
      .Cfg(Cfg)
  ) u_trig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (trig_cfg_i),
      .m1_valid_i   (trig_m1_valid),
      .m1_vaddr_i   (trig_m1_vaddr),
      .m1_size_i    (trig_m1_size),
      .m1_load_i    (trig_m1_load),
      .m1_store_i   (trig_m1_store),
      .res_o        (trig_m1_res),
      .evt_valid_i  (trig_evt_valid),
      .evt_rob_idx_i(trig_evt_rob_idx),
      .evt_br_mask_i(trig_evt_br_mask),
      .evt_res_i    (trig_evt_res),
      .rec_o        (trig_rec_o),
      .br_i         (br),
      .flush_i      (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Device accesses
  // ---------------------------------------------------------------------------------------------
  elm_lsu_device #(
      .Cfg(Cfg)
  ) u_device (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lq_head_i       (lq_entries[lq_head[LIdxW-1:0]]),
      .lq_head_valid_i (lq_valid[lq_head[LIdxW-1:0]]),
      .lq_head_pos_i   (lq_head[LdqIdxW-1:0]),
      .sq_cmt_i        (sq_entries[sq_cmt[SIdxW-1:0]]),
      .sq_cmt_valid_i  (sq_cmt != sq_tail),
      .sq_cmt_pos_i    (sq_cmt[StqIdxW-1:0]),
      .rob_head_i      (rob_head_i),
      .sb_empty_i      (sb_empty),
      .priv_i          (csr_ctrl_i.priv),
      .dev_req_valid_o (dev_req_valid_o),
      .dev_req_o       (dev_req_o),
      .dev_req_ready_i (dev_req_ready_i),
      .dev_rsp_i       (dev_rsp_i),
      .ld_sent_o       (dev_ld_sent),
      .st_sent_o       (dev_st_sent),
      .ld_done_o       (dev_ld_done),
      .st_done_o       (dev_st_done),
      .idx_o           (dev_idx),
      .rdata_o         (dev_rdata),
      .err_o           (dev_err),
      .retire_i        (retire_i),
      .dev_ld_pending_o(dev_pending),
      .flush_i         (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // LR, SC and AMOs at the ROB head
  // ---------------------------------------------------------------------------------------------
  elm_lsu_amo #(
      .Cfg(Cfg)
  ) u_amo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lq_head_i      (lq_entries[lq_head[LIdxW-1:0]]),
      .lq_head_valid_i(lq_valid[lq_head[LIdxW-1:0]]),
      .sq_entries_i   (sq_entries),
      .rob_head_i     (rob_head_i),
      .sb_empty_i     (sb_empty),
      .dca_req_valid_o(dca_req_valid_o),
      .dca_req_o      (dca_req_o),
      .dca_req_ready_i(dca_req_ready_i),
      .dca_rsp_i      (dca_rsp_i),
      .resv_clear_o   (dca_resv_clear_o),
      .sent_o         (amo_sent),
      .done_o         (amo_done),
      .data_o         (amo_data),
      .exc_o          (amo_exc),
      .cause_o        (amo_cause),
      .retire_i       (retire_i),
      .pending_o      (amo_pending),
      .flush_i        (flush)
  );

  // No interrupt while a device load or an LR/SC/AMO is performed and not yet retired.
  assign dev_ld_pending_o = dev_pending || amo_pending;

  // ---------------------------------------------------------------------------------------------
  // Completion port of the unit: store completions and refetch reports, oldest first within
  // each queue. A pending report goes first: no store completion is taken while one is
  // pending, so that a marked load's report reaches the ROB no later than the store.
  // Both picks read registers only, and the take does not wait for the kill of its cycle
  // (which would put the branch resolution and the flush in front of the queues' picks and
  // of this register): the kill of the take cycle is registered beside the completion and
  // drops it at the output, and the kill of the output cycle is the ROB's (it accepts a
  // completion only for an allocated entry that the mispredict of that cycle does not kill,
  // and none in a flush cycle; ROB chapter, Completion). A store or load killed in the
  // cycle of its take is marked completed or reported in an entry that the kill frees.
  // ---------------------------------------------------------------------------------------------
  logic take_st;
  logic own_dead;
  elm_complete_t own_cmpl_q;
  logic own_valid_q;
  logic own_dead_q;

  assign take_st = st_cmpl_valid && !rpt_valid;
  assign st_cmpl_take = take_st;
  assign rpt_take = rpt_valid;
  assign own_dead = flush || lsu_killed(rpt_valid ? rpt_br_mask : st_cmpl_br_mask, br);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= 1'b0;
      own_dead_q <= 1'b0;
    end else begin
      own_valid_q <= take_st || rpt_take;
      own_dead_q <= own_dead;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rpt_take) begin
      own_cmpl_q.valid <= 1'b1;
      own_cmpl_q.rob_idx <= rpt_rob_idx;
      own_cmpl_q.exc_valid <= 1'b0;
      own_cmpl_q.exc_cause <= ExcInstrMisaligned;
      own_cmpl_q.tval <= '0;
      own_cmpl_q.refetch <= 1'b1;
      own_cmpl_q.fflags <= '0;
    end else if (take_st) begin
      own_cmpl_q.valid <= 1'b1;
      own_cmpl_q.rob_idx <= st_cmpl.rob_idx;
      own_cmpl_q.exc_valid <= st_cmpl.exc_valid;
      own_cmpl_q.exc_cause <= st_cmpl.exc_cause;
      own_cmpl_q.tval <= st_cmpl.tval;
      own_cmpl_q.refetch <= 1'b0;
      own_cmpl_q.fflags <= '0;
    end
  end

  logic unused_own_valid;

  assign unused_own_valid = own_cmpl_q.valid;

  always_comb begin
    complete_o[NP] = own_cmpl_q;
    complete_o[NP].valid = own_valid_q && !own_dead_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : gen_sva_pipe
    // A reserved slot stays free: no issue three cycles after mem_block_o.
    a_mem_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        mem_block_o[p], 3
    ) |-> !mem_issue_i[p].valid)
    else $error("elm_lsu: issue into a pipe slot reserved by mem_block_o");
  end

  a_dev_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dev_ld_sent || dev_st_sent) |-> !dev_req_valid_o)
  else $error("elm_lsu: device access started while another is outstanding");

  a_cmpl_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_cmpl_take && rpt_take))
  else $error("elm_lsu: two completions on the unit's completion port");

`endif

endmodule
