// elm_dcache_tagport: tag port of the D-cache maintenance controller (elm_dcache_ctrl).
// Lookup: the entries of the set read by the controller are compared with its tag in all
// ways (state and even parity checked per way in parallel): hit way, Dirty, first way with
// a parity error and its tag, and the victim of a fill (the first invalid way, else the
// set's round-robin way) with its tag, state and validity.
// Tag write of the cycle, at most one, by priority: atomic W (Dirty, Clean or invalidate),
// fill FW (Clean or Dirty, round-robin pointer advanced), RMW W (Dirty, or invalidate after
// a double error in a clean line), snoop probe (Invalid or Clean), repair invalidation (only
// if the way still fails parity, or still holds the reported tag and is clean). Every
// invalidation and every eviction of a valid line pulses lsu_inv_o with the line.
// Snoop answer of the probe cycle (write-back buffer, sent refill or tags), or of V2 for a
// dirty line that a cleaning op reads (V0-V2) for its CD.
// Latency: combinational (the write takes effect at the next edge). Handshakes: none.
module elm_dcache_tagport
  import elm_pkg::*;
#(
    parameter elm_cfg_t     Cfg    = ElmCfgApplication,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned EntryW = TagW + 3,
    localparam int unsigned LineW  = PaddrW - LineOffW,
    localparam int unsigned DataW  = LineBytes * 8
) (
    // Clock and reset (assertions only)
    input  logic                         clk_i,           // clock
    input  logic                         rst_ni,          // asynchronous reset
    // Lookup of the controller's tag read
    input  logic [Ways-1:0][EntryW-1:0]  tr_entry_i,      // entries of the set
    input  logic [Ways-1:0]              tr_rr_way_i,     // its round-robin way
    input  logic           [SetW-1:0]    tr_set_i,        // the set
    input  logic           [TagW-1:0]    cmp_tag_i,       // tag compared
    output logic           [Ways-1:0]    way_match_o,     // hit way (good parity)
    output logic           [Ways-1:0]    way_tag_eq_o,    // valid ways holding the tag
    output logic           [Ways-1:0]    way_dirty_o,     // Dirty ways
    output logic           [Ways-1:0]    way_par_o,       // ways failing parity
    output logic           [Ways-1:0]    par_first_o,     // first of them
    output logic           [TagW-1:0]    par_tag_o,       // its tag as read
    output logic                         lk_hit_o,        // the line is present
    output logic                         lk_dirty_o,      // and Dirty
    output logic           [Ways-1:0]    victim_o,        // victim way of a fill
    output logic                         victim_valid_o,  // it holds a line
    output logic                         victim_dirty_o,  // that is Dirty
    output logic           [TagW-1:0]    victim_tag_o,    // its tag
    // Writers of the cycle
    input  logic                         st_fw_i,         // fill write
    input  logic                         st_amow_i,       // atomic W
    input  logic           [LineW-1:0]   fill_line_i,     // filled line
    input  logic                         fill_dirty_i,    // filled Dirty
    input  logic           [Ways-1:0]    rd_way_i,        // fill victim or atomic way
    input  logic           [SetW-1:0]    rd_set_i,        // atomic set
    input  logic           [LineW-1:0]   rd_line_i,       // victim or atomic line
    input  logic                         rd_valid_i,      // victim held a line
    input  logic                         rd_dirty_i,      // atomic: line was Dirty
    input  logic                         amo_wr_i,        // atomic: W writes the line
    input  logic                         amo_inv_i,       // atomic: W invalidates
    input  logic                         w_valid_i,       // RMW W holds a row
    input  logic                         w_scrub_i,       // a scrub (no tag write)
    input  logic                         w_inval_i,       // W invalidates the line
    input  logic           [SetW-1:0]    w_set_i,         // W set
    input  logic           [Ways-1:0]    w_way_i,         // W way
    input  logic           [TagW-1:0]    w_tag_i,         // W tag
    input  logic                         go_snp_i,        // snoop probe
    input  elm_snoop_op_e                snp_op_i,        // its op
    input  logic                         snp_on_mshr_i,   // its line's refill read was sent
    input  logic                         snp_mshr_err_i,  // that refill had a bus error
    input  logic                         wb_snp_hit_i,    // the write-back buffer holds it
    input  logic           [DataW-1:0]   wb_snp_data_i,   // its data
    output logic                         wb_snp_take_o,   // snoop took the entry
    input  logic                         st_v2_i,         // V2 of a line read
    input  logic                         rd_snoop_i,      // the read is the snoop's
    input  logic           [DataW-1:0]   vline_i,         // the decoded line
    output logic                         snp_done_o,      // snoop applied
    output logic                         snp_hit_o,       // line present
    output logic                         snp_dirty_o,     // was dirty
    output logic                         snp_data_o,      // line follows
    output logic           [DataW-1:0]   snp_line_data_o, // the line
    input  logic                         go_rep_i,        // repair
    input  logic                         rep_scrub_i,     // a scrub (RMW, no tag write here)
    input  logic           [Ways-1:0]    rep_way_i,       // reported way
    // Tag array write port
    output logic                         tw_en_o,         // write an entry
    output logic           [SetW-1:0]    tw_set_o,        // set
    output logic           [Ways-1:0]    tw_way_o,        // one-hot way
    output logic           [TagW-1:0]    tw_tag_o,        // tag
    output logic           [1:0]         tw_state_o,      // state
    output logic                         tw_rr_adv_o,     // advance the pointer
    // Line leaving the cache or snooped (LSU reservation and load ordering)
    output logic                         lsu_inv_o,       // one-cycle pulse
    output logic           [LineW-1:0]   lsu_inv_line_o   // the line
);

  localparam logic [1:0] StInvalid = 2'b00;
  localparam logic [1:0] StClean = 2'b01;
  localparam logic [1:0] StDirty = 2'b11;

  logic [Ways-1:0] way_inv;
  logic            snp_inv_op;  // invalidate or clean-and-invalidate
  logic            snp_clean;   // an op that asks for dirty data (not a plain invalidate)

  assign snp_inv_op = (snp_op_i == SnoopInv) || (snp_op_i == SnoopCleanInv);
  assign snp_clean  = (snp_op_i != SnoopInv);

  // ------------------------------------------------------------------------------------------
  // Lookup
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_par_o[w]    = ^tr_entry_i[w];
      way_inv[w]      = (tr_entry_i[w][2:1] == StInvalid);
      way_dirty_o[w]  = (tr_entry_i[w][2:1] == StDirty);
      way_tag_eq_o[w] = !way_inv[w] && (tr_entry_i[w][EntryW-1:3] == cmp_tag_i);
      way_match_o[w]  = way_tag_eq_o[w] && !way_par_o[w];
    end
  end

  // First way with a tag parity error and its tag as read
  assign par_first_o = way_par_o & (~way_par_o + 1'b1);
  always_comb begin
    par_tag_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (par_first_o[w]) begin
        par_tag_o = par_tag_o | tr_entry_i[w][EntryW-1:3];
      end
    end
  end

  assign lk_hit_o       = |way_match_o;
  assign lk_dirty_o     = |(way_match_o & way_dirty_o);

  assign victim_o       = (|way_inv) ? (way_inv & (~way_inv + 1'b1)) : tr_rr_way_i;
  assign victim_valid_o = !(|(victim_o & way_inv));
  assign victim_dirty_o = |(victim_o & way_dirty_o);

  always_comb begin
    victim_tag_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (victim_o[w]) begin
        victim_tag_o = victim_tag_o | tr_entry_i[w][EntryW-1:3];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Tag writes: atomic W, fill write, RMW write, snoop probe, repair invalidate (one per cycle)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    tw_en_o        = 1'b0;
    tw_set_o       = tr_set_i;
    tw_way_o       = way_match_o;
    tw_tag_o       = cmp_tag_i;
    tw_state_o     = StInvalid;
    tw_rr_adv_o    = 1'b0;
    lsu_inv_o      = 1'b0;
    lsu_inv_line_o = {cmp_tag_i, tr_set_i};
    if (st_amow_i) begin
      tw_en_o        = 1'b1;
      tw_set_o       = rd_set_i;
      tw_way_o       = rd_way_i;
      tw_tag_o       = rd_line_i[LineW-1:SetW];
      tw_state_o     = amo_inv_i ? StInvalid : ((amo_wr_i || rd_dirty_i) ? StDirty : StClean);
      lsu_inv_o      = amo_inv_i;
      lsu_inv_line_o = rd_line_i;
    end else if (st_fw_i) begin
      tw_en_o        = 1'b1;
      tw_set_o       = fill_line_i[SetW-1:0];
      tw_way_o       = rd_way_i;
      tw_tag_o       = fill_line_i[LineW-1:SetW];
      tw_state_o     = fill_dirty_i ? StDirty : StClean;
      tw_rr_adv_o    = 1'b1;
      lsu_inv_o      = rd_valid_i;
      lsu_inv_line_o = rd_line_i;
    end else if (w_valid_i) begin
      tw_en_o        = !w_scrub_i;
      tw_set_o       = w_set_i;
      tw_way_o       = w_way_i;
      tw_tag_o       = w_tag_i;
      tw_state_o     = w_inval_i ? StInvalid : StDirty;
      lsu_inv_o      = w_inval_i;
      lsu_inv_line_o = {w_tag_i, w_set_i};
    end else if (go_snp_i) begin
      tw_en_o    = !wb_snp_hit_i && lk_hit_o && (snp_inv_op || lk_dirty_o);
      tw_state_o = snp_inv_op ? StInvalid : StClean;
      lsu_inv_o  = snp_inv_op;
    end else if (go_rep_i && !rep_scrub_i) begin
      // The entry is dropped if it still fails parity or still holds the reported tag and is
      // clean. A store may have made the line Dirty since the report (the RMW pipeline is
      // empty here, so the tag flops are current): dropping it would lose the store.
      tw_en_o   = |(((way_tag_eq_o & ~way_dirty_o) | way_par_o) & rep_way_i);
      tw_way_o  = rep_way_i;
      lsu_inv_o = tw_en_o;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Snoop answer: from the write-back buffer (its data; an unsent write is dropped, a sent
  // one answers no later snoop), from a sent refill (not in the tags yet; a bus error brings
  // nothing), from the tags in the probe cycle, or for a dirty line of a cleaning op from the
  // line read in V2
  // ------------------------------------------------------------------------------------------
  always_comb begin
    snp_done_o      = 1'b0;
    snp_hit_o       = 1'b0;
    snp_dirty_o     = 1'b0;
    snp_data_o      = 1'b0;
    snp_line_data_o = vline_i;
    wb_snp_take_o   = 1'b0;
    if (go_snp_i) begin
      if (wb_snp_hit_i) begin
        snp_done_o      = 1'b1;
        snp_hit_o       = 1'b1;
        snp_dirty_o     = 1'b1;
        snp_data_o      = snp_clean;
        snp_line_data_o = wb_snp_data_i;
        wb_snp_take_o   = 1'b1;
      end else if (snp_on_mshr_i) begin
        snp_done_o = 1'b1;
        snp_hit_o  = !snp_mshr_err_i;
      end else if (!(lk_hit_o && lk_dirty_o && snp_clean)) begin
        snp_done_o  = 1'b1;
        snp_hit_o   = lk_hit_o;
        snp_dirty_o = lk_dirty_o;
      end
    end else if (st_v2_i && rd_snoop_i) begin
      snp_done_o  = 1'b1;
      snp_hit_o   = 1'b1;
      snp_dirty_o = 1'b1;
      snp_data_o  = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_way_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_match_o))
  else $error("elm_dcache_tagport: line present in two ways");
  a_write_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tw_en_o |-> $onehot(tw_way_o))
  else $error("elm_dcache_tagport: tag write way not one-hot");
`endif

endmodule
