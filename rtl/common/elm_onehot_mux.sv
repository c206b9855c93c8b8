// elm_onehot_mux: AND-OR multiplexer with a one-hot (or zero) select.
// out_o is the OR of all inputs whose select bit is set; with no bit set out_o is zero.
// A select with more than one bit set ORs the inputs together (illegal, flagged by SVA).
// Latency: combinational, one AND level and a $clog2(N)-deep OR tree.
// clk_i and rst_ni are used only by the concurrent assertion and have no effect on out_o.
// SVA: $onehot0(sel_i) on every clk_i edge out of reset.
module elm_onehot_mux #(
    parameter int unsigned N = 4,
    parameter type T = logic [7:0]
) (
    // Assertion clock and reset (no logic)
    input  logic         clk_i,   // clock for the select check
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,  // reset for the select check, active low
    /* verilator lint_on SYNCASYNCNET */
    // Data
    input  logic [N-1:0] sel_i,   // one-hot select
    input  T     [N-1:0] in_i,    // data inputs
    output T             out_o    // selected input
);

  localparam int unsigned DataW = $bits(T);

  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_onehot_mux: N must be at least 1");
  end

  logic [DataW-1:0] acc;

  always_comb begin
    acc = '0;
    for (int unsigned i = 0; i < N; i++) begin
      acc = acc | (in_i[i] & {DataW{sel_i[i]}});
    end
  end

  assign out_o = T'(acc);

`ifndef SYNTHESIS
  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_i))
  else $error("elm_onehot_mux: select not one-hot");
`else
  // The assertion ports are unused in synthesis.
  logic unused_assert_ports;
  assign unused_assert_ports = clk_i ^ rst_ni;
`endif

endmodule
