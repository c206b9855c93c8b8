// elm_onehot_mux_props: properties of elm_onehot_mux.
// Each property is written twice: with FORMAL defined (SymbiYosys, dv/formal/elm_onehot_mux.sby)
// as an immediate assertion, otherwise as a concurrent assertion on the cell's assertion
// clock (bound to every elm_onehot_mux of the common-cell unit tests by
// elm_common_props_bind). The select is assumed one-hot or zero in the proof (the cell's
// own assertion checks it in simulation).
//   p_out  out_o is the selected input, or zero when no select bit is set
module elm_onehot_mux_props #(
    parameter int unsigned N = 4,
    parameter type T = logic [7:0]
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] sel_i,
    input T     [N-1:0] in_i,
    input T             out_o
);

  logic sel_onehot0;
  logic p_out;
  T     expected;

  assign sel_onehot0 = (sel_i & (sel_i - 1'b1)) == '0;

  // Reference: a priority search for the set bit (not an AND-OR)
  always_comb begin
    expected = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (sel_i[i]) begin
        expected = in_i[i];
      end
    end
  end

  assign p_out = !sel_onehot0 || (out_o == expected);

`ifdef FORMAL
  logic unused_clk;
  assign unused_clk = clk_i ^ rst_ni;

  always_comb begin
    assume (sel_onehot0);
    assert (p_out);
  end
`else
  a_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_out)
  else $error("elm_onehot_mux_props: output is not the selected input");
`endif

endmodule
