// elm_dcache_mshr: miss status holding registers, one per line being refilled.
// Allocation: up to NumAlloc requests per cycle (load pipes first, the store port last); port
// i takes the i-th free entry. The store port (last) is granted only when no load port
// requests, so a store and a load never allocate the same line in one cycle; the top merges
// a second load pipe into the first one's entry for the same line.
// Each entry sends one BiuRdLine (addr = critical row, tag = entry) once the line is not in
// the write-back buffer (refill-after-write-back hazard) and no snoop of it is open
// (refill-after-snoop hazard), receives four beats into its line buffer and broadcasts
// each beat on refill_o in the cycle after it arrives. With all beats in, it requests the
// fill; the controller frees it at the fill write (or at once on a bus error, without a fill);
// an entry freed by the fill write can be allocated again in that same cycle. pf_room_o: more
// than PfReserve entries are free (a prefetch leaves PfReserve for demand misses).
// Lookup ports (combinational CAM on the line address): load pipes (M2) also get whether
// the beat of their bank is in (then served from the line buffer) and the bus error flag.
// Latency: lookups and grants combinational; allocation and beats update at the next edge.
// Handshakes: BIU request valid/ready (held until ready); responses always accepted.
module elm_dcache_mshr
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg      = ElmCfgApplication,
    parameter int unsigned NumLd    = 2,
    parameter int unsigned PfReserve = 1,  // free MSHRs a prefetch leaves for demand misses
    localparam int unsigned N        = Cfg.DcacheMshrs,
    localparam int unsigned IdW      = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned LineW    = PaddrW - LineOffW,
    localparam int unsigned NumAlloc = NumLd + 1,
    localparam int unsigned NumLk    = NumLd + 3,
    localparam int unsigned WbN      = Cfg.WbBufEntries,
    localparam int unsigned RowDW    = RowBytes * 8
) (
    // Clock and reset
    input  logic                                   clk_i,          // clock
    input  logic                                   rst_ni,         // asynchronous reset
    // Lookup ports: load pipes, then store (and atomic, prefetch), snoop, prefetch filter
    input  logic [NumLk-1:0][LineW-1:0]            lk_line_i,      // line address
    input  logic [NumLd-1:0][      1:0]            lk_bank_i,      // bank of each load
    output logic [NumLk-1:0]                       lk_hit_o,       // an entry holds the line
    output logic [NumLk-1:0][  IdW-1:0]            lk_id_o,        // that entry
    output logic [NumLd-1:0]                       lk_beat_ok_o,   // beat of the bank is in
    output logic [NumLd-1:0]                       lk_err_o,       // bus error or fill started
    output logic [NumLd-1:0][RowDW-1:0]            lk_data_o,      // row of the bank
    // State of the entry found by the snoop lookup port (the last one)
    output logic                                   snp_sent_o,     // its read was sent
    output logic                                   snp_full_o,     // all four beats are in
    output logic                                   snp_err_o,      // a beat had a bus error
    output logic                                   pf_room_o,      // free beyond PfReserve
    // Allocation: load pipes, then store
    input  logic [NumAlloc-1:0]                    alloc_req_i,    // allocate for the line
    input  logic [NumAlloc-1:0][LineW-1:0]         alloc_line_i,   // line address
    input  logic [NumAlloc-1:0][      1:0]         alloc_row_i,    // critical row
    output logic [NumAlloc-1:0]                    alloc_gnt_o,    // allocated
    output logic [NumAlloc-1:0][  IdW-1:0]         alloc_id_o,     // allocated entry
    // Write-back buffer contents (hazard check)
    input  logic [WbN-1:0]                         wb_valid_i,     // entry holds a line
    input  logic [WbN-1:0][LineW-1:0]              wb_line_i,      // its line address
    // Fill request to the controller
    output logic                                   fill_req_o,     // an entry has all beats
    output logic            [  IdW-1:0]            fill_id_o,      // that entry
    output logic            [LineW-1:0]            fill_line_o,    // its line address
    output logic            [LineBytes*8-1:0]      fill_data_o,    // its line buffer
    output logic                                   fill_err_o,     // a beat had a bus error
    input  logic                                   fill_take_i,    // fill started
    input  logic                                   free_i,         // free the entry
    input  logic            [  IdW-1:0]            free_id_i,      // entry to free
    input  logic                                   free_fw_i,      // the fill write frees it
    // Bus interface unit
    output logic                                   req_valid_o,    // refill request
    output elm_biu_req_t                           req_o,          // BiuRdLine
    input  logic                                   req_ready_i,    // request taken
    input  elm_biu_rsp_t                           rsp_i,          // refill beats
    // Beat broadcast to the LSU
    output elm_dc_refill_t                         refill_o,       // beat of the last cycle
    // Snoop not yet fully answered (a refill of its line waits until the last CR or CD beat)
    input  logic                                   snp_hold_i,     // a snoop of the line is open
    input  logic            [LineW-1:0]            snp_line_i      // snooped line
);

  if ((N < 1) || (N > MaxMshrs)) begin : gen_chk_n
    $fatal(1, "elm_dcache_mshr: DcacheMshrs must be 1 to 8");
  end

  logic [N-1:0]                         valid_q;
  logic [N-1:0]                         sent_q;     // request accepted by the BIU
  logic [N-1:0]                         taken_q;    // fill started
  logic [N-1:0]                         err_q;
  logic [N-1:0][BeatsPerLine-1:0]       beat_q;
  logic [N-1:0][LineW-1:0]              line_q;
  logic [N-1:0][1:0]                    crit_q;
  logic [N-1:0][BeatsPerLine-1:0][RowDW-1:0] buf_q;
  logic [N-1:0]                         alloc_set;
  logic [N-1:0]                         fw_free;    // freed by this cycle's fill write
  logic [NumAlloc-1:0][N-1:0]           alloc_oh;
  logic [N-1:0]                         rsp_hit;
  logic                                 rsp_ok;
  logic [IdW-1:0]                       rsp_id;
  logic [N-1:0]                         req_elig;
  logic [N-1:0]                         req_gnt;    // one-hot form of req_gnt_idx
  logic [IdW-1:0]                       req_gnt_idx;
  logic                                 req_any;
  logic                                 req_hold_q;
  logic [IdW-1:0]                       req_id_q;
  logic [IdW-1:0]                       req_id;
  logic [N-1:0]                         fill_elig;
  logic [N-1:0]                         fill_oh;
  logic                                 refill_vld_q;
  elm_dc_refill_t                       refill_q;

  // ------------------------------------------------------------------------------------------
  // Lookups
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned p = 0; p < NumLk; p++) begin
      lk_hit_o[p] = 1'b0;
      lk_id_o[p]  = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (valid_q[e] && (line_q[e] == lk_line_i[p])) begin
          lk_hit_o[p] = 1'b1;
          lk_id_o[p]  = lk_id_o[p] | IdW'(e);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumLd; p++) begin
      lk_beat_ok_o[p] = 1'b0;
      lk_err_o[p]     = 1'b0;
      lk_data_o[p]    = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (valid_q[e] && (line_q[e] == lk_line_i[p])) begin
          lk_beat_ok_o[p] = lk_beat_ok_o[p] | beat_q[e][lk_bank_i[p]];
          // After the fill has started the line buffer lacks the merged stores: nack.
          lk_err_o[p]     = lk_err_o[p] | err_q[e] | taken_q[e];
          lk_data_o[p]    = lk_data_o[p] | buf_q[e][lk_bank_i[p]];
        end
      end
    end
  end

  // Snoop port: a snoop waits only for the beats of a sent read (never for a fill or a B). A
  // read presented to the BIU counts as sent: it cannot be withdrawn.
  always_comb begin
    snp_sent_o = 1'b0;
    snp_full_o = 1'b0;
    snp_err_o  = 1'b0;
    for (int unsigned e = 0; e < N; e++) begin
      if (valid_q[e] && (line_q[e] == lk_line_i[NumLd+1])) begin
        snp_sent_o = snp_sent_o | sent_q[e] | (req_valid_o && (req_id == IdW'(e)));
        snp_full_o = snp_full_o | (&beat_q[e]);
        snp_err_o  = snp_err_o | err_q[e];
      end
    end
  end

  // Prefetches leave PfReserve entries for demand misses
  always_comb begin
    logic [IdW:0] n_free;
    n_free = '0;
    for (int unsigned e = 0; e < N; e++) begin
      n_free = n_free + (IdW + 1)'(!valid_q[e]);
    end
    pf_room_o = (n_free > (IdW + 1)'(PfReserve));
  end

  // ------------------------------------------------------------------------------------------
  // Allocation: port i takes the i-th free entry among the requesting ports. The entry of the
  // fill being written (valid, fill started; freed by this cycle's fill write, from registers
  // only) is free for a new line already: its old line still matches in this cycle's lookups,
  // which nack on it (fill started), and no controller lookup runs in a fill-write cycle.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      fw_free[e] = free_fw_i && valid_q[e] && taken_q[e];
    end
  end

  always_comb begin
    logic [N-1:0] free;
    logic         ld_any;
    free   = ~valid_q | fw_free;
    ld_any = |alloc_req_i[NumLd-1:0];
    alloc_set = '0;
    for (int unsigned i = 0; i < NumAlloc; i++) begin
      alloc_oh[i]    = free & (~free + 1'b1);
      alloc_gnt_o[i] = alloc_req_i[i] && (|free) && ((i < NumLd) || !ld_any);
      alloc_id_o[i]  = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_oh[i][e]) begin
          alloc_id_o[i] = alloc_id_o[i] | IdW'(e);
        end
      end
      if (alloc_gnt_o[i]) begin
        alloc_set = alloc_set | alloc_oh[i];
        free      = free & ~alloc_oh[i];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Refill request: round robin over entries not yet sent and clear of the write-back buffer
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      logic wb_hit;
      wb_hit = 1'b0;
      for (int unsigned k = 0; k < WbN; k++) begin
        wb_hit = wb_hit | (wb_valid_i[k] && (wb_line_i[k] == line_q[e]));
      end
      // Snoop hazard: a read of a line whose snoop is not fully answered could be ordered
      // before the snoop (or before its CD data) by the L2; it waits for the last CR or CD.
      req_elig[e] = valid_q[e] && !sent_q[e] && !wb_hit &&
                    !(snp_hold_i && (snp_line_i == line_q[e]));
    end
  end

  elm_rr_arb #(
      .N(N)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_elig),
      .advance_i(req_valid_o && req_ready_i && !req_hold_q),
      .gnt_o    (req_gnt),
      .gnt_idx_o(req_gnt_idx),
      .valid_o  (req_any)
  );

  // A request not taken keeps its entry until ready (the grant may move otherwise).
  assign req_id      = req_hold_q ? req_id_q : req_gnt_idx;
  assign req_valid_o = req_hold_q || req_any;

  always_comb begin
    req_o       = '0;
    req_o.op    = BiuRdLine;
    req_o.addr  = {line_q[req_id], crit_q[req_id], 4'b0000};
    req_o.size  = 3'd4;
    req_o.tag   = 4'(req_id);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_q <= 1'b0;
      req_id_q   <= '0;
    end else begin
      req_hold_q <= req_valid_o && !req_ready_i;
      if (req_valid_o && !req_ready_i && !req_hold_q) begin
        req_id_q <= req_gnt_idx;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Beats
  // ------------------------------------------------------------------------------------------
  assign rsp_id = rsp_i.tag[IdW-1:0];
  assign rsp_ok = rsp_i.valid;

  always_comb begin
    rsp_hit = '0;
    if (rsp_ok) begin
      rsp_hit[rsp_id] = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fill request: lowest entry with all beats in and not yet taken
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      fill_elig[e] = valid_q[e] && (&beat_q[e]) && !taken_q[e];
    end
  end
  assign fill_oh    = fill_elig & (~fill_elig + 1'b1);
  assign fill_req_o = |fill_elig;

  always_comb begin
    fill_id_o = '0;
    for (int unsigned e = 0; e < N; e++) begin
      if (fill_oh[e]) begin
        fill_id_o = fill_id_o | IdW'(e);
      end
    end
  end
  assign fill_line_o = line_q[fill_id_o];
  assign fill_data_o = buf_q[fill_id_o];
  assign fill_err_o  = err_q[fill_id_o];

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sent_q  <= '0;
      taken_q <= '0;
      err_q   <= '0;
      beat_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_set[e]) begin
          valid_q[e] <= 1'b1;
          sent_q[e]  <= 1'b0;
          taken_q[e] <= 1'b0;
          err_q[e]   <= 1'b0;
          beat_q[e]  <= '0;
        end else begin
          if (free_i && (free_id_i == IdW'(e))) begin
            valid_q[e] <= 1'b0;
          end
          if (req_valid_o && req_ready_i && (req_id == IdW'(e))) begin
            sent_q[e] <= 1'b1;
          end
          if (fill_take_i && fill_oh[e]) begin
            taken_q[e] <= 1'b1;
          end
          if (rsp_hit[e]) begin
            beat_q[e][rsp_i.beat] <= 1'b1;
            err_q[e] <= err_q[e] | (rsp_i.err != BusOkay);
          end
        end
      end
    end
  end

  // Line address and critical row of each entry (datapath, written at allocation)
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumAlloc; i++) begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_gnt_o[i] && alloc_oh[i][e]) begin
          line_q[e] <= alloc_line_i[i];
          crit_q[e] <= alloc_row_i[i];
        end
      end
    end
  end

  // Line buffers
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (rsp_hit[e]) begin
        buf_q[e][rsp_i.beat] <= rsp_i.data;
      end
    end
  end

  // Beat broadcast, one cycle after the beat arrives (a load told miss_ok in the cycle of the
  // beat's arrival still sees it)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_vld_q <= 1'b0;
    end else begin
      refill_vld_q <= rsp_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_ok) begin
      refill_q.valid   <= 1'b1;
      refill_q.mshr_id <= 3'(rsp_id);
      refill_q.beat    <= rsp_i.beat;
      refill_q.data    <= rsp_i.data;
      refill_q.err     <= (rsp_i.err != BusOkay);
    end
  end

  always_comb begin
    refill_o       = refill_q;
    refill_o.valid = refill_vld_q;
  end

  // The one-hot grant is only checked.
  logic unused_gnt;
  assign unused_gnt = ^req_gnt;

`ifndef SYNTHESIS
  // No two valid entries hold the same line
  for (genvar a = 0; a < N; a++) begin : gen_sva_uniq
    for (genvar b = a + 1; b < N; b++) begin : gen_pair
      a_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[a] && valid_q[b] && (line_q[a] == line_q[b])))
      else $error("elm_dcache_mshr: two MSHRs hold the same line");
    end
  end
  // A beat arrives only for a sent entry and only once per row; the fourth beat is last
  a_beat_for_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_ok |-> (valid_q[rsp_id] && sent_q[rsp_id]))
  else $error("elm_dcache_mshr: beat for an entry without a request");
  a_beat_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ok |-> !beat_q[rsp_id][rsp_i.beat])
  else $error("elm_dcache_mshr: beat received twice");
  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ok |-> (rsp_i.last == ($countones(
      beat_q[rsp_id]
  ) == 3)))
  else $error("elm_dcache_mshr: last flag does not match the beat count");
  // BIU request held until ready with a stable payload
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("elm_dcache_mshr: refill request dropped or changed before ready");
  // No new refill request for a line whose snoop is open
  a_req_snoop_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_valid_o && !req_hold_q && snp_hold_i) |-> (line_q[req_id] != snp_line_i))
  else $error("elm_dcache_mshr: refill requested while the line's snoop data is owed");
  a_fw_free_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fw_free))
  else $error("elm_dcache_mshr: two entries in their fill write");
  a_fw_free_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_fw_i |-> (fw_free != '0))
  else $error("elm_dcache_mshr: fill write without a filling entry");
  a_fw_free_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_fw_i |-> (free_i && fw_free[free_id_i]))
  else $error("elm_dcache_mshr: fill write frees another entry");
  a_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> valid_q[free_id_i])
  else $error("elm_dcache_mshr: free of an empty entry");
  // Two allocation ports never receive the same entry
  for (genvar i = 0; i < NumAlloc; i++) begin : gen_sva_alloc
    for (genvar j = i + 1; j < NumAlloc; j++) begin : gen_pair
      a_alloc_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(alloc_gnt_o[i] && alloc_gnt_o[j] && (alloc_id_o[i] == alloc_id_o[j])))
      else $error("elm_dcache_mshr: two allocation ports granted one entry");
    end
    a_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_gnt_o[i] |-> (!valid_q[alloc_id_o[i]] || fw_free[alloc_id_o[i]]))
    else $error("elm_dcache_mshr: allocation of a valid entry");
  end
  a_alloc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fill_oh))
  else $error("elm_dcache_mshr: fill select not one-hot");
`endif

endmodule
