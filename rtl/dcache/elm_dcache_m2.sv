// elm_dcache_m2: M2 stage of the D-cache load pipes (one elm_dcache_lookup per pipe).
// Per pipe: tag compare, hit way's row (corrected in M1) and error flags, then the
// combinational response: hit (array row, or the MSHR line buffer when the bank's beat is
// in), miss_ok with an MSHR (merged into the line's MSHR, a new one, or pipe 0's new one),
// or nack (row not read or not current: bank taken, written in the last cycle, held in the
// merge buffer; tag parity error; double error in a clean line; the line's MSHR has a bus
// error or has started its fill; MSHRs full). A non-cacheable miss gets neither.
// Also per pipe: the error event (tag parity, data single or double error), and the
// prefetcher's training; for the pipes together the repair request (pipe 0 first: scrub a
// single error, invalidate a clean line's double error or a way with bad parity).
// Latency: combinational in M2. Handshakes: none (the MSHR grants are combinational).
module elm_dcache_m2
  import elm_pkg::*;
#(
    parameter elm_cfg_t     Cfg    = ElmCfgApplication,
    localparam int unsigned NP     = Cfg.NumAddrPipes,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned RowDW  = RowBytes * 8,
    localparam int unsigned LineW  = PaddrW - LineOffW,
    localparam int unsigned MshrW  = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1
) (
    // Clock and reset
    input  logic                                 clk_i,            // clock
    input  logic                                 rst_ni,           // asynchronous reset
    // Loads in M2: the M2 registers of elm_dcache_ldpipe and the physical address
    input  logic           [NP-1:0]              m2_valid_i,       // a load is in M2
    input  logic           [NP-1:0]              m2_go_i,          // its row was read
    input  logic           [NP-1:0][PageOffW-1:4] m2_idx_i,        // its set and bank
    input  logic [NP-1:0][Ways-1:0][TagW-1:0]    m2_tag_i,         // tags of the set
    input  logic [NP-1:0][Ways-1:0]              m2_live_i,        // valid, parity good
    input  logic [NP-1:0][Ways-1:0]              m2_dirty_i,       // state Dirty
    input  logic [NP-1:0][Ways-1:0]              m2_par_way_i,     // first bad-parity way
    input  logic [NP-1:0][Ways-1:0][RowDW-1:0]   m2_data_i,        // corrected rows
    input  logic [NP-1:0][Ways-1:0][15:0]        m2_syn_i,         // their syndromes
    input  logic [NP-1:0][Ways-1:0]              m2_single_i,      // corrected error
    input  logic [NP-1:0][Ways-1:0]              m2_double_i,      // uncorrectable error
    input  logic           [NP-1:0]              hist_hit_i,       // row written last cycle
    input  logic           [NP-1:0]              mb_hit_i,         // row in the merge buffer
    input  elm_dc_ld_tag_t [NP-1:0]              ld_tag_i,         // physical address, kill
    output elm_dc_ld_rsp_t [NP-1:0]              ld_rsp_o,         // response
    // MSHR lookup and allocation
    output logic           [NP-1:0][LineW-1:0]   mh_lk_line_o,     // line of each load
    output logic           [NP-1:0][1:0]         mh_lk_bank_o,     // its bank
    input  logic           [NP-1:0]              mh_lk_hit_i,      // an MSHR holds the line
    input  logic           [NP-1:0][MshrW-1:0]   mh_lk_id_i,       // that MSHR
    input  logic           [NP-1:0]              mh_beat_ok_i,     // the bank's beat is in
    input  logic           [NP-1:0]              mh_busy_i,        // bus error or fill started
    input  logic           [NP-1:0][RowDW-1:0]   mh_data_i,        // the bank's row
    output logic           [NP-1:0]              mh_alloc_req_o,   // allocate for the line
    output logic           [NP-1:0][LineW-1:0]   mh_alloc_line_o,  // line address
    output logic           [NP-1:0][1:0]         mh_alloc_row_o,   // critical row
    input  logic           [NP-1:0]              mh_alloc_gnt_i,   // allocated
    input  logic           [NP-1:0][MshrW-1:0]   mh_alloc_id_i,    // new MSHR
    // Prefetcher training
    output logic           [NP-1:0]              pf_train_o,       // a cacheable load with PC
    output logic           [NP-1:0][LdPcW-1:0]   pf_train_pc_o,    // PC bits [LdPcW:1]
    output logic           [NP-1:0][PaddrW-1:0]  pf_train_addr_o,  // physical address
    // Repair request to the controller (one slot)
    output logic                                 rep_valid_o,      // a request
    output logic                                 rep_scrub_o,      // scrub (else invalidate)
    output logic                                 rep_ecc_o,        // invalidate: double error
    output logic           [SetW-1:0]            rep_set_o,        // set
    output logic           [Ways-1:0]            rep_way_o,        // one-hot way
    output logic           [1:0]                 rep_bank_o,       // bank (scrub)
    output logic           [TagW-1:0]            rep_tag_o,        // tag as read
    // Error events, one per pipe
    output elm_err_event_t [NP-1:0]              err_o
);

  logic [NP-1:0]                 l_hit;
  logic [NP-1:0][Ways-1:0]       l_hit_way;
  logic [NP-1:0]                 l_dirty;
  logic [NP-1:0][RowDW-1:0]      l_data;
  logic [NP-1:0]                 l_single;
  logic [NP-1:0]                 l_double;
  logic [NP-1:0][15:0]           l_syn;
  logic [NP-1:0]                 l_par;
  logic [NP-1:0][Ways-1:0]       l_par_way;
  logic [NP-1:0]                 l_par_dirty;
  logic [NP-1:0][TagW-1:0]       l_par_tag;
  logic [NP-1:0]                 act;             // a live load in M2
  logic [NP-1:0]                 base_ok;
  logic [NP-1:0]                 nack_base;
  logic [NP-1:0]                 miss_cand;
  logic [NP-1:0]                 merged_p0;
  logic [NP-1:0][LineW-1:0]      ld_line;

  for (genvar p = 0; p < NP; p++) begin : gen_m2
    elm_dcache_lookup #(
        .Cfg(Cfg)
    ) u_lookup (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .way_tag_i   (m2_tag_i[p]),
        .way_live_i  (m2_live_i[p]),
        .way_dirty_i (m2_dirty_i[p]),
        .par_way_i   (m2_par_way_i[p]),
        .way_data_i  (m2_data_i[p]),
        .way_syn_i   (m2_syn_i[p]),
        .way_single_i(m2_single_i[p]),
        .way_double_i(m2_double_i[p]),
        .tag_i       (ld_tag_i[p].paddr[PaddrW-1:PageOffW]),
        .hit_o       (l_hit[p]),
        .hit_way_o   (l_hit_way[p]),
        .hit_dirty_o (l_dirty[p]),
        .data_o      (l_data[p]),
        .ecc_single_o(l_single[p]),
        .ecc_double_o(l_double[p]),
        .syndrome_o  (l_syn[p]),
        .par_err_o   (l_par[p]),
        .par_way_o   (l_par_way[p]),
        .par_dirty_o (l_par_dirty[p])
    );

    always_comb begin
      l_par_tag[p] = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (l_par_way[p][w]) begin
          l_par_tag[p] = l_par_tag[p] | m2_tag_i[p][w];
        end
      end
    end

    assign ld_line[p]    = ld_tag_i[p].paddr[PaddrW-1:LineOffW];
    assign act[p]      = m2_valid_i[p] && ld_tag_i[p].valid;
    // The row was read and is current: errors found here are real
    assign base_ok[p]    = act[p] && m2_go_i[p] && !hist_hit_i[p] && !mb_hit_i[p];
    assign nack_base[p]  = !base_ok[p] || l_par[p] || (l_hit[p] && l_double[p] && !l_dirty[p]) ||
                           (!l_hit[p] && mh_lk_hit_i[p] && mh_busy_i[p]);
    // A cacheable load that misses the tags and the MSHRs, with a current row and no parity
    // error (the other nack causes need a hit or an MSHR hit)
    assign miss_cand[p]  = base_ok[p] && !l_par[p] && !l_hit[p] && !mh_lk_hit_i[p] &&
                           ld_tag_i[p].cacheable;
    assign mh_lk_line_o[p] = ld_line[p];
    assign mh_lk_bank_o[p] = m2_idx_i[p][5:4];

    if (p == 0) begin : gen_alloc0
      assign merged_p0[p]     = 1'b0;
      assign mh_alloc_req_o[p]  = miss_cand[p];
    end else begin : gen_allocx
      // A second miss to pipe 0's new line merges into pipe 0's allocation.
      assign merged_p0[p]    = miss_cand[p] && miss_cand[0] && (ld_line[p] == ld_line[0]) &&
                               mh_alloc_gnt_i[0];
      assign mh_alloc_req_o[p] = miss_cand[p] && !(miss_cand[0] && (ld_line[p] == ld_line[0]));
    end
    assign mh_alloc_line_o[p] = ld_line[p];
    assign mh_alloc_row_o[p]  = ld_tag_i[p].paddr[5:4];

    // Response, flat: each flag is an AND of act, the nack causes and one lookup result, so
    // that the tag compare, the MSHR lookup and the MSHR grant meet in one or two levels. The
    // row and the MSHR identifier are not gated (the LSU reads them only with hit or miss_ok):
    // the row is the hit way's (zero without a hit way) or else the MSHR line buffer's.
    always_comb begin
      ld_rsp_o[p]            = '0;
      ld_rsp_o[p].hit        = act[p] && !nack_base[p] &&
                               (l_hit[p] || (mh_lk_hit_i[p] && mh_beat_ok_i[p]));
      ld_rsp_o[p].data       = l_data[p] | (l_hit[p] ? '0 : mh_data_i[p]);
      ld_rsp_o[p].ecc_single = act[p] && !nack_base[p] && l_hit[p] && l_single[p];
      ld_rsp_o[p].ecc_double = act[p] && !nack_base[p] && l_hit[p] && l_double[p];
      ld_rsp_o[p].miss_ok    = act[p] && !nack_base[p] && !l_hit[p] &&
                               (mh_lk_hit_i[p] ? (!mh_beat_ok_i[p] && ld_tag_i[p].cacheable) :
                                                 (mh_alloc_gnt_i[p] || merged_p0[p]));
      ld_rsp_o[p].mshr_id    = mh_lk_hit_i[p]    ? 3'(mh_lk_id_i[p]) :
                               mh_alloc_gnt_i[p] ? 3'(mh_alloc_id_i[p]) : 3'(mh_alloc_id_i[0]);
      // MSHRs full (a non-cacheable miss gets neither miss_ok nor nack)
      ld_rsp_o[p].nack       = act[p] && (nack_base[p] ||
                               (!l_hit[p] && !mh_lk_hit_i[p] && ld_tag_i[p].cacheable &&
                                !mh_alloc_gnt_i[p] && !merged_p0[p]));
    end

    // Error events of the pipe
    always_comb begin
      err_o[p] = '0;
      if (base_ok[p] && l_par[p]) begin
        err_o[p] = '{
            valid: 1'b1,
            src: ErrSrcDcTag,
            sev: l_par_dirty[p] ? SevUncorrected : SevCorrected,
            addr: {ld_line[p], 6'b000000},
            syndrome: '0
        };
      end else if (base_ok[p] && l_hit[p] && (l_single[p] || l_double[p])) begin
        err_o[p] = '{
            valid: 1'b1,
            src: ErrSrcDcData,
            sev: (l_double[p] && l_dirty[p]) ? SevUncorrected : SevCorrected,
            addr: {ld_tag_i[p].paddr[PaddrW-1:4], 4'b0000},
            syndrome: l_syn[p]
        };
      end
    end
  end

  // Prefetcher training: the cacheable loads in M2 that carry their PC
  for (genvar p = 0; p < NP; p++) begin : gen_pf_train
    assign pf_train_o[p]      = act[p] && ld_tag_i[p].cacheable && ld_tag_i[p].pc_valid;
    assign pf_train_pc_o[p]   = ld_tag_i[p].pc;
    assign pf_train_addr_o[p] = ld_tag_i[p].paddr;
  end

  // Repair request: pipe 0 first. Tag parity: invalidate that way; double error in a clean
  // line: invalidate it; single error: scrub the row.
  always_comb begin
    rep_valid_o = 1'b0;
    rep_scrub_o = 1'b0;
    rep_ecc_o   = 1'b0;
    rep_set_o   = '0;
    rep_way_o   = '0;
    rep_bank_o  = '0;
    rep_tag_o   = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (base_ok[p] && (l_par[p] || (l_hit[p] && (l_single[p] || l_double[p]))) &&
          !(l_hit[p] && l_double[p] && l_dirty[p] && !l_par[p])) begin
        rep_valid_o = 1'b1;
        rep_scrub_o = !l_par[p] && l_single[p];
        rep_ecc_o   = !l_par[p] && !l_single[p];
        rep_set_o   = m2_idx_i[p][PageOffW-1:6];
        rep_way_o   = l_par[p] ? l_par_way[p] : l_hit_way[p];
        rep_bank_o  = m2_idx_i[p][5:4];
        rep_tag_o   = l_par[p] ? l_par_tag[p] : ld_tag_i[p].paddr[PaddrW-1:PageOffW];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : gen_sva
    a_rsp_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {ld_rsp_o[p].hit, ld_rsp_o[p].miss_ok, ld_rsp_o[p].nack}
    ))
    else $error("elm_dcache_m2: load response with more than one of hit, miss_ok, nack");
    a_rsp_only_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !act[p] |-> !(ld_rsp_o[p].hit || ld_rsp_o[p].miss_ok || ld_rsp_o[p].nack))
    else $error("elm_dcache_m2: response for a load that is not in M2");
    a_alloc_only_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mh_alloc_req_o[p] |-> (act[p] && ld_tag_i[p].cacheable))
    else $error("elm_dcache_m2: MSHR allocation without a cacheable load");
  end
`endif

endmodule
