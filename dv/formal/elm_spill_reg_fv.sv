// elm_spill_reg_fv: SymbiYosys harness of elm_spill_reg with elm_spill_reg_props. Every
// input is free; reset is asserted in the first cycle and may be asserted again at any time.
module elm_spill_reg_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       in_valid_i,
    input logic [1:0] in_data_i,
    input logic       out_ready_i
);

  typedef logic [1:0] data_t;

  logic  in_ready;
  logic  out_valid;
  data_t out_data;
  logic  init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  elm_spill_reg #(
      .T(data_t)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  elm_spill_reg_props #(
      .T(data_t)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

endmodule
