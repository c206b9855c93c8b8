// elm_iq_dis_kill_chk: checker of an issue queue's dispatch after a kill (simulation only).
// A load killed in M0 still wakes its consumers (elm_lsu_pipe), and the queues match a
// dispatched source against the load wakeups of the last two cycles; the killed load's
// register is free, so no uop may be dispatched in the two cycles after a mispredict or a
// flush (none is in the kill cycle itself, rename's own check). kill_i is the mispredict or
// flush of the cycle, dis_i any dispatch valid of the queue. Both issue units instantiate it.
// Latency: none (no outputs). Handshake: none.
module elm_iq_dis_kill_chk #(
    parameter string Unit = "elm_issue"  // name in the error message
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Kill of the cycle and dispatch of the cycle
    input logic kill_i,
    input logic dis_i
);

`ifndef SYNTHESIS
  logic kill_q1;
  logic kill_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q1 <= 1'b0;
      kill_q2 <= 1'b0;
    end else begin
      kill_q1 <= kill_i;
      kill_q2 <= kill_q1;
    end
  end

  a_no_dis_after_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kill_q1 || kill_q2) |-> !dis_i)
  else $error("%s: dispatch within two cycles of a mispredict or a flush", Unit);
`else
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, kill_i, dis_i};
`endif

endmodule
