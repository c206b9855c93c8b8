// elm_dcache_pipe: load pipeline and arrays of the D-cache.
// M0 and M1 (elm_dcache_ldpipe: bank arbitration between the controller and the load pipes,
// data-macro read of one bank in all ways, tag read from the flops, entry checks and SECDED
// decode of the row in every way, M2 registers and the write history), the data macros
// (elm_dcache_data), the tag flops (elm_dcache_tags) with the controller's read and write
// ports, fault injection into the next fill write
// (elm_dcache_inj), and M2 (elm_dcache_m2: hit, miss_ok or nack per load, MSHR lookup and
// allocation requests, error events, repair request, prefetcher training).
// Latency: a load answers in M2, two cycles after M0; the controller's data reads return in
// the next cycle, its tag reads combinationally. Handshakes: none (the controller's bank use
// comes from its registers and takes priority in M0).
module elm_dcache_pipe
  import elm_pkg::*;
#(
    parameter elm_cfg_t     Cfg    = ElmCfgApplication,
    localparam int unsigned NP     = Cfg.NumAddrPipes,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned Banks  = BeatsPerLine,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned EntryW = TagW + 3,
    localparam int unsigned RowW   = 2 * 72,
    localparam int unsigned RowDW  = RowBytes * 8,
    localparam int unsigned LineW  = PaddrW - LineOffW,
    localparam int unsigned MshrW  = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1
) (
    // Clock and reset
    input  logic                                    clk_i,            // clock
    input  logic                                    rst_ni,           // asynchronous reset
    // Load pipes: index in M0, physical address and response in M2
    input  elm_dc_ld_req_t [NP-1:0]                 ld_req_i,         // M0 request
    input  elm_dc_ld_tag_t [NP-1:0]                 ld_tag_i,         // M2 address, kill
    output elm_dc_ld_rsp_t [NP-1:0]                 ld_rsp_o,         // M2 response
    // Controller: data macros (from its registers), tag read and tag write
    input  logic           [Banks-1:0]              ctl_dreq_i,       // bank used
    input  logic           [Banks-1:0]              ctl_dwe_i,        // write
    input  logic           [Banks-1:0][Ways-1:0]    ctl_dway_i,       // macros
    input  logic           [Banks-1:0][SetW-1:0]    ctl_dset_i,       // row
    input  logic           [Banks-1:0][RowW-1:0]    ctl_dwdata_i,     // encoded row
    output logic [Banks-1:0][Ways-1:0][RowW-1:0]    ctl_drdata_o,     // rows read
    input  logic           [SetW-1:0]               ctl_tr_set_i,     // set to read
    output logic           [Ways-1:0][EntryW-1:0]   ctl_tr_entry_o,   // its entries
    output logic           [Ways-1:0]               ctl_tr_rr_way_o,  // its round-robin way
    input  logic                                    ctl_tw_en_i,      // write an entry
    input  logic           [SetW-1:0]               ctl_tw_set_i,     // set
    input  logic           [Ways-1:0]               ctl_tw_way_i,     // one-hot way
    input  logic           [TagW-1:0]               ctl_tw_tag_i,     // tag
    input  logic           [1:0]                    ctl_tw_state_i,   // state
    input  logic                                    ctl_tw_rr_adv_i,  // advance the pointer
    input  logic                                    ctl_fill_wr_i,    // the writes are a fill
    // Fault injection (safety unit): the next line fill write of the tag and data arrays
    input  elm_inj_t                                inj_tag_i,        // tag array register
    input  elm_inj_t                                inj_data_i,       // data array register
    output logic           [1:0]                    inj_done_o,       // [0] tag, [1] data
    // Merge-buffer check of the M2 rows
    output logic           [NP-1:0][PageOffW-1:4]   m2_idx_o,         // set and bank in M2
    input  logic           [NP-1:0]                 mb_hit_i,         // row held there
    // MSHR lookup and allocation
    output logic           [NP-1:0][LineW-1:0]      mh_lk_line_o,     // line of each load
    output logic           [NP-1:0][1:0]            mh_lk_bank_o,     // its bank
    input  logic           [NP-1:0]                 mh_lk_hit_i,      // an MSHR holds it
    input  logic           [NP-1:0][MshrW-1:0]      mh_lk_id_i,       // that MSHR
    input  logic           [NP-1:0]                 mh_beat_ok_i,     // the bank's beat is in
    input  logic           [NP-1:0]                 mh_busy_i,        // bus error, fill started
    input  logic           [NP-1:0][RowDW-1:0]      mh_data_i,        // the bank's row
    output logic           [NP-1:0]                 mh_alloc_req_o,   // allocate for the line
    output logic           [NP-1:0][LineW-1:0]      mh_alloc_line_o,  // line address
    output logic           [NP-1:0][1:0]            mh_alloc_row_o,   // critical row
    input  logic           [NP-1:0]                 mh_alloc_gnt_i,   // allocated
    input  logic           [NP-1:0][MshrW-1:0]      mh_alloc_id_i,    // new MSHR
    // Prefetcher training
    output logic           [NP-1:0]                 pf_train_o,       // cacheable load, PC
    output logic           [NP-1:0][LdPcW-1:0]      pf_train_pc_o,    // PC bits [LdPcW:1]
    output logic           [NP-1:0][PaddrW-1:0]     pf_train_addr_o,  // physical address
    // Repair request to the controller
    output logic                                    rep_valid_o,      // a request
    output logic                                    rep_scrub_o,      // scrub (else inval.)
    output logic                                    rep_ecc_o,        // inval.: double error
    output logic           [SetW-1:0]               rep_set_o,        // set
    output logic           [Ways-1:0]               rep_way_o,        // one-hot way
    output logic           [1:0]                    rep_bank_o,       // bank (scrub)
    output logic           [TagW-1:0]               rep_tag_o,        // tag as read
    // Error events, one per load pipe
    output elm_err_event_t [NP-1:0]                 err_o
);

  // Data array
  logic [Banks-1:0][Ways-1:0]            d_en;
  logic [Banks-1:0]                      d_we;
  logic [Banks-1:0][SetW-1:0]            d_set;
  logic [Banks-1:0][RowW-1:0]            d_wdata;
  logic [Banks-1:0][Ways-1:0][RowW-1:0]  d_rdata;
  // Load pipe stages (M0 and M1 in elm_dcache_ldpipe)
  logic [NP-1:0][SetW-1:0]               m1_set;
  logic [NP-1:0][Ways-1:0][EntryW-1:0]   m1_entry;
  logic [NP-1:0]                         m2_valid;
  logic [NP-1:0]                         m2_go;
  logic [NP-1:0][PageOffW-1:4]           m2_idx;
  logic [NP-1:0][Ways-1:0][TagW-1:0]     m2_tag;
  logic [NP-1:0][Ways-1:0]               m2_live;
  logic [NP-1:0][Ways-1:0]               m2_dirty;
  logic [NP-1:0][Ways-1:0]               m2_par_way;
  logic [NP-1:0][Ways-1:0][RowDW-1:0]    m2_data;
  logic [NP-1:0][Ways-1:0][15:0]         m2_syn;
  logic [NP-1:0][Ways-1:0]               m2_single;
  logic [NP-1:0][Ways-1:0]               m2_double;
  logic [NP-1:0]                         hist_hit;
  // Fault injection
  logic [Banks-1:0][RowW-1:0]            c_dwdata_inj;
  logic [RowW-1:0]                       inj_data_flip;
  logic [EntryW-1:0]                     inj_tag_flip;

  assign ctl_drdata_o = d_rdata;
  assign m2_idx_o     = m2_idx;

  // ------------------------------------------------------------------------------------------
  // M0 (bank arbitration, data array read) and M1 (tag read), registered into M2
  // ------------------------------------------------------------------------------------------
  elm_dcache_ldpipe #(
      .Cfg(Cfg)
  ) u_ldpipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ld_req_i     (ld_req_i),
      .ctl_dreq_i   (ctl_dreq_i),
      .ctl_dwe_i    (ctl_dwe_i),
      .ctl_dway_i   (ctl_dway_i),
      .ctl_dset_i   (ctl_dset_i),
      .ctl_dwdata_i (c_dwdata_inj),
      .ctl_tw_en_i  (ctl_tw_en_i),
      .ctl_tw_set_i (ctl_tw_set_i),
      .d_en_o       (d_en),
      .d_we_o       (d_we),
      .d_set_o      (d_set),
      .d_wdata_o    (d_wdata),
      .d_rdata_i    (d_rdata),
      .m1_set_o     (m1_set),
      .m1_entry_i   (m1_entry),
      .m2_valid_o   (m2_valid),
      .m2_go_o      (m2_go),
      .m2_idx_o     (m2_idx),
      .m2_tag_o     (m2_tag),
      .m2_live_o    (m2_live),
      .m2_dirty_o   (m2_dirty),
      .m2_par_way_o (m2_par_way),
      .m2_data_o    (m2_data),
      .m2_syn_o     (m2_syn),
      .m2_single_o  (m2_single),
      .m2_double_o  (m2_double),
      .m2_hist_hit_o(hist_hit)
  );

  elm_dcache_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i   (clk_i),
      .en_i    (d_en),
      .we_i    (d_we),
      .set_i   (d_set),
      .wdata_i (d_wdata),
      .rdata_o (d_rdata)
  );

  elm_dcache_tags #(
      .Cfg  (Cfg),
      .NumRd(NP)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ld_set_i    (m1_set),
      .ld_entry_o  (m1_entry),
      .ctl_set_i   (ctl_tr_set_i),
      .ctl_entry_o (ctl_tr_entry_o),
      .ctl_rr_way_o(ctl_tr_rr_way_o),
      .wr_en_i     (ctl_tw_en_i),
      .wr_set_i    (ctl_tw_set_i),
      .wr_way_i    (ctl_tw_way_i),
      .wr_tag_i    (ctl_tw_tag_i),
      .wr_state_i  (ctl_tw_state_i),
      .rr_adv_i    (ctl_tw_rr_adv_i),
      .wr_flip_i   (inj_tag_flip)
  );

  // Fault injection into the next fill write (bank 0 row and tag entry)
  elm_dcache_inj u_inj (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inj_tag_i  (inj_tag_i),
      .inj_data_i (inj_data_i),
      .fill_wr_i  (ctl_fill_wr_i),
      .fill_set_i (ctl_tw_set_i),
      .data_flip_o(inj_data_flip),
      .tag_flip_o (inj_tag_flip),
      .done_o     (inj_done_o)
  );

  always_comb begin
    c_dwdata_inj    = ctl_dwdata_i;
    c_dwdata_inj[0] = ctl_dwdata_i[0] ^ inj_data_flip;
  end

  // ------------------------------------------------------------------------------------------
  // M2: compare, MSHR lookup and allocation, response, error events, repair request
  // ------------------------------------------------------------------------------------------
  elm_dcache_m2 #(
      .Cfg(Cfg)
  ) u_m2 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m2_valid_i     (m2_valid),
      .m2_go_i        (m2_go),
      .m2_idx_i       (m2_idx),
      .m2_tag_i       (m2_tag),
      .m2_live_i      (m2_live),
      .m2_dirty_i     (m2_dirty),
      .m2_par_way_i   (m2_par_way),
      .m2_data_i      (m2_data),
      .m2_syn_i       (m2_syn),
      .m2_single_i    (m2_single),
      .m2_double_i    (m2_double),
      .hist_hit_i     (hist_hit),
      .mb_hit_i       (mb_hit_i),
      .ld_tag_i       (ld_tag_i),
      .ld_rsp_o       (ld_rsp_o),
      .mh_lk_line_o   (mh_lk_line_o),
      .mh_lk_bank_o   (mh_lk_bank_o),
      .mh_lk_hit_i    (mh_lk_hit_i),
      .mh_lk_id_i     (mh_lk_id_i),
      .mh_beat_ok_i   (mh_beat_ok_i),
      .mh_busy_i      (mh_busy_i),
      .mh_data_i      (mh_data_i),
      .mh_alloc_req_o (mh_alloc_req_o),
      .mh_alloc_line_o(mh_alloc_line_o),
      .mh_alloc_row_o (mh_alloc_row_o),
      .mh_alloc_gnt_i (mh_alloc_gnt_i),
      .mh_alloc_id_i  (mh_alloc_id_i),
      .pf_train_o     (pf_train_o),
      .pf_train_pc_o  (pf_train_pc_o),
      .pf_train_addr_o(pf_train_addr_o),
      .rep_valid_o    (rep_valid_o),
      .rep_scrub_o    (rep_scrub_o),
      .rep_ecc_o      (rep_ecc_o),
      .rep_set_o      (rep_set_o),
      .rep_way_o      (rep_way_o),
      .rep_bank_o     (rep_bank_o),
      .rep_tag_o      (rep_tag_o),
      .err_o          (err_o)
  );

endmodule
