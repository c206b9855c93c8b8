// elm_dcache_mshr: miss status holding registers, one per line being refilled, and the fill
// line buffer (FLB) from which the controller writes each refilled line into the arrays.
// Allocation: up to NumAlloc requests per cycle (load pipes first, the store port last); port
// i takes the i-th free entry. The store port (last) is granted only when no load port
// requests, so a store and a load never allocate the same line in one cycle; the top merges
// a second load pipe into the first one's entry for the same line.
// Each entry sends one BiuRdLine (addr = critical row, tag = entry) once the line is not in
// the write-back buffer (refill-after-write-back hazard) and no snoop of it is open
// (refill-after-snoop hazard), receives four beats into its line buffer and broadcasts
// each beat on refill_o in the cycle after it arrives. At its last beat (or later, while the
// FLB is taken) the line moves into the FLB and the entry is free in the next cycle (for a
// load's allocation one cycle later, after that beat's broadcast). The controller
// fills from the FLB, frees it at the fill write (or at once on a bus error, without a fill);
// lookups see it as an entry with all beats in, under the identifier of the entry it came
// from (which may hold another line by then: clients that wait on it look up again).
// pf_room_o: a prefetch may allocate; it leaves PfReserve entries free only while a demand
// miss waits for one (refused for lack of an entry within the last DemandHold cycles).
// Lookups (CAM on the line): load pipes also get their bank's beat and the bus error flag.
// Latency: lookups and grants combinational; allocation and beats update at the next edge.
// Handshakes: BIU request valid/ready (held until ready); responses always accepted.
module elm_dcache_mshr
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg      = ElmCfgApplication,
    parameter int unsigned NumLd    = 2,
    parameter int unsigned PfReserve = 1,  // free MSHRs a prefetch leaves for demand misses
    parameter int unsigned DemandHold = 16,  // cycles a refused demand miss keeps the reserve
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
    output logic                                   pf_room_o,      // a prefetch may allocate
    // Allocation: load pipes, then store
    input  logic [NumAlloc-1:0]                    alloc_req_i,    // allocate for the line
    input  logic [NumAlloc-1:0][LineW-1:0]         alloc_line_i,   // line address
    input  logic [NumAlloc-1:0][      1:0]         alloc_row_i,    // critical row
    output logic [NumAlloc-1:0]                    alloc_gnt_o,    // allocated
    output logic [NumAlloc-1:0][  IdW-1:0]         alloc_id_o,     // allocated entry
    input  logic                                   alloc_pf_i,     // store port: a prefetch
    // Write-back buffer contents (hazard check)
    input  logic [WbN-1:0]                         wb_valid_i,     // entry holds a line
    input  logic [WbN-1:0][LineW-1:0]              wb_line_i,      // its line address
    // Fill request to the controller
    output logic                                   fill_req_o,     // the FLB holds a line
    output logic            [  IdW-1:0]            fill_id_o,      // entry it came from
    output logic            [LineW-1:0]            fill_line_o,    // its line address
    output logic            [LineBytes*8-1:0]      fill_data_o,    // the line
    output logic                                   fill_err_o,     // a beat had a bus error
    input  logic                                   fill_take_i,    // fill started
    input  logic                                   free_i,         // free the FLB, or by a
                                                                   // snoop the line's holder
    input  logic            [  IdW-1:0]            free_id_i,      // its identifier
    input  logic                                   free_snp_i,     // the free is a snoop's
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
  logic [N-1:0]                         err_q;
  logic [N-1:0][BeatsPerLine-1:0]       beat_q;
  logic [N-1:0][LineW-1:0]              line_q;
  logic [N-1:0][1:0]                    crit_q;
  logic [N-1:0][BeatsPerLine-1:0][RowDW-1:0] buf_q;
  logic [N-1:0]                         alloc_set;
  logic [N-1:0]                         ent_free;   // freed this cycle (move or snoop)
  logic [N-1:0]                         bcast;      // its beat is on refill_o now
  logic [NumAlloc-1:0][N-1:0]           alloc_oh;
  logic [NumLd-1:0][N-1:0]              ld_kth;     // k-th entry a load port may take
  logic [NumLd-1:0]                     ld_has;     // it exists
  logic [N-1:0]                         st_first;   // first free entry (store port)
  logic [N-1:0]                         rsp_hit;
  logic                                 rsp_ok;
  logic [IdW-1:0]                       rsp_id;
  logic [BeatsPerLine-1:0]              rsp_beat_oh;
  logic [N-1:0]                         req_elig;
  logic [N-1:0]                         req_gnt;    // one-hot form of req_gnt_idx
  logic [IdW-1:0]                       req_gnt_idx;
  logic                                 req_any;
  logic                                 req_hold_q;
  logic [IdW-1:0]                       req_id_q;
  logic [IdW-1:0]                       req_id;
  logic                                 refill_vld_q;
  elm_dc_refill_t                       refill_q;
  // Fill line buffer
  logic                                 flb_valid_q;
  logic                                 flb_taken_q;  // fill started
  logic                                 flb_err_q;
  logic [IdW-1:0]                       flb_id_q;
  logic [LineW-1:0]                     flb_line_q;
  logic [BeatsPerLine-1:0][RowDW-1:0]   flb_data_q;
  logic                                 flb_free;     // freed this cycle
  logic                                 flb_room;     // a line may move in at this edge
  logic [NumLk-1:0]                     flb_hit;      // lookup port p matches the FLB
  logic [N-1:0]                         mv_elig;      // entry has (or gets) all its beats
  logic [N-1:0]                         mv_oh;        // entry moving into the FLB
  logic                                 mv;
  logic [IdW-1:0]                       mv_id;
  logic [BeatsPerLine-1:0][RowDW-1:0]   mv_data;
  logic                                 mv_err;
  // Demand reservation
  logic [$clog2(DemandHold+1)-1:0]      dm_hold_q;
  logic                                 dm_refused;
  logic                                 dm_granted;

  if (DemandHold < 1) begin : gen_chk_hold
    $fatal(1, "elm_dcache_mshr: DemandHold must be at least 1");
  end

  // ------------------------------------------------------------------------------------------
  // Lookups: the entries and the FLB (at most one of them holds a line, checked by SVA)
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumLk; p++) begin : gen_flb_hit
    assign flb_hit[p] = flb_valid_q && (flb_line_q == lk_line_i[p]);
  end

  always_comb begin
    for (int unsigned p = 0; p < NumLk; p++) begin
      lk_hit_o[p] = flb_hit[p];
      lk_id_o[p]  = flb_hit[p] ? flb_id_q : '0;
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
      // The FLB has every beat; once its fill has started it lacks the merged stores: nack.
      lk_beat_ok_o[p] = flb_hit[p];
      lk_err_o[p]     = flb_hit[p] && (flb_err_q || flb_taken_q);
      lk_data_o[p]    = flb_hit[p] ? flb_data_q[lk_bank_i[p]] : '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (valid_q[e] && (line_q[e] == lk_line_i[p])) begin
          lk_beat_ok_o[p] = lk_beat_ok_o[p] | beat_q[e][lk_bank_i[p]];
          lk_err_o[p]     = lk_err_o[p] | err_q[e];
          lk_data_o[p]    = lk_data_o[p] | buf_q[e][lk_bank_i[p]];
        end
      end
    end
  end

  // Snoop port: a snoop waits only for the beats of a sent read (never for a fill or a B). A
  // read presented to the BIU counts as sent: it cannot be withdrawn. The FLB is a sent read
  // with all beats.
  always_comb begin
    snp_sent_o = flb_hit[NumLd+1];
    snp_full_o = flb_hit[NumLd+1];
    snp_err_o  = flb_hit[NumLd+1] && flb_err_q;
    for (int unsigned e = 0; e < N; e++) begin
      if (valid_q[e] && (line_q[e] == lk_line_i[NumLd+1])) begin
        snp_sent_o = snp_sent_o | sent_q[e] | (req_valid_o && (req_id == IdW'(e)));
        snp_full_o = snp_full_o | (&beat_q[e]);
        snp_err_o  = snp_err_o | err_q[e];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Demand reservation: a prefetch leaves PfReserve entries free while a demand miss (a load
  // pipe, or the store port for a store or an atomic) was refused for lack of an entry within
  // the last DemandHold cycles and no demand miss has allocated since; otherwise it may take
  // the last entry.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    dm_refused = 1'b0;
    dm_granted = 1'b0;
    for (int unsigned i = 0; i < NumAlloc; i++) begin
      if ((i < NumLd) || !alloc_pf_i) begin
        dm_refused = dm_refused | (alloc_req_i[i] && !alloc_gnt_o[i] &&
                                   ((i < NumLd) || !(|alloc_req_i[NumLd-1:0])));
        dm_granted = dm_granted | alloc_gnt_o[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dm_hold_q <= '0;
    end else if (dm_refused) begin
      dm_hold_q <= ($clog2(DemandHold + 1))'(DemandHold);
    end else if (dm_granted) begin
      dm_hold_q <= '0;
    end else if (dm_hold_q != '0) begin
      dm_hold_q <= dm_hold_q - 1'b1;
    end
  end

  always_comb begin
    logic [IdW:0] n_free;
    n_free = '0;
    for (int unsigned e = 0; e < N; e++) begin
      n_free = n_free + (IdW + 1)'(!valid_q[e]);
    end
    pf_room_o = (dm_hold_q != '0) ? (n_free > (IdW + 1)'(PfReserve)) : (n_free != '0);
  end

  // ------------------------------------------------------------------------------------------
  // Allocation: port i takes the i-th free entry among the requesting ports. A load port
  // does not take an entry whose last beat is broadcast on refill_o in this cycle (it moved
  // into the FLB at the last edge): the load told miss_ok on it would take that beat of the
  // old line as its own (the LSU takes a matching beat in the load's M2 cycle). The store
  // port (stores, atomics, prefetches) may: none of them waits for beats.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      bcast[e] = refill_vld_q && (refill_q.mshr_id == 3'(e));
    end
  end

  // The entries a load port may take are ranked from registers (free and not broadcast now);
  // a load port takes the entry whose rank is the number of lower load ports that request,
  // so a grant is one AND and one multiplexer after the requests (M2 answers with it).
  always_comb begin
    logic [N-1:0] rest;
    rest = ~valid_q & ~bcast;
    for (int unsigned k = 0; k < NumLd; k++) begin
      ld_kth[k] = rest & (~rest + 1'b1);
      ld_has[k] = |rest;
      rest      = rest & ~ld_kth[k];
    end
    st_first = ~valid_q & (valid_q + 1'b1);
  end

  always_comb begin
    logic        ld_any;
    int unsigned rank;
    ld_any    = |alloc_req_i[NumLd-1:0];
    alloc_set = '0;
    rank      = 0;
    for (int unsigned i = 0; i < NumAlloc; i++) begin
      if (i < NumLd) begin
        alloc_oh[i]    = '0;
        alloc_gnt_o[i] = 1'b0;
        for (int unsigned k = 0; k < NumLd; k++) begin
          if (k == rank) begin
            alloc_oh[i]    = ld_kth[k];
            alloc_gnt_o[i] = alloc_req_i[i] && ld_has[k];
          end
        end
        rank = rank + 32'(alloc_req_i[i]);
      end else begin
        alloc_oh[i]    = st_first;
        alloc_gnt_o[i] = alloc_req_i[i] && !(&valid_q) && !ld_any;
      end
      alloc_id_o[i] = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_oh[i][e]) begin
          alloc_id_o[i] = alloc_id_o[i] | IdW'(e);
        end
      end
      if (alloc_gnt_o[i]) begin
        alloc_set = alloc_set | alloc_oh[i];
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
    rsp_hit     = '0;
    rsp_beat_oh = '0;
    if (rsp_ok) begin
      rsp_hit[rsp_id]          = 1'b1;
      rsp_beat_oh[rsp_i.beat]  = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Move into the FLB: the lowest entry that has all beats, or receives its last one now, at
  // an edge where the FLB is empty or being freed. An entry a snoop frees now does not move.
  // The beat of this cycle bypasses the line buffer into the FLB.
  // ------------------------------------------------------------------------------------------
  assign flb_free = flb_valid_q && free_i && (!free_snp_i || flb_hit[NumLd+1]);
  assign flb_room = !flb_valid_q || flb_free;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      mv_elig[e] = valid_q[e] &&
                   (&(beat_q[e] | (rsp_hit[e] ? rsp_beat_oh : '0))) &&
                   !(free_i && free_snp_i && !flb_hit[NumLd+1] && (free_id_i == IdW'(e)));
    end
  end
  assign mv_oh = flb_room ? (mv_elig & (~mv_elig + 1'b1)) : '0;
  assign mv    = |mv_oh;

  always_comb begin
    mv_id = '0;
    for (int unsigned e = 0; e < N; e++) begin
      if (mv_oh[e]) begin
        mv_id = mv_id | IdW'(e);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BeatsPerLine; b++) begin
      mv_data[b] = (rsp_hit[mv_id] && rsp_beat_oh[b]) ? rsp_i.data : buf_q[mv_id][b];
    end
    mv_err = err_q[mv_id] || (rsp_hit[mv_id] && (rsp_i.err != BusOkay));
  end

  // Entries freed this cycle: the one moving into the FLB, or the holder of a snooped line
  // (all beats in, not in the FLB) dropped by an invalidating snoop
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_free[e] = mv_oh[e] ||
                    (free_i && free_snp_i && !flb_hit[NumLd+1] && (free_id_i == IdW'(e)));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fill request: the FLB, until its fill starts
  // ------------------------------------------------------------------------------------------
  assign fill_req_o  = flb_valid_q && !flb_taken_q;
  assign fill_id_o   = flb_id_q;
  assign fill_line_o = flb_line_q;
  assign fill_data_o = flb_data_q;
  assign fill_err_o  = flb_err_q;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sent_q  <= '0;
      err_q   <= '0;
      beat_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_set[e]) begin
          valid_q[e] <= 1'b1;
          sent_q[e]  <= 1'b0;
          err_q[e]   <= 1'b0;
          beat_q[e]  <= '0;
        end else begin
          if (ent_free[e]) begin
            valid_q[e] <= 1'b0;
          end
          if (req_valid_o && req_ready_i && (req_id == IdW'(e))) begin
            sent_q[e] <= 1'b1;
          end
          if (rsp_hit[e]) begin
            beat_q[e][rsp_i.beat] <= 1'b1;
            err_q[e] <= err_q[e] | (rsp_i.err != BusOkay);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flb_valid_q <= 1'b0;
      flb_taken_q <= 1'b0;
    end else if (mv) begin
      flb_valid_q <= 1'b1;
      flb_taken_q <= 1'b0;
    end else begin
      if (flb_free) begin
        flb_valid_q <= 1'b0;
      end
      if (fill_take_i) begin
        flb_taken_q <= 1'b1;
      end
    end
  end

  // FLB payload (datapath, written at the move)
  always_ff @(posedge clk_i) begin
    if (mv) begin
      flb_id_q   <= mv_id;
      flb_line_q <= line_q[mv_id];
      flb_data_q <= mv_data;
      flb_err_q  <= mv_err;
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
  // No two valid entries, nor an entry and the FLB, hold the same line
  for (genvar a = 0; a < N; a++) begin : gen_sva_uniq
    for (genvar b = a + 1; b < N; b++) begin : gen_pair
      a_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[a] && valid_q[b] && (line_q[a] == line_q[b])))
      else $error("elm_dcache_mshr: two MSHRs hold the same line");
    end
    a_line_flb :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(valid_q[a] && flb_valid_q && (line_q[a] == flb_line_q)))
    else $error("elm_dcache_mshr: an MSHR holds the line of the fill line buffer");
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
  // Frees: a fill write or fill error frees the FLB; a snoop frees the FLB (never once its
  // fill has started) or an entry with all beats in
  a_free_flb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_i && !free_snp_i) |-> (flb_valid_q && (free_id_i == flb_id_q)))
  else $error("elm_dcache_mshr: fill free without a line in the fill line buffer");
  a_free_snp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_i && free_snp_i) |-> (flb_hit[NumLd+1] ? !flb_taken_q :
                                  (valid_q[free_id_i] && (&beat_q[free_id_i]) &&
                                   (line_q[free_id_i] == lk_line_i[NumLd+1]))))
  else $error("elm_dcache_mshr: snoop free of a line not fully received");
  a_take_flb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_take_i |-> (flb_valid_q && !flb_taken_q))
  else $error("elm_dcache_mshr: fill started without a line in the fill line buffer");
  a_mv_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mv_oh))
  else $error("elm_dcache_mshr: two entries move into the fill line buffer");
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
        alloc_gnt_o[i] |-> !valid_q[alloc_id_o[i]])
    else $error("elm_dcache_mshr: allocation of a valid entry");
    if (i < NumLd) begin : gen_sva_ld
      a_alloc_no_bcast :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          alloc_gnt_o[i] |-> !(refill_o.valid && (refill_o.mshr_id == 3'(alloc_id_o[i]))))
      else $error("elm_dcache_mshr: load allocation of an entry whose beat is broadcast now");
    end
  end
`endif

endmodule
