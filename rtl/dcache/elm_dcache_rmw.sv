// elm_dcache_rmw: store read-modify-write pipeline of the maintenance controller.
// One row per cycle enters from the controller's L stage (store hit or scrub). Stages:
// R (read request of the row in the hit way), D1 (register the read row), D2 (SECDED decode
// in the controller's shared decoder, merge the merge-buffer store bytes), W (encode in the
// shared encoder, write the row, line Dirty). A scrub writes only a corrected row.
// The line is Dirty at W when its tag was Dirty at L or an older stage in flight writes it.
// A double error in a clean line at W invalidates the line instead of writing it and sends
// the entry and every younger stage back to Pend (the stages are cancelled).
// Hazards: l_conflict_o flags an L row in the bank of D2 (that store would meet the W in R);
// the controller holds the store, so an R never meets a W in the same bank.
// r_nx_* and w_nx_* give the R read and W write of the next cycle (registered by the caller).
// Latency: four cycles from L to the W write. Handshakes: none; l_valid is taken at once,
// mb_done_o / mb_retry_o are one-cycle pulses per merge-buffer entry at W.
module elm_dcache_rmw
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg       = ElmCfgApplication,
    parameter int unsigned MbEntries = 4,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned Banks  = BeatsPerLine,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned RowW   = 2 * 72,
    localparam int unsigned RowDW  = RowBytes * 8,
    localparam int unsigned MbIdxW = (MbEntries > 1) ? $clog2(MbEntries) : 1,
    localparam int unsigned RowAW  = PaddrW - 4
) (
    // Clock and reset
    input  logic                                 clk_i,          // clock
    input  logic                                 rst_ni,         // asynchronous reset
    // L stage (controller lookup): a store hit, or a scrub from the repair slot, enters R
    input  logic                                 st_hit_i,       // the picked store hits
    input  logic            [MbIdxW-1:0]         st_idx_i,       // its merge-buffer entry
    input  logic            [RowAW-1:0]          st_row_i,       // its row address
    input  logic            [Ways-1:0]           st_way_i,       // one-hot hit way
    input  logic                                 st_dirty_i,     // tag reads Dirty at L
    input  logic                                 scrub_i,        // the repair scrubs a row
    input  logic            [1:0]                scrub_bank_i,   // its bank
    input  logic            [SetW-1:0]           scrub_set_i,    // set
    input  logic            [Ways-1:0]           scrub_way_i,    // way
    input  logic            [TagW-1:0]           scrub_tag_i,    // tag
    output logic                                 l_conflict_o,   // pick bank meets W next
    output logic                                 busy_o,         // a stage is valid
    // Data array: R read request, D1 read data, W write request
    output logic                                 r_valid_o,      // R reads a row
    output logic            [1:0]                r_bank_o,       // its bank
    output logic            [SetW-1:0]           r_set_o,        // its set
    output logic            [Ways-1:0]           r_way_o,        // its way
    output logic                                 r_nx_valid_o,   // R of the next cycle
    output logic            [1:0]                r_nx_bank_o,    // its bank
    output logic            [SetW-1:0]           r_nx_set_o,     // its set
    output logic            [Ways-1:0]           r_nx_way_o,     // its way
    input  logic [Banks-1:0][Ways-1:0][RowW-1:0] drdata_i,       // read rows (D1)
    output logic                                 w_wr_o,         // W writes the row
    output logic            [RowW-1:0]           w_code_o,       // encoded row, poisoned
    output logic                                 w_nx_wr_o,      // W writes next cycle
    output logic            [1:0]                w_nx_bank_o,    // its bank
    output logic            [SetW-1:0]           w_nx_set_o,     // its set
    output logic            [Ways-1:0]           w_nx_way_o,     // its way
    // W stage state (tag write, LSU pulse, error event)
    output logic                                 w_valid_o,      // W holds a row
    output logic                                 w_scrub_o,      // it is a scrub
    output logic                                 w_dirty_o,      // line Dirty before W
    output logic                                 w_inval_o,      // W invalidates the line
    output logic            [1:0]                w_bank_o,       // bank
    output logic            [SetW-1:0]           w_set_o,        // set
    output logic            [Ways-1:0]           w_way_o,        // one-hot way
    output logic            [TagW-1:0]           w_tag_o,        // tag
    output logic                                 w_single_o,     // corrected error in D2
    output logic                                 w_double_o,     // double error in D2
    output logic            [15:0]               w_syn_o,        // syndromes of the row
    // Shared SECDED decoder (D2) and encoder (W) of the controller
    output logic            [RowW-1:0]           dec_row_o,      // D2 raw row
    input  logic            [RowDW-1:0]          dec_data_i,     // corrected row
    input  logic            [1:0]                dec_single_i,   // per word single error
    input  logic            [1:0]                dec_double_i,   // per word double error
    input  logic            [15:0]               dec_syn_i,      // per word syndromes
    output logic            [RowDW-1:0]          enc_data_o,     // W merged row
    input  logic            [RowW-1:0]           enc_code_i,     // its code
    // Merge buffer
    output logic            [MbIdxW-1:0]         mb_rd_idx_o,    // entry read in D2
    input  logic            [RowDW-1:0]          mb_rd_data_i,   // its data
    input  logic            [RowBytes-1:0]       mb_rd_be_i,     // its byte enables
    output logic            [MbEntries-1:0]      mb_done_o,      // entries written
    output logic            [MbEntries-1:0]      mb_retry_o      // entries back to Pend
);

  // Bank fields are two bits wide and a row is two 64-bit words (one SECDED word each).
  if (Banks != 4) begin : gen_chk_banks
    $fatal(1, "elm_dcache_rmw: BeatsPerLine must be 4");
  end

  // Row entering R: a store hit or a scrub (the RMW adds Dirty from older stages in flight)
  logic              l_valid;
  logic              l_scrub;
  logic              l_dirty;
  logic [MbIdxW-1:0] l_idx;
  logic [1:0]        l_bank;
  logic [SetW-1:0]   l_set;
  logic [Ways-1:0]   l_way;
  logic [TagW-1:0]   l_tag;

  always_comb begin
    l_valid = 1'b0;
    l_scrub = 1'b0;
    l_dirty = 1'b0;
    l_idx   = '0;
    l_bank  = '0;
    l_set   = '0;
    l_way   = '0;
    l_tag   = '0;
    if (st_hit_i) begin
      l_valid = 1'b1;
      l_dirty = st_dirty_i;
      l_idx   = st_idx_i;
      l_bank  = st_row_i[1:0];
      l_set   = st_row_i[SetW+1:2];
      l_way   = st_way_i;
      l_tag   = st_row_i[RowAW-1:SetW+2];
    end else if (scrub_i) begin
      l_valid = 1'b1;
      l_scrub = 1'b1;
      l_bank  = scrub_bank_i;
      l_set   = scrub_set_i;
      l_way   = scrub_way_i;
      l_tag   = scrub_tag_i;
    end
  end
  if (RowBytes != 16) begin : gen_chk_row
    $fatal(1, "elm_dcache_rmw: RowBytes must be 16");
  end
  if (MbEntries < 2) begin : gen_chk_mb
    $fatal(1, "elm_dcache_rmw: MbEntries must be at least 2");
  end

  // One stage of the pipeline
  typedef struct packed {
    logic              valid;
    logic              scrub;     // repair: no store bytes, write only when corrected
    logic              dirty;     // line Dirty at L or by an older stage in flight
    logic [MbIdxW-1:0] idx;       // merge-buffer entry
    logic [1:0]        bank;
    logic [SetW-1:0]   set;
    logic [Ways-1:0]   way;
    logic [TagW-1:0]   tag;
  } rmw_stage_t;

  rmw_stage_t                  r_q;
  rmw_stage_t                  d1_q;
  rmw_stage_t                  d2_q;
  rmw_stage_t                  w_q;
  rmw_stage_t                  r_d;
  logic       [RowW-1:0]       d2_row_q;      // raw row read by the RMW
  logic       [RowDW-1:0]      w_data_q;      // merged row
  logic       [1:0]            w_single_q;
  logic       [1:0]            w_double_q;
  logic       [15:0]           w_syn_q;
  logic       [1:0]            w_full_q;      // store overwrote all bytes of the word
  logic                        rmw_dirty;     // an older stage writes the L line Dirty
  logic       [RowDW-1:0]      d2_merged;

  assign busy_o = r_q.valid || d1_q.valid || d2_q.valid || w_q.valid;

  // The tag flops show Dirty only from the cycle after a W stage; an older store in R, D1,
  // D2 or W to the same set and way makes the line Dirty before this store reaches W.
  always_comb begin
    rmw_dirty = 1'b0;
    if (r_q.valid && !r_q.scrub && (r_q.set == l_set) && (|(r_q.way & l_way))) begin
      rmw_dirty = 1'b1;
    end
    if (d1_q.valid && !d1_q.scrub && (d1_q.set == l_set) && (|(d1_q.way & l_way))) begin
      rmw_dirty = 1'b1;
    end
    if (d2_q.valid && !d2_q.scrub && (d2_q.set == l_set) && (|(d2_q.way & l_way))) begin
      rmw_dirty = 1'b1;
    end
    if (w_q.valid && !w_q.scrub && (w_q.set == l_set) && (|(w_q.way & l_way))) begin
      rmw_dirty = 1'b1;
    end
  end

  always_comb begin
    r_d       = '0;
    r_d.valid = l_valid;
    r_d.scrub = l_scrub;
    r_d.dirty = l_valid && (l_dirty || (!l_scrub && rmw_dirty));
    r_d.idx   = l_idx;
    r_d.bank  = l_bank;
    r_d.set   = l_set;
    r_d.way   = l_way;
    r_d.tag   = l_tag;
  end

  // The store L stage shares the controller's Idle cycle with a running pipeline.
  assign l_conflict_o = d2_q.valid && (d2_q.bank == st_row_i[1:0]);
  assign w_inval_o    = w_q.valid && !w_q.scrub && (|w_double_q) && !w_q.dirty;

  // Array requests and W state
  assign r_valid_o  = r_q.valid;
  assign r_bank_o   = r_q.bank;
  assign r_set_o    = r_q.set;
  assign r_way_o    = r_q.way;
  // W writes a corrected or merged row; a scrub without a single error and an invalidate
  // do not write.
  assign w_wr_o     = w_q.valid && !w_inval_o && (!w_q.scrub || (|w_single_q));
  assign w_valid_o  = w_q.valid;
  assign w_scrub_o  = w_q.scrub;
  assign w_dirty_o  = w_q.dirty;
  assign w_bank_o   = w_q.bank;
  assign w_set_o    = w_q.set;
  assign w_way_o    = w_q.way;
  assign w_tag_o    = w_q.tag;
  assign w_single_o = |w_single_q;
  assign w_double_o = |w_double_q;
  assign w_syn_o    = w_syn_q;
  assign dec_row_o  = d2_row_q;
  assign enc_data_o = w_data_q;

  // Data-array requests of the next cycle (the controller registers them): R and W as they
  // are after the edge. The W write follows from D2's decode: no write for a double error in
  // a clean line (invalidation) nor for a scrub without a single error.
  assign r_nx_valid_o = r_d.valid && !w_inval_o;
  assign r_nx_bank_o  = r_d.bank;
  assign r_nx_set_o   = r_d.set;
  assign r_nx_way_o   = r_d.way;
  assign w_nx_wr_o    = d2_q.valid && !w_inval_o &&
                        !(!d2_q.scrub && (|dec_double_i) && !d2_q.dirty) &&
                        (!d2_q.scrub || (|dec_single_i));
  assign w_nx_bank_o  = d2_q.bank;
  assign w_nx_set_o   = d2_q.set;
  assign w_nx_way_o   = d2_q.way;

  // A word with a double error that the store did not overwrite whole is poisoned: two check
  // bits are flipped so the next read reports the double error again.
  always_comb begin
    w_code_o = enc_code_i;
    for (int unsigned k = 0; k < 2; k++) begin
      if (w_double_q[k] && !w_full_q[k]) begin
        w_code_o[72*k+64+:2] = ~enc_code_i[72*k+64+:2];
      end
    end
  end

  // D2 merge of the store bytes into the corrected row
  always_comb begin
    d2_merged = dec_data_i;
    for (int unsigned k = 0; k < RowBytes; k++) begin
      if (!d2_q.scrub && mb_rd_be_i[k]) begin
        d2_merged[8*k+:8] = mb_rd_data_i[8*k+:8];
      end
    end
  end
  assign mb_rd_idx_o = d2_q.idx;

  // Merge-buffer results: W frees its entry or (double error in a clean line) sends it and
  // every younger stage back to Pend.
  always_comb begin
    mb_done_o  = '0;
    mb_retry_o = '0;
    if (w_q.valid && !w_q.scrub) begin
      if (w_inval_o) begin
        mb_retry_o[w_q.idx] = 1'b1;
      end else begin
        mb_done_o[w_q.idx] = 1'b1;
      end
    end
    if (w_inval_o) begin
      if (r_q.valid && !r_q.scrub) mb_retry_o[r_q.idx] = 1'b1;
      if (d1_q.valid && !d1_q.scrub) mb_retry_o[d1_q.idx] = 1'b1;
      if (d2_q.valid && !d2_q.scrub) mb_retry_o[d2_q.idx] = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q  <= '0;
      d1_q <= '0;
      d2_q <= '0;
      w_q  <= '0;
    end else begin
      // A W invalidation cancels every younger stage (their entries went back to Pend).
      r_q  <= w_inval_o ? '0 : r_d;
      d1_q <= w_inval_o ? '0 : r_q;
      d2_q <= w_inval_o ? '0 : d1_q;
      w_q  <= w_inval_o ? '0 : d2_q;
    end
  end

  // Datapath: D1 way select of the read row, D2 merge and decode results
  always_ff @(posedge clk_i) begin
    if (d1_q.valid) begin
      d2_row_q <= drdata_i[d1_q.bank][0];
      for (int unsigned w = 0; w < Ways; w++) begin
        if (d1_q.way[w]) begin
          d2_row_q <= drdata_i[d1_q.bank][w];
        end
      end
    end
    if (d2_q.valid) begin
      w_data_q   <= d2_merged;
      w_single_q <= dec_single_i;
      w_double_q <= dec_double_i;
      w_syn_q    <= dec_syn_i;
      w_full_q   <= {&mb_rd_be_i[15:8], &mb_rd_be_i[7:0]} & {2{!d2_q.scrub}};
    end
  end

`ifndef SYNTHESIS
  a_rmw_way_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_q.valid |-> $onehot(r_q.way))
  else $error("elm_dcache_rmw: RMW way not one-hot");
  a_no_rw_bank_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_q.valid && w_q.valid) |-> (r_q.bank != w_q.bank))
  else $error("elm_dcache_rmw: RMW read and write in the same bank");
`endif

endmodule
