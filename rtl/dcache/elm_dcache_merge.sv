// elm_dcache_merge: store merge buffer between the store buffer and the data array.
// Each entry holds one 16-byte row (address [55:4], data, byte enables) in one of four
// states: Pend (wants a read-modify-write), Busy (in the controller's RMW pipeline), Wait
// (its line misses; waits for MSHR mshr_id) or empty. A committed store to the row of a Pend
// or Wait entry merges into it (coalescing); to the row of a Busy entry it waits (st_ready_o
// low); otherwise it takes a free entry. Distinct entries always hold distinct rows, so the
// order in which entries reach the array does not matter.
// Controller ports: pick (round robin over Pend entries, marks Busy), result masks (free,
// back to Pend), wait (Busy to Wait), fill merge (all Pend or Wait entries of a line are
// handed to the fill and freed), release (Wait entries of a freed MSHR go back to Pend).
// Refill bus error (fm_err_i): the line's entries go back to Pend to allocate a new refill
// and are marked retried; an entry that is already retried is dropped (fm_drop_o).
// Load check: a load in M2 whose set and bank equal a valid entry's is nacked until the
// row is written (the D-cache does not forward from this buffer).
// Latency: st_ready_o, pick and lookups combinational; state changes at the next edge.
// Handshakes: st_valid_i/st_ready_o (a store is taken when both are high).
module elm_dcache_merge
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg     = ElmCfgApplication,
    parameter int unsigned NumLd   = 2,
    parameter int unsigned Entries = 4,
    localparam int unsigned IdxW   = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned MshrW  = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1,
    localparam int unsigned RowAW  = PaddrW - 4,
    localparam int unsigned LineW  = PaddrW - LineOffW,
    localparam int unsigned RowDW  = RowBytes * 8
) (
    // Clock and reset
    input  logic                                     clk_i,        // clock
    input  logic                                     rst_ni,       // asynchronous reset
    // Committed stores
    input  logic                                     st_valid_i,   // store offered
    input  elm_dc_st_req_t                           st_req_i,     // row, data, enables
    output logic                                     st_ready_o,   // store taken
    input  logic                                     st_block_i,   // controller: take none
    output logic                                     idle_o,       // every entry empty
    // Pick for the RMW pipeline
    output logic                                     pick_valid_o, // a Pend entry exists
    output logic            [IdxW-1:0]               pick_idx_o,   // the chosen entry
    output logic            [RowAW-1:0]              pick_row_o,   // its row address
    input  logic                                     pick_i,       // chosen entry: Busy
    // Entry read (RMW merge stage)
    input  logic            [IdxW-1:0]               rd_idx_i,     // entry to read
    output logic            [RowDW-1:0]              rd_data_o,    // its data
    output logic            [RowBytes-1:0]           rd_be_o,      // its byte enables
    // Results of the RMW pipeline
    input  logic            [Entries-1:0]            done_i,       // written: free
    input  logic            [Entries-1:0]            retry_i,      // back to Pend
    input  logic                                     wait_i,       // Busy entry to Wait
    input  logic            [IdxW-1:0]               wait_idx_i,   // that entry
    input  logic            [MshrW-1:0]              wait_id_i,    // MSHR it waits on
    // Fill merge
    input  logic            [LineW-1:0]              fm_line_i,    // line being filled
    output logic            [BeatsPerLine-1:0]       fm_hit_o,     // row r has an entry
    output logic            [BeatsPerLine-1:0][RowDW-1:0] fm_data_o, // its data
    output logic            [BeatsPerLine-1:0][RowBytes-1:0] fm_be_o, // its enables
    input  logic                                     fm_take_i,    // free those entries
    input  logic                                     fm_err_i,     // refill error: retry
    output logic                                     fm_drop_o,    // a retried entry dropped
    // Release of Wait entries when an MSHR is freed
    input  logic                                     rel_i,        // MSHR freed
    input  logic            [MshrW-1:0]              rel_id_i,     // which one
    // Load check (M2)
    input  logic [NumLd-1:0][PageOffW-1:4]           ld_idx_i,     // set and bank of a load
    output logic [NumLd-1:0]                         ld_match_o    // a valid entry matches
);

  if (Entries < 2) begin : gen_chk_entries
    $fatal(1, "elm_dcache_merge: Entries must be at least 2");
  end

  typedef enum logic [1:0] {
    MbEmpty = 2'd0,
    MbPend  = 2'd1,
    MbBusy  = 2'd2,
    MbWait  = 2'd3
  } mb_state_e;

  mb_state_e [Entries-1:0]               state_q;
  logic      [Entries-1:0][RowAW-1:0]    row_q;
  logic      [Entries-1:0][RowDW-1:0]    data_q;
  logic      [Entries-1:0][RowBytes-1:0] be_q;
  logic      [Entries-1:0][MshrW-1:0]    mshr_q;
  logic      [Entries-1:0]               st_match;
  logic      [Entries-1:0]               st_merge;
  logic      [Entries-1:0]               st_alloc;
  logic      [Entries-1:0]               free_ent;
  logic      [Entries-1:0]               pend_ent;
  logic      [Entries-1:0]               pick_gnt;
  logic      [Entries-1:0]               fm_ent;
  logic                                  st_busy_hit;
  logic [Entries-1:0]                    retried_q;  // sent back once by a refill error
  logic                                  st_take;
  logic      [RowAW-1:0]                 st_row;

  assign st_row = st_req_i.paddr[PaddrW-1:4];

  // ------------------------------------------------------------------------------------------
  // Store acceptance: merge into a Pend or Wait entry of the same row, else a free entry
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      st_match[e] = (state_q[e] != MbEmpty) && (row_q[e] == st_row);
      free_ent[e] = (state_q[e] == MbEmpty);
      pend_ent[e] = (state_q[e] == MbPend);
    end
  end

  always_comb begin
    st_busy_hit = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      st_busy_hit = st_busy_hit | (st_match[e] && (state_q[e] == MbBusy));
    end
  end

  assign st_ready_o = !st_block_i && !st_busy_hit && ((|st_match) || (|free_ent));
  assign st_take    = st_valid_i && st_ready_o;
  assign st_merge   = st_match & {Entries{st_take}};
  assign st_alloc   = (|st_match) ? '0 : (free_ent & (~free_ent + 1'b1) & {Entries{st_take}});
  assign idle_o     = &free_ent;

  // ------------------------------------------------------------------------------------------
  // Pick
  // ------------------------------------------------------------------------------------------
  elm_rr_arb #(
      .N(Entries)
  ) u_pick_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pend_ent),
      .advance_i(pick_i),
      .gnt_o    (pick_gnt),
      .gnt_idx_o(pick_idx_o),
      .valid_o  (pick_valid_o)
  );

  assign pick_row_o = row_q[pick_idx_o];
  assign rd_data_o  = data_q[rd_idx_i];
  assign rd_be_o    = be_q[rd_idx_i];

  // ------------------------------------------------------------------------------------------
  // Fill merge: Pend or Wait entries of the line, one per row
  // ------------------------------------------------------------------------------------------
  assign fm_drop_o = |(fm_ent & retried_q);

  always_comb begin
    fm_hit_o  = '0;
    fm_data_o = '0;
    fm_be_o   = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      fm_ent[e] = ((state_q[e] == MbPend) || (state_q[e] == MbWait)) &&
                  (row_q[e][RowAW-1:2] == fm_line_i);
      if (fm_ent[e]) begin
        fm_hit_o[row_q[e][1:0]]  = 1'b1;
        fm_data_o[row_q[e][1:0]] = fm_data_o[row_q[e][1:0]] | data_q[e];
        fm_be_o[row_q[e][1:0]]   = fm_be_o[row_q[e][1:0]] | be_q[e];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Load check
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned p = 0; p < NumLd; p++) begin
      ld_match_o[p] = 1'b0;
      for (int unsigned e = 0; e < Entries; e++) begin
        ld_match_o[p] = ld_match_o[p] | ((state_q[e] != MbEmpty) &&
                                         (row_q[e][PageOffW-5:0] == ld_idx_i[p]));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {Entries{MbEmpty}};
      retried_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (st_alloc[e]) begin
          retried_q[e] <= 1'b0;
        end else if (fm_err_i && fm_ent[e]) begin
          retried_q[e] <= 1'b1;
        end
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (st_alloc[e]) begin
          state_q[e] <= MbPend;
        end else if (done_i[e] || (fm_take_i && fm_ent[e]) ||
                     (fm_err_i && fm_ent[e] && retried_q[e])) begin
          state_q[e] <= MbEmpty;
        end else if (retry_i[e] || (fm_err_i && fm_ent[e])) begin
          state_q[e] <= MbPend;
        end else if (wait_i && (wait_idx_i == IdxW'(e))) begin
          state_q[e] <= MbWait;
        end else if (pick_i && pick_gnt[e]) begin
          state_q[e] <= MbBusy;
        end else if (rel_i && (state_q[e] == MbWait) && (mshr_q[e] == rel_id_i)) begin
          state_q[e] <= MbPend;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (st_alloc[e]) begin
        row_q[e]  <= st_row;
        data_q[e] <= st_req_i.data;
        be_q[e]   <= st_req_i.be;
      end else if (st_merge[e]) begin
        for (int unsigned k = 0; k < RowBytes; k++) begin
          if (st_req_i.be[k]) begin
            data_q[e][8*k+:8] <= st_req_i.data[8*k+:8];
          end
        end
        be_q[e] <= be_q[e] | st_req_i.be;
      end
      if (wait_i && (wait_idx_i == IdxW'(e))) begin
        mshr_q[e] <= wait_id_i;
      end
    end
  end

`ifndef SYNTHESIS
  a_st_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_valid_i && !st_ready_o |=> st_valid_i && $stable(
      st_req_i
  ))
  else $error("elm_dcache_merge: store dropped or changed before ready");
  a_fm_no_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fm_take_i || fm_err_i) |-> !st_take)
  else $error("elm_dcache_merge: store accepted while the fill merge takes entries");
  a_fm_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fm_take_i && fm_err_i))
  else $error("elm_dcache_merge: fill merge and refill error in one cycle");
  a_match_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(st_match))
  else $error("elm_dcache_merge: two entries hold the same row");
  a_pick_pend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_i |-> pick_valid_o)
  else $error("elm_dcache_merge: pick without a Pend entry");
  for (genvar e = 0; e < Entries; e++) begin : gen_sva_ent
    a_done_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (done_i[e] || retry_i[e]) |-> (state_q[e] == MbBusy))
    else $error("elm_dcache_merge: result for an entry not in the pipeline");
  end
`endif

endmodule
