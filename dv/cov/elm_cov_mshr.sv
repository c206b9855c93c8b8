// elm_cov_mshr: functional coverage of the D-cache MSHRs (testbench only). Samples, per core
// cycle out of reset, the events of the cycle and the MSHR occupancy:
//   alloc_load / alloc_store   an entry allocated for a load miss / a store merge-buffer miss
//   alloc_two                  two or more entries allocated in one cycle
//   alloc_refused              an allocation request refused: every entry busy (load nack)
//   merge_inflight             a load miss merged into an entry already in flight
//   merge_same_cycle           a second pipe's miss merged into pipe 0's new entry
//   line_buffer_hit            a load served from an entry's line buffer (its beat is in)
//   wb_wait                    an entry's refill held: its line is in the write-back buffer
//   refill_after_wb            that entry's refill request sent once the write-back left
//   beat_error                 a refill beat with a bus error
// occupancy bins empty, partial and full, and each refill beat as (arrival number within its
// line, row index): critical-row-first order shows as beat n carrying row (critical + n).
// cg_mshr_snoop samples each snoop once, in its first cycle at the maintenance controller
// (the snoop responder's op_valid_o): the state of the MSHR that holds the snooped line (no
// entry; allocated, refill not sent; refill sent, no beat in; some beats in) crossed with
// the snoop type (invalidate, clean, clean-and-invalidate).
// Connected by elm_cov_bind to elm_core's load responses and, through hierarchical
// references, to the signals of the D-cache's MSHR instance (u_dcache.u_mshr).
module elm_cov_mshr #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned N = Cfg.DcacheMshrs,
    localparam int unsigned IdW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned NumLd = Cfg.NumAddrPipes,
    localparam int unsigned NumAlloc = NumLd + 1,
    localparam int unsigned NumLk = NumLd + 3,
    localparam int unsigned WbN = Cfg.WbBufEntries,
    localparam int unsigned LineW = elm_pkg::PaddrW - elm_pkg::LineOffW
) (
    // clock and core-domain reset
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    // load responses of the D-cache (M2)
    input elm_pkg::elm_dc_ld_rsp_t [NumLd-1:0]                      ld_rsp_i,
    // MSHR allocation and lookup
    input logic                    [NumAlloc-1:0]                   alloc_req_i,
    input logic                    [NumAlloc-1:0]                   alloc_gnt_i,
    input logic                    [   NumLk-1:0]                   lk_hit_i,
    // MSHR entry state
    input logic                    [       N-1:0]                   valid_i,
    input logic                    [       N-1:0]                   sent_i,
    input logic                    [       N-1:0][elm_pkg::BeatsPerLine-1:0] beat_i,
    input logic                    [       N-1:0][LineW-1:0]        line_i,
    // write-back buffer contents
    input logic                    [     WbN-1:0]                   wb_valid_i,
    input logic                    [     WbN-1:0][LineW-1:0]        wb_line_i,
    // refill request and beats from the bus interface unit
    input logic                                                     req_fire_i,
    input logic                    [     IdW-1:0]                   req_id_i,
    // data and last of a beat are not covered
    /* verilator lint_off UNUSEDSIGNAL */
    input elm_pkg::elm_biu_rsp_t                                    rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // snoop handed to the maintenance controller (snoop responder)
    input logic                                                     snoop_op_valid_i,
    input elm_pkg::elm_snoop_op_e                                   snoop_op_i,
    input logic                    [   LineW-1:0]                   snoop_line_i
);
  import elm_pkg::*;

  typedef enum logic [3:0] {
    EvCycle          = 4'd0,
    EvAllocLoad      = 4'd1,
    EvAllocStore     = 4'd2,
    EvAllocTwo       = 4'd3,
    EvAllocRefused   = 4'd4,
    EvMergeInflight  = 4'd5,
    EvMergeSameCycle = 4'd6,
    EvLineBufHit     = 4'd7,
    EvWbWait         = 4'd8,
    EvRefillAfterWb  = 4'd9,
    EvBeatError      = 4'd10,
    EvBeat           = 4'd11
  } ev_e;

  localparam int unsigned NoBeat = BeatsPerLine;  // outside the beat bins

  // The 5.052 linter sees the sample arguments and unused members (option, __Vint)
  // inside the generated covergroup class: not signals of this module.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_mshr with function sample (
      ev_e s_ev, int unsigned s_occ, int unsigned s_nth, int unsigned s_row
  );
    cp_event: coverpoint s_ev {
      bins alloc_load = {EvAllocLoad};
      bins alloc_store = {EvAllocStore};
      bins alloc_two = {EvAllocTwo};
      bins alloc_refused = {EvAllocRefused};
      bins merge_inflight = {EvMergeInflight};
      bins merge_same_cycle = {EvMergeSameCycle};
      bins line_buffer_hit = {EvLineBufHit};
      bins wb_wait = {EvWbWait};
      bins refill_after_wb = {EvRefillAfterWb};
      bins beat_error = {EvBeatError};
    }
    cp_occupancy: coverpoint s_occ iff (s_ev == EvCycle) {
      bins empty = {0}; bins partial = {[1 : N - 1]}; bins full = {N};
    }
    cp_beat_nth: coverpoint s_nth {bins nth[] = {[0 : BeatsPerLine - 1]};}
    cp_beat_row: coverpoint s_row {bins row[] = {[0 : BeatsPerLine - 1]};}
    x_beat_order: cross cp_beat_nth, cp_beat_row;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  typedef enum logic [1:0] {
    MsNone    = 2'd0,  // no entry holds the line
    MsAlloc   = 2'd1,  // allocated, refill request not sent
    MsSent    = 2'd2,  // refill sent, no beat in
    MsPartial = 2'd3   // some refill beats in
  } mshr_state_e;

  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_mshr_snoop with function sample (mshr_state_e s_st, elm_pkg::elm_snoop_op_e s_op);
    cp_mshr_state: coverpoint s_st {
      bins none = {MsNone};
      bins alloc = {MsAlloc};
      bins sent = {MsSent};
      bins partial = {MsPartial};
    }
    cp_snoop_op: coverpoint s_op {
      bins inv = {elm_pkg::SnoopInv};
      bins clean = {elm_pkg::SnoopClean};
      bins clean_inv = {elm_pkg::SnoopCleanInv};
    }
    x_state_op: cross cp_mshr_state, cp_snoop_op;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  cg_mshr cg = new();
  cg_mshr_snoop cg_sn = new();
  bit snoop_seen_q;  // the snoop at the controller was sampled already

  initial begin
    snoop_seen_q = 1'b0;
  end

  function automatic mshr_state_e snoop_state();
    mshr_state_e st = MsNone;
    for (int unsigned e = 0; e < N; e++) begin
      if (valid_i[e] && (line_i[e] == snoop_line_i)) begin
        if (!sent_i[e]) st = MsAlloc;
        else if (beat_i[e] == '0) st = MsSent;
        else st = MsPartial;
      end
    end
    return st;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      snoop_seen_q <= 1'b0;
    end else begin
      if (snoop_op_valid_i && !snoop_seen_q) cg_sn.sample(snoop_state(), snoop_op_i);
      snoop_seen_q <= snoop_op_valid_i;
    end
  end

  bit [N-1:0] wb_held;  // entry seen waiting for the write-back buffer

  initial begin
    wb_held = '0;
  end

  task automatic event_only(ev_e ev);
    cg.sample(ev, 0, NoBeat, NoBeat);
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_held <= '0;
    end else begin
      automatic bit [N-1:0] held = wb_held;
      cg.sample(EvCycle, $countones(valid_i), NoBeat, NoBeat);
      for (int unsigned p = 0; p < NumAlloc; p++) begin
        if (alloc_gnt_i[p]) event_only((p < NumLd) ? EvAllocLoad : EvAllocStore);
        if (alloc_req_i[p] && !alloc_gnt_i[p] && (valid_i == '1)) event_only(EvAllocRefused);
      end
      if ($countones(alloc_gnt_i) >= 2) event_only(EvAllocTwo);
      for (int unsigned p = 0; p < NumLd; p++) begin
        if (ld_rsp_i[p].miss_ok && lk_hit_i[p]) event_only(EvMergeInflight);
        if (ld_rsp_i[p].miss_ok && !lk_hit_i[p] && !alloc_gnt_i[p]) event_only(EvMergeSameCycle);
        if (ld_rsp_i[p].hit && lk_hit_i[p]) event_only(EvLineBufHit);
      end
      for (int unsigned e = 0; e < N; e++) begin
        automatic bit wb_hit = 1'b0;
        for (int unsigned k = 0; k < WbN; k++) begin
          if (wb_valid_i[k] && (wb_line_i[k] == line_i[e])) wb_hit = 1'b1;
        end
        if (req_fire_i && (int'(req_id_i) == e) && held[e]) begin
          event_only(EvRefillAfterWb);
          held[e] = 1'b0;
        end
        if (valid_i[e] && !sent_i[e] && wb_hit && !held[e]) begin
          event_only(EvWbWait);
          held[e] = 1'b1;
        end
        if (!valid_i[e]) held[e] = 1'b0;
      end
      if (rsp_i.valid) begin
        cg.sample(EvBeat, 0, $countones(beat_i[rsp_i.tag[IdW-1:0]]), int'(rsp_i.beat));
        if (rsp_i.err != BusOkay) event_only(EvBeatError);
      end
      wb_held <= held;
    end
  end
endmodule
