// elm_lsu_replay: picks load-queue and store-queue entries for an address-pipe slot and
// reserves that slot in the issue unit.
// Each entry has a home pipe (position modulo NumAddrPipes), so the pipes pick in parallel.
// Per pipe the oldest requester wins: load-queue entries that want a replay or a write-back slot
// (LqReplay, LqResult, a missing load whose refill beat is on the broadcast this cycle, the
// load-queue head in LqWaitHead) and store-queue entries that want an address replay (DTLB miss).
// Within a queue the oldest is the first requester from the queue head (the queues are in program
// order); the two queue winners are compared by ROB index; a store replay follows a store replay
// of its pipe only after a cycle (issue slots for the access at the ROB head).
// The pick in cycle t raises mem_block_o for that pipe (the issue unit selects nothing for
// it in t+1, so its M0 slot in t+3 is free) and the entry is injected into M0 at t+3: a
// two-stage delay line here gives inject_next_o in t+2, where the pipe reads the entry into
// its injection register. The queues mark a picked entry as in the pipe, so it is not picked
// twice; the pipe drops an injection whose entry was killed meanwhile.
// The pick reads registers only, without the branch kill or the flush of its cycle: an
// entry killed then is not marked (the queues write no killed entry), the flush clears the
// delay line, and the pipe's injection register drops a pick whose entry is no longer valid
// and in the pipe; the reserved slot stays empty.
// Latency: pick combinational from the queues' requests (registered state, plus the
// registered refill broadcast for beat-cycle write-backs); inject_next_o two cycles later.
module elm_lsu_replay
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned NL = Cfg.LdqEntries,
    localparam int unsigned NS = Cfg.StqEntries,
    localparam int unsigned NP = Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Requests, entries and queue heads
    input  logic           [NL-1:0]                lq_req_i,
    input  lsu_lq_entry_t  [NL-1:0]                lq_entries_i,
    input  elm_ldq_idx_t                           lq_head_i,
    input  logic           [NS-1:0]                sq_req_i,
    input  lsu_sq_entry_t  [NS-1:0]                sq_entries_i,
    input  elm_stq_idx_t                           sq_head_i,
    // Picks (to the queues), slot reservation (to the issue unit), injection into M0 of the
    // next cycle (to the pipes' injection registers)
    output lsu_inject_t    [NP-1:0]                pick_o,
    output logic           [NP-1:0]                mem_block_o,
    output lsu_inject_t    [NP-1:0]                inject_next_o,
    // Commit flush (valid)
    input  logic                                   flush_i
);

  localparam int unsigned LIdxW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned SIdxW = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned Delay = 3;  // pick to M0
  localparam int unsigned Stages = Delay - 1;  // the pipe's injection register is the last

  // Queue heads without their wrap bits (positions).
  logic unused_head_wrap;

  assign unused_head_wrap = lq_head_i[LdqIdxW] ^ sq_head_i[StqIdxW];

  for (genvar p = 0; p < NP; p++) begin : gen_pipe
    logic [NL-1:0] lq_home;
    logic [NS-1:0] sq_home;
    logic [NL-1:0] lq_gnt;
    logic [NS-1:0] sq_gnt;
    logic [LIdxW-1:0] lq_idx;
    logic [SIdxW-1:0] sq_idx;
    elm_rob_idx_t lq_rob;
    elm_rob_idx_t sq_rob;
    logic lq_any;
    logic sq_any;
    logic take_store;
    logic sq_ok;
    logic st_last_q;  // this pipe's pick of the last cycle was a store address replay
    logic unused_pad;
    lsu_inject_t [Stages-1:0] dly_q;

    for (genvar i = 0; i < NL; i++) begin : gen_lq_home
      assign lq_home[i] = lq_req_i[i] && ((i % NP) == p);
    end
    for (genvar i = 0; i < NS; i++) begin : gen_sq_home
      assign sq_home[i] = sq_req_i[i] && ((i % NP) == p);
    end

    // Oldest requester of each queue (none older from the head), its index and ROB index by
    // one-hot selects.
    always_comb begin
      lsu_qvec_t lq_older;
      lsu_qvec_t sq_older;
      lq_older = lsu_older_req(lsu_qvec_t'(lq_home), LsuQPosW'(lq_head_i[LdqIdxW-1:0]));
      sq_older = lsu_older_req(lsu_qvec_t'(sq_home), LsuQPosW'(sq_head_i[StqIdxW-1:0]));
      lq_gnt = lq_home & ~lq_older[NL-1:0];
      sq_gnt = sq_home & ~sq_older[NS-1:0];
      unused_pad = ^{lq_older, sq_older};
      lq_any = lq_home != '0;
      sq_any = sq_home != '0;
      lq_idx = '0;
      lq_rob = '0;
      for (int unsigned i = 0; i < NL; i++) begin
        if (lq_gnt[i]) begin
          lq_idx |= LIdxW'(i);
          lq_rob |= lq_entries_i[i].rob_idx;
        end
      end
      sq_idx = '0;
      sq_rob = '0;
      for (int unsigned i = 0; i < NS; i++) begin
        if (sq_gnt[i]) begin
          sq_idx |= SIdxW'(i);
          sq_rob |= sq_entries_i[i].rob_idx;
        end
      end
    end

    // A store address replay takes the pipe's slot at most every other cycle: stores that
    // replay until they are at the ROB head (D to be set) never keep the issue unit off the
    // pipe for longer than a cycle, since the access at the head may still wait there.
    assign sq_ok = sq_any && !st_last_q;
    assign take_store = sq_ok && (!lq_any || elm_rob_older(sq_rob, lq_rob));

    assign pick_o[p].valid = lq_any || sq_ok;
    assign pick_o[p].is_store = take_store;
    assign pick_o[p].idx = take_store ? LdqIdxW'(sq_idx) : LdqIdxW'(lq_idx);
    assign mem_block_o[p] = pick_o[p].valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dly_q <= '0;
      end else if (flush_i) begin
        dly_q <= '0;
      end else begin
        dly_q <= {dly_q[Stages-2:0], pick_o[p]};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        st_last_q <= 1'b0;
      end else begin
        st_last_q <= take_store;
      end
    end

    assign inject_next_o[p] = dly_q[Stages-1];

  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : gen_sva
    a_inject_after_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inject_next_o[p].valid |-> $past(
        mem_block_o[p], Stages
    ))
    else $error("elm_lsu_replay: injection without a reserved slot");

    a_pick_not_in_pipe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_o[p].valid |-> (pick_o[p].is_store ? !sq_entries_i[pick_o[p].idx[SIdxW-1:0]].in_pipe
        : ((lq_entries_i[pick_o[p].idx[LIdxW-1:0]].state != LqInPipe) &&
           (lq_entries_i[pick_o[p].idx[LIdxW-1:0]].state != LqWbPipe))))
    else $error("elm_lsu_replay: pick of an entry that is already in a pipe");

    a_store_gap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (pick_o[p].valid && pick_o[p].is_store) |=> !(pick_o[p].valid && pick_o[p].is_store))
    else $error("elm_lsu_replay: store replays picked in two cycles in a row");

    a_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        gen_pipe[p].lq_gnt
    ) && $onehot0(
        gen_pipe[p].sq_gnt
    ))
    else $error("elm_lsu_replay: queue pick not one-hot");
  end
`endif

endmodule
