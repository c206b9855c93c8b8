// elm_onehot_mux_fv: SymbiYosys harness of elm_onehot_mux with elm_onehot_mux_props.
module elm_onehot_mux_fv #(
    parameter int unsigned N = 5
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [N-1:0]       sel_i,
    input logic [N-1:0][ 3:0] in_i
);

  typedef logic [3:0] data_t;

  data_t out;

  elm_onehot_mux #(
      .N(N),
      .T(data_t)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (sel_i),
      .in_i  (in_i),
      .out_o (out)
  );

  elm_onehot_mux_props #(
      .N(N),
      .T(data_t)
  ) u_props (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (sel_i),
      .in_i  (in_i),
      .out_o (out)
  );

endmodule
