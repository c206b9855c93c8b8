// elm_ls_delay: delay line of Depth registers for a value of type data_t (the checker's inputs
// and the main core's outputs of the lockstep top).
// Latency: q_o is d_i of Depth cycles before. Every register is reset to zero, since the
// values carry valids; the delay restarts at reset.
// Handshakes: none (every cycle moves).
module elm_ls_delay #(
    parameter int unsigned Depth = 2,
    parameter type data_t = logic
) (
    input  logic  clk_i,   // clock of the delayed value
    input  logic  rst_ni,  // asynchronous reset, active low
    input  data_t d_i,     // value of this cycle
    output data_t q_o      // value of Depth cycles before
);

  if (Depth < 1) begin : gen_chk_depth
    $fatal(1, "elm_ls_delay: Depth must be at least 1");
  end

  data_t [Depth-1:0] pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q[0] <= d_i;
      for (int i = 1; i < int'(Depth); i++) begin
        pipe_q[i] <= pipe_q[i-1];
      end
    end
  end

  assign q_o = pipe_q[Depth-1];

endmodule
