// elm_dcache: L1 data cache, VIPT, 4 KB per way, 64-byte lines, write-back, write-allocate.
// Load pipes (one per address pipe, pipe 0 older): M0 takes the untranslated index and
// reads one data bank (address [5:4]) in all ways; M1 reads the tags from flops, checks the
// entries and SECDED-decodes the row of every way into the M2 registers; M2 compares against
// the physical tag and answers combinationally: hit with the selected corrected row, miss_ok
// with an MSHR (new or merged; a load whose beat is already in the line buffer is answered
// from it as a hit), or nack (bank conflict with pipe 0, bank taken by the maintenance
// controller, row written in the last cycle, row held in the store merge buffer, tag parity
// error, double ECC error in a clean line, MSHRs full, refill with a bus error or already
// being filled).
// Committed stores: merge buffer, then the controller's RMW pipeline (loads to a row there
// are nacked). Refills: BiuRdLine per MSHR, beats on refill_o one cycle after arrival, one
// four-bank write per line; dirty victims go to the write-back buffer (BiuWrLine).
// Snoops: one at a time, never waiting on an AXI response; invalidations go to the I-cache
// and the LSU. Atomic ports (LSU, MMU walkers): elm_dcache_atomic. Stride prefetcher:
// elm_dcache_prefetch. Submodules also: pipe (ldpipe M0/M1, data macros, tag flops, fault
// injection, m2 with one lookup per pipe), ctrl (tagport, line, rmw, repair, err), MSHRs,
// write-back and merge buffers, snoop. Latency: load hit in M2 (two cycles after M0).
// Handshakes: valid/ready on stores, atomic ports, BIU requests, snoop channels and the
// I-cache port; BIU responses and atomic responses always accepted.
module elm_dcache
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg         = ElmCfgApplication,
    parameter type      snoop_req_t = elm_snoop_req_t,
    parameter type      snoop_rsp_t = elm_snoop_rsp_t
) (
    // Clock and reset
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Load pipes: index in M0, physical address and response in M2
    input  elm_dc_ld_req_t  [Cfg.NumAddrPipes-1:0]   ld_req_i,
    input  elm_dc_ld_tag_t  [Cfg.NumAddrPipes-1:0]   ld_tag_i,
    output elm_dc_ld_rsp_t  [Cfg.NumAddrPipes-1:0]   ld_rsp_o,
    output elm_dc_refill_t                           refill_o,
    input  logic [Cfg.NumAddrPipes-1:0][PaddrW-PageOffW-1:0] ld_vpage_i,  // M2: VA [55:12]
    // Prefetcher's next-page translation through the LSU's DTLB, and its invalidation
    output logic                                     pf_xlat_valid_o,
    output logic            [63:0]                   pf_xlat_vaddr_o,
    input  logic                                     pf_xlat_ready_i,
    input  logic                                     pf_xlat_rsp_valid_i,
    input  logic                                     pf_xlat_rsp_ok_i,
    input  logic            [PaddrW-PageOffW-1:0]    pf_xlat_rsp_page_i,
    input  logic                                     pf_xlat_flush_i,
    // Committed stores (merge buffer)
    input  logic                                     st_valid_i,
    input  elm_dc_st_req_t                           st_req_i,
    output logic                                     st_ready_o,
    output logic                                     st_idle_o,
    // Bus interface unit: refills and write-backs
    output logic                                     refill_req_valid_o,
    output elm_biu_req_t                             refill_req_o,
    input  logic                                     refill_req_ready_i,
    input  elm_biu_rsp_t                             refill_rsp_i,
    output logic                                     wb_req_valid_o,
    output elm_biu_req_t                             wb_req_o,
    input  logic                                     wb_req_ready_i,
    input  elm_biu_rsp_t                             wb_rsp_i,
    // Atomic ports (0: LSU at the ROB head, 1: MMU walkers), one response per request
    input  logic            [DcaNumPorts-1:0]        dca_req_valid_i,
    input  elm_dca_req_t    [DcaNumPorts-1:0]        dca_req_i,
    output logic            [DcaNumPorts-1:0]        dca_req_ready_o,
    output elm_dca_rsp_t    [DcaNumPorts-1:0]        dca_rsp_o,
    input  logic                                     resv_clear_i,
    // Snoop channel from the cluster L2
    input  snoop_req_t                               snoop_req_i,
    output snoop_rsp_t                               snoop_rsp_o,
    // Snoop invalidations forwarded to the I-cache and the load queue
    output logic                                     ic_inv_valid_o,
    output logic            [PaddrW-1:LineOffW]      ic_inv_line_o,
    input  logic                                     ic_inv_ready_i,
    output logic                                     lsu_snoop_valid_o,
    output logic            [PaddrW-1:LineOffW]      lsu_snoop_line_o,
    // Fault injection (safety unit): the next line fill write of the tag and data arrays
    input  elm_inj_t                                 inj_tag_i,
    input  elm_inj_t                                 inj_data_i,
    output logic            [1:0]                    inj_done_o,     // [0] tag, [1] data
    // Performance event: a line prefetch was issued (pulse)
    output logic                                     pf_issue_o,
    // Bus-error interrupt (pulse): committed stores lost after a repeated refill bus error
    output logic                                     bus_err_irq_o,
    // Error events (ECC, parity): the most severe of the cycle, and every event of the cycle
    // (index p: load pipe p, index NumAddrPipes: the controller)
    output elm_err_event_t                           err_o,
    output elm_err_event_t  [Cfg.NumAddrPipes:0]     err_all_o
);

  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned Ways = Cfg.DcacheWays;
  localparam int unsigned Banks = BeatsPerLine;
  localparam int unsigned SetW = PageOffW - LineOffW;
  localparam int unsigned TagW = PaddrW - PageOffW;
  localparam int unsigned EntryW = TagW + 3;
  localparam int unsigned RowW = 2 * 72;
  localparam int unsigned RowDW = RowBytes * 8;
  localparam int unsigned LineW = PaddrW - LineOffW;
  localparam int unsigned RowAW = PaddrW - 4;
  localparam int unsigned DataW = LineBytes * 8;
  localparam int unsigned MshrW = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1;
  localparam int unsigned MbEntries = (Cfg.NumAddrPipes > 1) ? 4 : 2;
  localparam int unsigned MbIdxW = (MbEntries > 1) ? $clog2(MbEntries) : 1;
  localparam int unsigned WbN = Cfg.WbBufEntries;
  localparam int unsigned PfEntries = (Cfg.DcacheMshrs >= 8) ? 16 : 4;
  localparam int unsigned PfDistLo = (Cfg.DcacheMshrs >= 8) ? 4 : 2;
  localparam int unsigned PfDistHi = (Cfg.DcacheMshrs >= 8) ? 16 : 4;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_dcache: configuration does not fit the shared struct widths");
  end
  if ((Ways < 1) || (Cfg.DcacheBytes != Ways * 4096)) begin : gen_chk_geometry
    $fatal(1, "elm_dcache: DcacheBytes must be DcacheWays x 4 KB");
  end
  // The load pipes compare their bank use and new miss line with pipe 0 only.
  if ((NP < 1) || (NP > 2)) begin : gen_chk_pipes
    $fatal(1, "elm_dcache: NumAddrPipes must be 1 or 2");
  end
  if ((WbN < 1) || (WbN > 16)) begin : gen_chk_wb
    $fatal(1, "elm_dcache: WbBufEntries must be 1 to 16");
  end

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  // Controller
  logic [Banks-1:0]                      c_dreq;
  logic [Banks-1:0]                      c_dwe;
  logic [Banks-1:0][Ways-1:0]            c_dway;
  logic [Banks-1:0][SetW-1:0]            c_dset;
  logic [Banks-1:0][RowW-1:0]            c_dwdata;
  logic [SetW-1:0]                       c_tr_set;
  logic [Ways-1:0][EntryW-1:0]           c_tr_entry;
  logic [Ways-1:0]                       c_tr_rr;
  logic                                  c_tw_en;
  logic [SetW-1:0]                       c_tw_set;
  logic [Ways-1:0]                       c_tw_way;
  logic [TagW-1:0]                       c_tw_tag;
  logic [1:0]                            c_tw_state;
  logic                                  c_tw_rr_adv;
  logic                                  c_fill_wr;
  elm_err_event_t                        c_err;
  logic                                  c_fill_st_pend;
  logic                                  c_st_lost;
  // Data array (rows read, to the controller)
  logic [Banks-1:0][Ways-1:0][RowW-1:0]  d_rdata;
  // Load pipe M2 index (merge-buffer check)
  logic [NP-1:0][PageOffW-1:4]           m2_idx;
  // MSHR
  logic [NP+2:0][LineW-1:0]              mh_lk_line;
  logic [NP-1:0][1:0]                    mh_lk_bank;
  logic [NP+2:0]                         mh_lk_hit;
  logic [NP+2:0][MshrW-1:0]              mh_lk_id;
  logic                                  mh_pf_room;
  logic                                  mh_free_snp;
  logic                                  mh_alloc_pf;
  // Prefetcher
  logic [NP-1:0]                         pf_train;
  logic [NP-1:0][LdPcW-1:0]              pf_train_pc;
  logic [NP-1:0][PaddrW-1:0]             pf_train_addr;
  logic                                  pf_valid;
  logic [LineW-1:0]                      pf_line;
  logic                                  pf_take;
  logic                                  pf_issue;
  logic [NP-1:0]                         mh_beat_ok;
  logic [NP-1:0]                         mh_busy;
  logic [NP-1:0][RowDW-1:0]              mh_data;
  logic                                  mh_snp_sent;
  logic                                  mh_snp_full;
  logic                                  mh_snp_err;
  logic [NP:0]                           mh_alloc_req;
  logic [NP:0][LineW-1:0]                mh_alloc_line;
  logic [NP:0][1:0]                      mh_alloc_row;
  logic [NP:0]                           mh_alloc_gnt;
  logic [NP:0][MshrW-1:0]                mh_alloc_id;
  logic                                  mh_fill_req;
  logic [MshrW-1:0]                      mh_fill_id;
  logic [LineW-1:0]                      mh_fill_line;
  logic [DataW-1:0]                      mh_fill_data;
  logic                                  mh_fill_err;
  logic                                  mh_fill_take;
  logic                                  mh_free;
  logic [MshrW-1:0]                      mh_free_id;
  logic [LineW-1:0]                      st_lk_line;
  logic [1:0]                            st_lk_row;
  logic                                  st_alloc;
  // Write-back buffer
  logic                                  wb_free;
  logic                                  wb_alloc;
  logic [LineW-1:0]                      wb_alloc_line;
  logic [DataW-1:0]                      wb_alloc_data;
  logic                                  wb_snp_hit;
  logic [DataW-1:0]                      wb_snp_data;
  logic                                  wb_snp_take;
  logic [WbN-1:0]                        wb_valid;
  logic [WbN-1:0][LineW-1:0]             wb_line;
  // Merge buffer
  logic                                  mb_idle;
  logic                                  mb_pick_valid;
  logic [MbIdxW-1:0]                     mb_pick_idx;
  logic [RowAW-1:0]                      mb_pick_row;
  logic                                  mb_pick;
  logic [MbIdxW-1:0]                     mb_rd_idx;
  logic [RowDW-1:0]                      mb_rd_data;
  logic [RowBytes-1:0]                   mb_rd_be;
  logic [MbEntries-1:0]                  mb_done;
  logic [MbEntries-1:0]                  mb_retry;
  logic                                  mb_wait;
  logic [MbIdxW-1:0]                     mb_wait_idx;
  logic [MshrW-1:0]                      mb_wait_id;
  logic [Banks-1:0]                      mb_fm_hit;
  logic [Banks-1:0][RowDW-1:0]           mb_fm_data;
  logic [Banks-1:0][RowBytes-1:0]        mb_fm_be;
  logic                                  mb_fm_take;
  logic                                  mb_fm_err;
  logic                                  mb_fm_drop;
  logic                                  mb_rel;
  logic [MshrW-1:0]                      mb_rel_id;
  logic                                  mb_st_block;
  // Snoop
  logic                                  sn_valid;
  elm_snoop_op_e                         sn_op;
  logic [LineW-1:0]                      sn_line;
  logic                                  sn_done;
  logic                                  sn_hit;
  logic                                  sn_dirty;
  logic                                  sn_data;
  logic [DataW-1:0]                      sn_line_data;
  logic                                  sn_busy;
  // Atomic port
  logic                                  at_look;
  logic [LineW-1:0]                      at_line;
  logic [1:0]                            at_row;
  logic [PageOffW-1:4]                   at_idx;
  logic                                  at_go;
  logic                                  at_miss;
  logic [MshrW-1:0]                      at_miss_id;
  logic                                  at_free_err;
  logic                                  at_x;
  logic [63:0]                           at_x_dw;
  logic                                  at_x_double;
  logic                                  at_x_dirty;
  logic [2:0]                            at_dw;
  logic                                  at_wr;
  logic [63:0]                           at_wr_dw;
  logic [7:0]                            at_wr_be;
  logic                                  at_hold;
  logic                                  at_first;
  logic [NP:0][PageOffW-1:4]             mb_idx;
  logic [NP:0]                           mb_match;
  // Repair request from the load pipes
  logic                                  rep_busy;
  logic                                  rep_valid;
  logic                                  rep_scrub;
  logic                                  rep_ecc;
  logic [SetW-1:0]                       rep_set;
  logic [Ways-1:0]                       rep_way;
  logic [1:0]                            rep_bank;
  logic [TagW-1:0]                       rep_tag;
  // Error events
  elm_err_event_t [NP-1:0]               l_err;
  elm_err_event_t                        err_d;

  // ------------------------------------------------------------------------------------------
  // Load pipeline (M0, M1, M2) and the arrays
  // ------------------------------------------------------------------------------------------
  elm_dcache_pipe #(
      .Cfg(Cfg)
  ) u_pipe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ld_req_i       (ld_req_i),
      .ld_tag_i       (ld_tag_i),
      .ld_rsp_o       (ld_rsp_o),
      .ctl_dreq_i     (c_dreq),
      .ctl_dwe_i      (c_dwe),
      .ctl_dway_i     (c_dway),
      .ctl_dset_i     (c_dset),
      .ctl_dwdata_i   (c_dwdata),
      .ctl_drdata_o   (d_rdata),
      .ctl_tr_set_i   (c_tr_set),
      .ctl_tr_entry_o (c_tr_entry),
      .ctl_tr_rr_way_o(c_tr_rr),
      .ctl_tw_en_i    (c_tw_en),
      .ctl_tw_set_i   (c_tw_set),
      .ctl_tw_way_i   (c_tw_way),
      .ctl_tw_tag_i   (c_tw_tag),
      .ctl_tw_state_i (c_tw_state),
      .ctl_tw_rr_adv_i(c_tw_rr_adv),
      .ctl_fill_wr_i  (c_fill_wr),
      .inj_tag_i      (inj_tag_i),
      .inj_data_i     (inj_data_i),
      .inj_done_o     (inj_done_o),
      .m2_idx_o       (m2_idx),
      .mb_hit_i       (mb_match[NP-1:0]),
      .mh_lk_line_o   (mh_lk_line[NP-1:0]),
      .mh_lk_bank_o   (mh_lk_bank),
      .mh_lk_hit_i    (mh_lk_hit[NP-1:0]),
      .mh_lk_id_i     (mh_lk_id[NP-1:0]),
      .mh_beat_ok_i   (mh_beat_ok),
      .mh_busy_i      (mh_busy),
      .mh_data_i      (mh_data),
      .mh_alloc_req_o (mh_alloc_req[NP-1:0]),
      .mh_alloc_line_o(mh_alloc_line[NP-1:0]),
      .mh_alloc_row_o (mh_alloc_row[NP-1:0]),
      .mh_alloc_gnt_i (mh_alloc_gnt[NP-1:0]),
      .mh_alloc_id_i  (mh_alloc_id[NP-1:0]),
      .pf_train_o     (pf_train),
      .pf_train_pc_o  (pf_train_pc),
      .pf_train_addr_o(pf_train_addr),
      .rep_valid_o    (rep_valid),
      .rep_scrub_o    (rep_scrub),
      .rep_ecc_o      (rep_ecc),
      .rep_set_o      (rep_set),
      .rep_way_o      (rep_way),
      .rep_bank_o     (rep_bank),
      .rep_tag_o      (rep_tag),
      .err_o          (l_err)
  );

  // ------------------------------------------------------------------------------------------
  // MSHRs, write-back buffer, merge buffer, snoop front end, controller
  // ------------------------------------------------------------------------------------------
  assign mh_lk_line[NP]      = st_lk_line;
  assign mh_lk_line[NP+1]    = sn_line;
  assign mh_alloc_req[NP]    = st_alloc;
  assign mh_alloc_line[NP]   = st_lk_line;
  assign mh_alloc_row[NP]    = st_lk_row;

  elm_dcache_mshr #(
      .Cfg  (Cfg),
      .NumLd(NP)
  ) u_mshr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lk_line_i   (mh_lk_line),
      .lk_bank_i   (mh_lk_bank),
      .lk_hit_o    (mh_lk_hit),
      .lk_id_o     (mh_lk_id),
      .lk_beat_ok_o(mh_beat_ok),
      .lk_err_o    (mh_busy),
      .lk_data_o   (mh_data),
      .snp_sent_o  (mh_snp_sent),
      .snp_full_o  (mh_snp_full),
      .snp_err_o   (mh_snp_err),
      .pf_room_o   (mh_pf_room),
      .alloc_req_i (mh_alloc_req),
      .alloc_line_i(mh_alloc_line),
      .alloc_row_i (mh_alloc_row),
      .alloc_gnt_o (mh_alloc_gnt),
      .alloc_id_o  (mh_alloc_id),
      .alloc_pf_i  (mh_alloc_pf),
      .wb_valid_i  (wb_valid),
      .wb_line_i   (wb_line),
      .fill_req_o  (mh_fill_req),
      .fill_id_o   (mh_fill_id),
      .fill_line_o (mh_fill_line),
      .fill_data_o (mh_fill_data),
      .fill_err_o  (mh_fill_err),
      .fill_take_i (mh_fill_take),
      .free_i      (mh_free),
      .free_id_i   (mh_free_id),
      .free_snp_i  (mh_free_snp),
      .req_valid_o (refill_req_valid_o),
      .req_o       (refill_req_o),
      .req_ready_i (refill_req_ready_i),
      .rsp_i       (refill_rsp_i),
      .refill_o    (refill_o),
      .snp_hold_i  (sn_busy),
      .snp_line_i  (sn_line)
  );

  elm_dcache_wbbuf #(
      .Cfg(Cfg)
  ) u_wbbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .free_o      (wb_free),
      .alloc_i     (wb_alloc),
      .alloc_line_i(wb_alloc_line),
      .alloc_data_i(wb_alloc_data),
      .snp_line_i  (sn_line),
      .snp_hit_o   (wb_snp_hit),
      .snp_data_o  (wb_snp_data),
      .snp_take_i  (wb_snp_take),
      .valid_o     (wb_valid),
      .line_o      (wb_line),
      .req_valid_o (wb_req_valid_o),
      .req_o       (wb_req_o),
      .req_ready_i (wb_req_ready_i),
      .rsp_i       (wb_rsp_i)
  );

  // Merge-buffer check: the load pipes and the atomic operation's row
  assign mb_idx = {at_idx, m2_idx};

  elm_dcache_merge #(
      .Cfg    (Cfg),
      .NumLd  (NP + 1),
      .Entries(MbEntries)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .st_valid_i  (st_valid_i),
      .st_req_i    (st_req_i),
      .st_ready_o  (st_ready_o),
      .st_block_i  (mb_st_block),
      .idle_o      (mb_idle),
      .pick_valid_o(mb_pick_valid),
      .pick_idx_o  (mb_pick_idx),
      .pick_row_o  (mb_pick_row),
      .pick_i      (mb_pick),
      .rd_idx_i    (mb_rd_idx),
      .rd_data_o   (mb_rd_data),
      .rd_be_o     (mb_rd_be),
      .done_i      (mb_done),
      .retry_i     (mb_retry),
      .wait_i      (mb_wait),
      .wait_idx_i  (mb_wait_idx),
      .wait_id_i   (mb_wait_id),
      .fm_line_i   (mh_fill_line),
      .fm_hit_o    (mb_fm_hit),
      .fm_data_o   (mb_fm_data),
      .fm_be_o     (mb_fm_be),
      .fm_take_i   (mb_fm_take),
      .fm_err_i    (mb_fm_err),
      .fm_drop_o   (mb_fm_drop),
      .rel_i       (mb_rel),
      .rel_id_i    (mb_rel_id),
      .ld_idx_i    (mb_idx),
      .ld_match_o  (mb_match)
  );

  assign st_idle_o = mb_idle && !c_fill_st_pend;

  elm_dcache_snoop #(
      .Cfg        (Cfg),
      .snoop_req_t(snoop_req_t),
      .snoop_rsp_t(snoop_rsp_t)
  ) u_snoop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .snoop_req_i   (snoop_req_i),
      .snoop_rsp_o   (snoop_rsp_o),
      .op_valid_o    (sn_valid),
      .op_o          (sn_op),
      .line_o        (sn_line),
      .op_done_i     (sn_done),
      .res_hit_i     (sn_hit),
      .res_dirty_i   (sn_dirty),
      .res_data_i    (sn_data),
      .data_i        (sn_line_data),
      .busy_o        (sn_busy),
      .ic_inv_valid_o(ic_inv_valid_o),
      .ic_inv_line_o (ic_inv_line_o),
      .ic_inv_ready_i(ic_inv_ready_i)
  );

  elm_dcache_ctrl #(
      .Cfg      (Cfg),
      .MbEntries(MbEntries)
  ) u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tr_set_o       (c_tr_set),
      .tr_entry_i     (c_tr_entry),
      .tr_rr_way_i    (c_tr_rr),
      .tw_en_o        (c_tw_en),
      .tw_set_o       (c_tw_set),
      .tw_way_o       (c_tw_way),
      .tw_tag_o       (c_tw_tag),
      .tw_state_o     (c_tw_state),
      .tw_rr_adv_o    (c_tw_rr_adv),
      .fill_wr_o      (c_fill_wr),
      .dreq_o         (c_dreq),
      .dwe_o          (c_dwe),
      .dway_o         (c_dway),
      .dset_o         (c_dset),
      .dwdata_o       (c_dwdata),
      .drdata_i       (d_rdata),
      .fill_req_i     (mh_fill_req),
      .fill_id_i      (mh_fill_id),
      .fill_line_i    (mh_fill_line),
      .fill_data_i    (mh_fill_data),
      .fill_err_i     (mh_fill_err),
      .fill_take_o    (mh_fill_take),
      .mshr_free_o    (mh_free),
      .mshr_snp_o     (mh_free_snp),
      .mshr_free_id_o (mh_free_id),
      .st_line_o      (st_lk_line),
      .st_row_o       (st_lk_row),
      .st_mshr_hit_i  (mh_lk_hit[NP]),
      .st_mshr_id_i   (mh_lk_id[NP]),
      .st_alloc_o     (st_alloc),
      .st_alloc_pf_o  (mh_alloc_pf),
      .st_alloc_gnt_i (mh_alloc_gnt[NP]),
      .st_alloc_id_i  (mh_alloc_id[NP]),
      .snp_mshr_hit_i (mh_lk_hit[NP+1]),
      .snp_mshr_id_i  (mh_lk_id[NP+1]),
      .snp_mshr_sent_i(mh_snp_sent),
      .snp_mshr_full_i(mh_snp_full),
      .snp_mshr_err_i (mh_snp_err),
      .amo_look_i     (at_look),
      .amo_line_i     (at_line),
      .amo_row_i      (at_row),
      .amo_mb_hit_i   (mb_match[NP]),
      .amo_first_i    (at_first),
      .amo_go_o       (at_go),
      .amo_miss_o     (at_miss),
      .amo_miss_id_o  (at_miss_id),
      .mshr_free_err_o(at_free_err),
      .amo_x_o        (at_x),
      .amo_x_dw_o     (at_x_dw),
      .amo_x_double_o (at_x_double),
      .amo_x_dirty_o  (at_x_dirty),
      .amo_dw_i       (at_dw),
      .amo_wr_i       (at_wr),
      .amo_wr_dw_i    (at_wr_dw),
      .amo_wr_be_i    (at_wr_be),
      .pf_valid_i     (pf_valid),
      .pf_line_i      (pf_line),
      .pf_take_o      (pf_take),
      .pf_issue_o     (pf_issue),
      .mshr_pf_room_i (mh_pf_room),
      .bus_busy_i     (refill_req_valid_o && !refill_req_ready_i),
      .wb_free_i      (wb_free),
      .wb_alloc_o     (wb_alloc),
      .wb_line_o      (wb_alloc_line),
      .wb_data_o      (wb_alloc_data),
      .wb_snp_hit_i   (wb_snp_hit),
      .wb_snp_data_i  (wb_snp_data),
      .wb_snp_take_o  (wb_snp_take),
      .mb_pick_valid_i(mb_pick_valid),
      .mb_pick_idx_i  (mb_pick_idx),
      .mb_pick_row_i  (mb_pick_row),
      .mb_pick_o      (mb_pick),
      .mb_rd_idx_o    (mb_rd_idx),
      .mb_rd_data_i   (mb_rd_data),
      .mb_rd_be_i     (mb_rd_be),
      .mb_done_o      (mb_done),
      .mb_retry_o     (mb_retry),
      .mb_wait_o      (mb_wait),
      .mb_wait_idx_o  (mb_wait_idx),
      .mb_wait_id_o   (mb_wait_id),
      .mb_fm_hit_i    (mb_fm_hit),
      .mb_fm_data_i   (mb_fm_data),
      .mb_fm_be_i     (mb_fm_be),
      .mb_fm_take_o   (mb_fm_take),
      .mb_fm_err_o    (mb_fm_err),
      .mb_fm_drop_i   (mb_fm_drop),
      .mb_rel_o       (mb_rel),
      .mb_rel_id_o    (mb_rel_id),
      .mb_st_block_o  (mb_st_block),
      .fill_st_pend_o (c_fill_st_pend),
      .st_lost_o      (c_st_lost),
      .snp_valid_i    (sn_valid && !at_hold),
      .snp_op_i       (sn_op),
      .snp_line_i     (sn_line),
      .snp_done_o     (sn_done),
      .snp_hit_o      (sn_hit),
      .snp_dirty_o    (sn_dirty),
      .snp_data_o     (sn_data),
      .snp_line_data_o(sn_line_data),
      .rep_valid_i    (rep_valid && !rep_busy),
      .rep_scrub_i    (rep_scrub),
      .rep_ecc_i      (rep_ecc),
      .rep_set_i      (rep_set),
      .rep_way_i      (rep_way),
      .rep_bank_i     (rep_bank),
      .rep_tag_i      (rep_tag),
      .rep_busy_o     (rep_busy),
      .lsu_inv_o      (lsu_snoop_valid_o),
      .lsu_inv_line_o (lsu_snoop_line_o),
      .err_o          (c_err)
  );

  // ------------------------------------------------------------------------------------------
  // Stride prefetcher, trained by the cacheable loads in M2 that carry their PC
  // ------------------------------------------------------------------------------------------
  elm_dcache_prefetch #(
      .Cfg    (Cfg),
      .Entries(PfEntries),
      .DistLo (PfDistLo),
      .DistHi (PfDistHi)
  ) u_prefetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .train_i       (pf_train),
      .train_pc_i    (pf_train_pc),
      .train_addr_i  (pf_train_addr),
      .train_vpage_i (ld_vpage_i),
      .xlat_valid_o  (pf_xlat_valid_o),
      .xlat_vaddr_o  (pf_xlat_vaddr_o),
      .xlat_ready_i  (pf_xlat_ready_i),
      .xlat_rsp_valid_i(pf_xlat_rsp_valid_i),
      .xlat_rsp_ok_i (pf_xlat_rsp_ok_i),
      .xlat_rsp_page_i(pf_xlat_rsp_page_i),
      .xlat_flush_i  (pf_xlat_flush_i),
      .mshr_lk_line_o(mh_lk_line[NP+2]),
      .mshr_lk_hit_i (mh_lk_hit[NP+2]),
      .head_valid_o  (pf_valid),
      .head_line_o   (pf_line),
      .head_take_i   (pf_take)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_issue_o <= 1'b0;
    end else begin
      pf_issue_o <= pf_issue;
    end
  end

  elm_dcache_atomic #(
      .Cfg(Cfg)
  ) u_atomic (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (dca_req_valid_i),
      .req_i          (dca_req_i),
      .req_ready_o    (dca_req_ready_o),
      .rsp_o          (dca_rsp_o),
      .resv_clear_i   (resv_clear_i),
      .look_o         (at_look),
      .line_o         (at_line),
      .row_o          (at_row),
      .idx_o          (at_idx),
      .go_i           (at_go),
      .miss_i         (at_miss),
      .miss_id_i      (at_miss_id),
      .mshr_free_i    (mh_free),
      .mshr_free_id_i (mh_free_id),
      // An identifier is reused while the fill line buffer holds its previous line: the
      // error answers the atomic only for its own line (otherwise it looks again).
      .mshr_free_err_i(at_free_err && (mh_fill_line == at_line)),
      .mshr_free_snp_i(mh_free_snp),
      .first_o        (at_first),
      .x_i            (at_x),
      .x_dw_i         (at_x_dw),
      .x_double_i     (at_x_double),
      .x_dirty_i      (at_x_dirty),
      .dw_o           (at_dw),
      .wr_o           (at_wr),
      .wr_dw_o        (at_wr_dw),
      .wr_be_o        (at_wr_be),
      .inv_i          (lsu_snoop_valid_o),
      .inv_line_i     (lsu_snoop_line_o),
      .snp_valid_i    (sn_valid),
      .snp_line_i     (sn_line),
      .snp_inv_i      ((sn_op == SnoopInv) || (sn_op == SnoopCleanInv)),
      .snp_mshr_hit_i (mh_lk_hit[NP+1]),
      .snp_mshr_sent_i(mh_snp_sent),
      .snp_mshr_full_i(mh_snp_full),
      .snp_mshr_err_i (mh_snp_err),
      .hold_o         (at_hold)
  );

  // ------------------------------------------------------------------------------------------
  // Error output: the most severe event of the cycle (controller first on a tie)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    err_d = c_err;
    for (int p = NP - 1; p >= 0; p--) begin
      if (l_err[p].valid && (!err_d.valid || (l_err[p].sev > err_d.sev))) begin
        err_d = l_err[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o         <= '0;
      err_all_o     <= '0;
      bus_err_irq_o <= 1'b0;
    end else begin
      err_o         <= err_d;
      err_all_o     <= {c_err, l_err};
      bus_err_irq_o <= c_st_lost;
    end
  end

`ifndef SYNTHESIS
  // No snoop response waits on an AXI response: a snoop that has reached the controller is
  // applied within a bound (reservation and fill holds, 128 cycles in all, controller
  // operations, RMW drain) except while its line's refill read still owes beats (R
  // responses, never held behind a snoop).
  localparam int unsigned SnoopWaitBound = 128 + 16;
  logic [7:0] sn_wait_q;
  logic       sn_r_wait;
  assign sn_r_wait = mh_lk_hit[NP+1] && mh_snp_sent && !mh_snp_full;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sn_wait_q <= '0;
    end else if (!sn_valid || sn_done || sn_r_wait) begin
      sn_wait_q <= '0;
    end else begin
      sn_wait_q <= sn_wait_q + 1'b1;
    end
  end
  a_snoop_no_axi_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sn_wait_q < 8'(SnoopWaitBound))
  else $error("elm_dcache: snoop waits beyond its bound (no AXI response may delay it)");

`endif

endmodule
