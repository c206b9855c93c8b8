// elm_lsu_replay: picks load-queue and store-queue entries for an address-pipe slot and
// reserves that slot in the issue unit.
// Each entry has a home pipe (position modulo NumAddrPipes), so the pipes pick in parallel.
// Per pipe the oldest requester by ROB index wins: load-queue entries that want a replay or
// a write-back slot (LqReplay, LqResult, or a missing load whose refill beat is on the
// broadcast this cycle) and store-queue entries that want an address replay (DTLB miss).
// The pick in cycle t raises mem_block_o for that pipe (the issue unit selects nothing for
// it in t+1, so its M0 slot in t+3 is free) and the entry is injected into M0 at
// t+3 through a three-stage delay line. The queues mark a picked entry as in the pipe, so it
// is not picked twice; the pipe drops an injection whose entry was killed meanwhile.
// Latency: pick combinational from the queues' requests (registered state, plus the
// registered refill broadcast for beat-cycle write-backs); injection three cycles later.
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
    // Requests and ages
    input  logic           [NL-1:0]                lq_req_i,
    input  lsu_lq_entry_t  [NL-1:0]                lq_entries_i,
    input  logic           [NS-1:0]                sq_req_i,
    input  lsu_sq_entry_t  [NS-1:0]                sq_entries_i,
    // Picks (to the queues), slot reservation (to the issue unit), injection (to M0)
    output lsu_inject_t    [NP-1:0]                pick_o,
    output logic           [NP-1:0]                mem_block_o,
    output lsu_inject_t    [NP-1:0]                inject_o,
    // Commit flush (valid)
    input  logic                                   flush_i
);

  localparam int unsigned LIdxW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned SIdxW = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned Delay = 3;

  logic [NL-1:0][RobIdxW:0] lq_age;
  logic [NS-1:0][RobIdxW:0] sq_age;

  for (genvar i = 0; i < NL; i++) begin : gen_lq_age
    assign lq_age[i] = lq_entries_i[i].rob_idx;
  end
  for (genvar i = 0; i < NS; i++) begin : gen_sq_age
    assign sq_age[i] = sq_entries_i[i].rob_idx;
  end

  for (genvar p = 0; p < NP; p++) begin : gen_pipe
    logic [NL-1:0] lq_home;
    logic [NS-1:0] sq_home;
    logic [NL-1:0] lq_gnt;
    logic [NS-1:0] sq_gnt;
    logic [LIdxW-1:0] lq_idx;
    logic [SIdxW-1:0] sq_idx;
    logic lq_any;
    logic sq_any;
    logic take_store;
    lsu_inject_t [Delay-1:0] dly_q;

    for (genvar i = 0; i < NL; i++) begin : gen_lq_home
      assign lq_home[i] = lq_req_i[i] && ((i % NP) == p);
    end
    for (genvar i = 0; i < NS; i++) begin : gen_sq_home
      assign sq_home[i] = sq_req_i[i] && ((i % NP) == p);
    end

    elm_age_arb #(
        .N   (NL),
        .AgeW(RobIdxW + 1)
    ) u_lq_arb (
        .req_i    (lq_home),
        .age_i    (lq_age),
        .gnt_o    (lq_gnt),
        .gnt_idx_o(lq_idx),
        .valid_o  (lq_any)
    );

    elm_age_arb #(
        .N   (NS),
        .AgeW(RobIdxW + 1)
    ) u_sq_arb (
        .req_i    (sq_home),
        .age_i    (sq_age),
        .gnt_o    (sq_gnt),
        .gnt_idx_o(sq_idx),
        .valid_o  (sq_any)
    );

    assign take_store = sq_any &&
        (!lq_any || elm_rob_older(sq_entries_i[sq_idx].rob_idx, lq_entries_i[lq_idx].rob_idx));

    assign pick_o[p].valid = (lq_any || sq_any) && !flush_i;
    assign pick_o[p].is_store = take_store;
    assign pick_o[p].idx = take_store ? LdqIdxW'(sq_idx) : LdqIdxW'(lq_idx);
    assign mem_block_o[p] = pick_o[p].valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dly_q <= '0;
      end else if (flush_i) begin
        dly_q <= '0;
      end else begin
        dly_q <= {dly_q[Delay-2:0], pick_o[p]};
      end
    end

    assign inject_o[p] = dly_q[Delay-1];

    logic unused_gnt;
    assign unused_gnt = ^{lq_gnt, sq_gnt};
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : gen_sva
    a_inject_after_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inject_o[p].valid |-> $past(
        mem_block_o[p], Delay
    ))
    else $error("elm_lsu_replay: injection without a reserved slot");

    a_pick_not_in_pipe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_o[p].valid |-> (pick_o[p].is_store ? !sq_entries_i[pick_o[p].idx[SIdxW-1:0]].in_pipe
        : ((lq_entries_i[pick_o[p].idx[LIdxW-1:0]].state != LqInPipe) &&
           (lq_entries_i[pick_o[p].idx[LIdxW-1:0]].state != LqWbPipe))))
    else $error("elm_lsu_replay: pick of an entry that is already in a pipe");
  end
`endif

endmodule
