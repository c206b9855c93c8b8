// elm_mmu_err: error-event queue of the MMU's arrays. Several sources (the L2 TLB, each
// walk-cache lookup port and the walk-cache scrub in elm_mmu; each lookup port and the scrub
// of a micro-TLB in elm_tlb_err) may report in the same cycle; the owner has one error port to
// the safety unit. Every source has its own elm_fifo of Depth entries (fall-through); a
// round-robin arbiter (elm_rr_arb) sends one head event per cycle to the registered output, so
// no event is lost and none waits for more than NumSrc - 1 others of its turn.
// Sizing (checked by SVA): a source reports at most one event per lookup; a walker looks up
// the walk cache once per walk; the L2 TLB takes a lookup a cycle, but each request slot of
// the MMU (at most 3) has one lookup in flight and looks up again 6 cycles later at the
// earliest, and every event invalidates the bad word it reports, so a burst is at most one
// event per slot; a scrub reports at most once every 4 (micro-TLB) or 8 cycles. Depth 4.
// Latency: one cycle (an event that meets no other one leaves in the cycle after its report).
// Handshake: the inputs and the output are one-cycle valid pulses (no back-pressure).
module elm_mmu_err
  import elm_pkg::*;
#(
    parameter int unsigned NumSrc = 2,
    parameter int unsigned Depth  = 2
) (
    // Clock and reset
    input  logic                          clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Error events of the sources (one-cycle pulses)
    input  elm_err_event_t [NumSrc-1:0]   err_i,
    // Error event toward the safety unit (one-cycle pulse)
    output elm_err_event_t                err_o
);

  localparam int unsigned IdxW = (NumSrc > 1) ? $clog2(NumSrc) : 1;

  if (NumSrc < 1) begin : gen_chk_src
    $fatal(1, "elm_mmu_err: NumSrc must be at least 1");
  end
  if (Depth < 1) begin : gen_chk_depth
    $fatal(1, "elm_mmu_err: Depth must be at least 1");
  end

  logic           [NumSrc-1:0] q_in_ready;
  logic           [NumSrc-1:0] q_valid;
  elm_err_event_t [NumSrc-1:0] q_data;
  logic           [NumSrc-1:0] gnt;
  logic           [IdxW-1:0]   gnt_idx;
  logic                        gnt_valid;

  for (genvar s = 0; s < NumSrc; s++) begin : gen_queue
    logic [$clog2(Depth+1)-1:0] unused_count;

    elm_fifo #(
        .T          (elm_err_event_t),
        .Depth      (Depth),
        .FallThrough(1'b1),
        .CheckIn    (1'b0)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (err_i[s].valid),
        .in_ready_o (q_in_ready[s]),
        .in_data_i  (err_i[s]),
        .out_valid_o(q_valid[s]),
        .out_ready_i(gnt[s]),
        .out_data_o (q_data[s]),
        .count_o    (unused_count)
    );
  end

  elm_rr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (q_valid),
      .advance_i(gnt_valid),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (gnt_valid)
  );

  // Registered output: control bit reset, payload with an enable
  logic           out_valid_q;
  elm_err_event_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gnt_valid) begin
      out_q <= q_data[gnt_idx];
    end
  end

  always_comb begin
    err_o       = out_q;
    err_o.valid = out_valid_q;
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NumSrc; s++) begin : gen_sva
    a_no_loss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) err_i[s].valid |-> q_in_ready[s])
    else $error("elm_mmu_err: an error event found its queue full and was lost");
  end

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("elm_mmu_err: grant not one-hot");

  a_gnt_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~q_valid) == '0)
  else $error("elm_mmu_err: grant to an empty queue");

  a_out_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|q_valid) |=> err_o.valid)
  else $error("elm_mmu_err: a queued event was not sent in the next cycle");
`endif

endmodule
