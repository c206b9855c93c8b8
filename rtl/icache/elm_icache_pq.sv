// elm_icache_pq: I-cache pending queue of Depth accepted fetch addresses and the replay pointer.
// Every request accepted in F0 (push_i) is written at the tail and stays until F2 answers it
// (pop_i); the head is always the request in F2. full_o depends on flops only.
// Replay: when F2 holds (hold_i) the requests after the head are re-issued, when F2 replays
// (replay_i) the head itself is; replay_o is high from the next cycle until the replay pointer
// reaches the tail. While replay_o and rep_pend_o are high, rep_vaddr_o is the next address to
// re-issue and rep_go_i (F0 took the array port for it) advances the pointer in the same cycle.
// A hold or replay in the same cycle as rep_go_i wins (the re-issued request is dropped).
// flush_i empties the queue and ends a replay; a push in the flush cycle is kept as entry 0.
// Latency: an entry pushed or a pointer moved in one cycle shows on the outputs in the next;
// every output comes from flops.
// SVA: no overflow or underflow, push only when not full, re-issue only while replaying.
module elm_icache_pq
  import elm_pkg::*;
#(
    parameter int unsigned Depth = 4,  // entries, a power of two
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    // Clock and reset
    input  logic    clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Push from F0 (a new request accepted) and flush
    input  logic    push_i,
    input  elm_pc_t push_vaddr_i,
    output logic    full_o,        // Depth requests pending
    input  logic    flush_i,       // drop every entry pushed before this cycle
    // F2 decision
    input  logic    pop_i,         // F2 answers the head
    input  logic    hold_i,        // F2 keeps the head: re-issue from the entry after it
    input  logic    replay_i,      // F2 drops the head: re-issue from the head
    // Re-issue to F0
    output logic    replay_o,      // re-issue in progress (new requests are refused)
    output logic    rep_pend_o,    // an entry is left to re-issue
    output elm_pc_t rep_vaddr_o,   // address of that entry
    input  logic    rep_go_i,      // F0 re-issues rep_vaddr_o in this cycle
    // Oldest pending request (for the F2 ordering check)
    output elm_pc_t head_vaddr_o
);

  if ((Depth < 2) || ((1 << PtrW) != Depth)) begin : gen_chk_depth
    $fatal(1, "elm_icache_pq: Depth must be a power of two and at least 2");
  end

  elm_pc_t   [Depth-1:0] pq_q;
  logic [PtrW-1:0]       head_q;
  logic [PtrW-1:0]       head_d;
  logic [PtrW-1:0]       tail_q;
  logic [PtrW-1:0]       tail_d;
  logic [PtrW-1:0]       rp_q;  // next entry to re-issue
  logic [PtrW-1:0]       rp_d;
  logic [PtrW:0]         cnt_q;
  logic [PtrW:0]         cnt_d;
  logic                  replay_q;
  logic                  replay_d;
  logic                  kill;

  assign kill = hold_i || replay_i;

  always_comb begin
    head_d = head_q + PtrW'(pop_i);
    tail_d = tail_q + PtrW'(push_i);
    cnt_d  = cnt_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(pop_i);
    if (flush_i) begin
      head_d = '0;
      tail_d = PtrW'(push_i);
      cnt_d  = (PtrW + 1)'(push_i);
    end
  end

  // The request in F2 is the queue head: a hold keeps it there and re-issues the ones after
  // it, a replay re-issues from the head itself.
  always_comb begin
    rp_d = rp_q;
    if (flush_i) begin
      rp_d = tail_d;
    end else if (kill) begin
      rp_d = replay_i ? head_q : head_q + 1'b1;
    end else if (rep_go_i) begin
      rp_d = rp_q + 1'b1;
    end else if (!replay_q) begin
      rp_d = tail_d;
    end
  end

  always_comb begin
    if (flush_i) begin
      replay_d = 1'b0;
    end else if (kill) begin
      replay_d = 1'b1;
    end else begin
      replay_d = replay_q && (rp_d != tail_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      rp_q     <= '0;
      cnt_q    <= '0;
      replay_q <= 1'b0;
    end else begin
      head_q   <= head_d;
      tail_q   <= tail_d;
      rp_q     <= rp_d;
      cnt_q    <= cnt_d;
      replay_q <= replay_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      pq_q[flush_i?'0 : tail_q] <= push_vaddr_i;
    end
  end

  assign full_o       = (cnt_q == (PtrW + 1)'(Depth));
  assign replay_o     = replay_q;
  assign rep_pend_o   = (rp_q != tail_q);
  assign rep_vaddr_o  = pq_q[rp_q];
  assign head_vaddr_o = pq_q[head_q];

`ifndef SYNTHESIS
  a_pq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q <= (PtrW + 1)'(Depth))
  else $error("elm_icache: pending queue overflow");

  a_pq_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> cnt_q != '0)
  else $error("elm_icache: response without a pending request");

  a_pq_push_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("elm_icache_pq: push into a full pending queue");

  a_pq_rep_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rep_go_i |-> replay_q && rep_pend_o)
  else $error("elm_icache_pq: re-issue outside a replay");
`endif

endmodule
