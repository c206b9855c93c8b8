// elm_dcache_opsel: operation choice of the D-cache maintenance controller (elm_dcache_ctrl).
// In an Idle cycle of the line sequencer one operation starts, in priority order: snoop, MSHR
// fill (or the free of a refill with a bus error), repair, atomic lookup, store L stage,
// prefetch lookup; the first lookup of an atomic after the fill of its line goes before the
// snoop and the fill. A non-store operation needs the RMW pipeline empty; the store L stage
// shares the Idle cycle with a running pipeline. Also: the set and tag of the controller's
// tag read (the candidate operation's line), snoop eligibility (an invalidating snoop of a
// sent refill waits for its beats, then drops the MSHR), and the results of the L stage for
// its clients (store hit or wait on an MSHR, atomic hit or miss, prefetch issued or dropped)
// with the allocation request of the store's MSHR port.
// Latency: combinational (the tag lookup of elm_dcache_tagport in between). Handshakes: none;
// the operations are one-cycle starts, the clients' take and wait signals one-cycle pulses.
module elm_dcache_opsel
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg       = ElmCfgApplication,
    parameter int unsigned MbEntries = 4,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned LineW  = PaddrW - LineOffW,
    localparam int unsigned RowAW  = PaddrW - 4,
    localparam int unsigned MshrW  = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1,
    localparam int unsigned MbIdxW = (MbEntries > 1) ? $clog2(MbEntries) : 1
) (
    // Assertion clock and reset (no logic)
    input  logic                   clk_i,            // clock of the one-hot check
    input  logic                   rst_ni,           // reset of the one-hot check
    // Controller state
    input  logic                   st_idle_i,        // line sequencer Idle
    input  logic                   rmw_busy_i,       // an RMW stage is valid
    input  logic                   st_conflict_i,    // picked store's bank meets W next
    input  logic                   w_inval_i,        // W invalidates its line
    // Snoop
    input  logic                   snp_valid_i,      // snoop to apply
    input  elm_snoop_op_e          snp_op_i,         // its op
    input  logic       [LineW-1:0] snp_line_i,       // its line
    input  logic                   snp_mshr_hit_i,   // snoop line has an MSHR
    input  logic                   snp_mshr_sent_i,  // its read was sent
    input  logic                   snp_mshr_full_i,  // all its beats are in
    input  logic                   snp_mshr_err_i,   // with a bus error
    // MSHR fill and the write-back buffer
    input  logic                   fill_req_i,       // the FLB holds a line
    input  logic                   fill_err_i,       // refill bus error
    input  logic       [LineW-1:0] fill_line_i,      // its line address
    input  logic                   wb_free_i,        // a write-back entry is free
    // Repair slot
    input  logic                   rep_valid_i,      // slot full
    input  logic       [SetW-1:0]  rep_set_i,        // its set
    input  logic       [TagW-1:0]  rep_tag_i,        // its tag
    // Atomic operation
    input  logic                   amo_look_i,       // lookup wanted
    input  logic       [LineW-1:0] amo_line_i,       // its line
    input  logic       [1:0]       amo_row_i,        // critical row
    input  logic                   amo_mb_hit_i,     // stores to its row wait
    input  logic                   amo_first_i,      // its line was just filled
    // Prefetch queue head
    input  logic                   pf_valid_i,       // a line to prefetch
    input  logic       [LineW-1:0] pf_line_i,        // its address
    input  logic                   mshr_pf_room_i,   // MSHR for a prefetch
    input  logic                   bus_busy_i,       // refill request waits
    // Merge buffer pick
    input  logic                   mb_pick_valid_i,  // a Pend entry exists
    input  logic       [MbIdxW-1:0] mb_pick_idx_i,   // chosen entry
    input  logic       [RowAW-1:0] mb_pick_row_i,    // its row address
    // Controller tag read and its lookup results (elm_dcache_tagport)
    output logic       [SetW-1:0]  tr_set_o,         // set to read
    output logic       [TagW-1:0]  cmp_tag_o,        // tag to compare
    input  logic                   lk_hit_i,         // the line is present
    input  logic                   victim_dirty_i,   // fill victim must be written back
    input  logic       [Ways-1:0]  way_par_i,        // ways with a tag parity error
    // MSHR lookup and allocation of the L stage (the store's port)
    output logic       [LineW-1:0] st_line_o,        // line of the L stage
    output logic       [1:0]       st_row_o,         // its row
    input  logic                   st_mshr_hit_i,    // an MSHR holds it
    input  logic       [MshrW-1:0] st_mshr_id_i,     // that MSHR
    output logic                   st_alloc_o,       // allocate for it
    output logic                   st_alloc_pf_o,    // the allocation: prefetch
    input  logic                   st_alloc_gnt_i,   // allocated
    input  logic       [MshrW-1:0] st_alloc_id_i,    // new MSHR
    // Operation started in this cycle and the choice's terms
    output logic                   idle_free_o,      // Idle with the RMW pipeline empty
    output logic                   snp_elig_o,       // the snoop may be applied
    output logic                   snp_on_mshr_o,    // its line has a sent refill
    output logic                   snp_kill_o,       // it drops that MSHR
    output logic                   go_snp_o,         // snoop applied
    output logic                   go_fill_o,        // fill picked
    output logic                   go_fill_err_o,    // refill with a bus error freed
    output logic                   go_rep_o,         // repair runs
    output logic                   go_amo_o,         // atomic lookup
    output logic                   go_st_o,          // store L stage
    output logic                   rep_set_l_o,      // L stage posts a parity repair
    output logic                   amo_elig_o,       // an atomic lookup is wanted now
    output logic                   amo_pri_o,        // atomic before a snoop and a fill
    // Clients: atomic, prefetch queue, merge buffer
    output logic                   amo_go_o,         // hit: line read starts
    output logic                   amo_miss_o,       // miss: waits on an MSHR
    output logic       [MshrW-1:0] amo_miss_id_o,    // that MSHR
    output logic                   pf_take_o,        // head used or dropped
    output logic                   pf_issue_o,       // MSHR allocated (pulse)
    output logic                   mb_pick_o,        // take the picked entry
    output logic                   mb_wait_o,        // entry waits on an MSHR
    output logic       [MbIdxW-1:0] mb_wait_idx_o,   // which entry
    output logic       [MshrW-1:0] mb_wait_id_o      // which MSHR
);

  logic snp_inv_op;
  logic snp_mshr_wait;  // an invalidating snoop waits for the beats of a sent refill
  logic fill_blocked;
  logic go_pf;
  logic pf_sel;
  logic pf_alloc;

  assign snp_inv_op = (snp_op_i == SnoopInv) || (snp_op_i == SnoopCleanInv);

  // ------------------------------------------------------------------------------------------
  // Snoop eligibility and the controller tag read
  // ------------------------------------------------------------------------------------------
  assign idle_free_o = st_idle_i && !rmw_busy_i;
  // A snoop never waits for a fill, a write-back entry or a B response. On a line under
  // refill: an unsent read holds nothing (the snoop applies to the tags and the write-back
  // buffer, and the read goes after it); a clean op is answered at once (nothing of the line
  // is dirty: its stores are still in the merge buffer); an invalidating op waits only for
  // the read's beats (R responses, which the L2 never holds behind a snoop) and then drops
  // the MSHR without a fill: its loads have been served by the beats (the LSU orders younger
  // ones by the lsu_snoop pulse), its stores and an atomic waiting on it allocate again.
  assign snp_mshr_wait = snp_mshr_hit_i && snp_mshr_sent_i && !snp_mshr_full_i && snp_inv_op;
  assign snp_elig_o      = snp_valid_i && !snp_mshr_wait && !amo_pri_o;
  assign snp_on_mshr_o   = snp_mshr_hit_i && snp_mshr_sent_i;
  assign snp_kill_o      = go_snp_o && snp_on_mshr_o && snp_inv_op && !snp_mshr_err_i;

  always_comb begin
    if (snp_elig_o) begin
      tr_set_o = snp_line_i[SetW-1:0];
      cmp_tag_o = snp_line_i[LineW-1:SetW];
    end else if (fill_req_i && !amo_pri_o) begin
      tr_set_o = fill_line_i[SetW-1:0];
      cmp_tag_o = fill_line_i[LineW-1:SetW];
    end else if (rep_valid_i) begin
      tr_set_o = rep_set_i;
      cmp_tag_o = rep_tag_i;
    end else if (amo_elig_o) begin
      tr_set_o = amo_line_i[SetW-1:0];
      cmp_tag_o = amo_line_i[LineW-1:SetW];
    end else if (pf_sel) begin
      tr_set_o = pf_line_i[SetW-1:0];
      cmp_tag_o = pf_line_i[LineW-1:SetW];
    end else begin
      tr_set_o = mb_pick_row_i[SetW+1:2];
      cmp_tag_o = mb_pick_row_i[RowAW-1:SetW+2];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Operation choice
  // ------------------------------------------------------------------------------------------
  assign fill_blocked  = victim_dirty_i && !wb_free_i;
  assign go_snp_o      = idle_free_o && snp_elig_o;
  assign go_fill_err_o = idle_free_o && !snp_elig_o && !amo_pri_o && fill_req_i && fill_err_i;
  assign go_fill_o     = idle_free_o && !snp_elig_o && !amo_pri_o && fill_req_i &&
                         !fill_err_i && !fill_blocked;
  assign go_rep_o      = idle_free_o && !snp_elig_o && (amo_pri_o || !fill_req_i) && rep_valid_i;
  // Atomic lookup: after the repair, before the stores; it waits while the merge buffer holds
  // a store to its row (those go first) and while the RMW pipeline drains. Its first lookup
  // after the fill of its line (amo_first_i) goes before a snoop and a fill: a snoop that
  // waited for that fill (hold of elm_dcache_atomic) would otherwise take the line again. A
  // pending repair still goes first; the priority lasts for that one lookup.
  assign amo_elig_o    = amo_look_i && !amo_mb_hit_i;
  assign amo_pri_o     = amo_first_i && amo_elig_o;
  assign go_amo_o      = idle_free_o && !snp_elig_o && (amo_pri_o || !fill_req_i) &&
                         !rep_valid_i && amo_elig_o && !(|way_par_i);
  // The store L stage shares the Idle cycle with a running RMW pipeline (st_conflict_i).
  assign go_st_o       = st_idle_i && !snp_elig_o && !fill_req_i && !rep_valid_i &&
                         !amo_elig_o && mb_pick_valid_i && !st_conflict_i && !w_inval_i &&
                         !(|way_par_i);
  assign rep_set_l_o   = st_idle_i && !snp_elig_o && (amo_pri_o || !fill_req_i) &&
                         !rep_valid_i && (amo_elig_o || mb_pick_valid_i) && (|way_par_i);

  // Prefetch: lowest priority, in an Idle cycle with no store waiting. The head allocates an
  // MSHR (the store's port) when its line is neither present nor in an MSHR, an MSHR beyond
  // the demand reservation is free and no refill request waits for the bus; it is dropped
  // when the line is present, in an MSHR or in a set with a tag parity error, and otherwise
  // stays at the head (the stream's next lines stay behind it, in order).
  assign pf_sel     = !amo_elig_o && !mb_pick_valid_i && pf_valid_i;
  assign go_pf      = st_idle_i && !snp_elig_o && !fill_req_i && !rep_valid_i && pf_sel;
  assign pf_alloc   = go_pf && !lk_hit_i && !(|way_par_i) && !st_mshr_hit_i &&
                      mshr_pf_room_i && !bus_busy_i;
  assign pf_issue_o = pf_alloc && st_alloc_gnt_i;
  assign pf_take_o  = go_pf && (lk_hit_i || (|way_par_i) || st_mshr_hit_i || pf_issue_o);

  // Atomic lookup result: a hit reads the line (V0-V2, X); a miss waits on an existing or
  // new MSHR (the store's allocation port, unused in this cycle).
  assign amo_go_o      = go_amo_o && lk_hit_i;
  assign amo_miss_o    = go_amo_o && !lk_hit_i && (st_mshr_hit_i || st_alloc_gnt_i);
  assign amo_miss_id_o = st_mshr_hit_i ? st_mshr_id_i : st_alloc_id_i;

  // Store L stage: hit goes to R; a miss waits on an existing or new MSHR.
  always_comb begin
    if (amo_elig_o) begin
      st_line_o = amo_line_i;
      st_row_o  = amo_row_i;
    end else if (pf_sel) begin
      st_line_o = pf_line_i;
      st_row_o  = 2'd0;
    end else begin
      st_line_o = mb_pick_row_i[RowAW-1:2];
      st_row_o  = mb_pick_row_i[1:0];
    end
  end
  assign st_alloc_o    = ((go_st_o || go_amo_o) && !lk_hit_i && !st_mshr_hit_i) || pf_alloc;
  assign st_alloc_pf_o = pf_alloc;
  assign mb_pick_o     = go_st_o && (lk_hit_i || st_mshr_hit_i || st_alloc_gnt_i);
  assign mb_wait_o     = go_st_o && !lk_hit_i && (st_mshr_hit_i || st_alloc_gnt_i);
  assign mb_wait_idx_o = mb_pick_idx_i;
  assign mb_wait_id_o  = st_mshr_hit_i ? st_mshr_id_i : st_alloc_id_i;

`ifndef SYNTHESIS
  a_go_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {go_snp_o, go_fill_o, go_fill_err_o, go_rep_o, go_amo_o, go_st_o, go_pf}
  ))
  else $error("elm_dcache_opsel: two operations started in one cycle");
`else
  logic unused_assert_ports;
  assign unused_assert_ports = clk_i ^ rst_ni;
`endif

endmodule
