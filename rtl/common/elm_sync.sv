// elm_sync: multi-flop synchronizer for a single-bit level crossing into the clk_i domain.
// Stages flops in series; the first flop may go metastable, the later ones give it
// Stages - 1 cycles to resolve. Only for levels or for signals that stay stable for at least
// Stages + 1 destination cycles (use elm_sync_pulse for pulses, elm_sync_handshake for
// multi-bit data: bits synchronized separately do not arrive in the same cycle).
// Latency: Stages (between Stages - 1 and Stages cycles from the source edge).
// Reset: asynchronous, all stages to ResetValue.
// Synthesis: the chain is a synchronizer (async_reg attribute); keep the flops adjacent and
// exclude d_i from timing (false path or max-delay in the constraints).
module elm_sync #(
    parameter int unsigned Stages = 2,
    parameter bit ResetValue = 1'b0
) (
    input  logic clk_i,   // destination clock
    input  logic rst_ni,  // destination asynchronous reset, active low
    input  logic d_i,     // asynchronous input level
    output logic q_o      // synchronized level
);

  if (Stages < 2) begin : gen_chk_stages
    $fatal(1, "elm_sync: Stages must be at least 2");
  end

  // synthesis attribute: synchronizer chain, do not retime or merge
  (* async_reg = "true" *)
  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= {sync_q[Stages-2:0], d_i};
    end
  end

  assign q_o = sync_q[Stages-1];

endmodule
