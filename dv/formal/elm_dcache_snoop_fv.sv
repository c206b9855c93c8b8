// elm_dcache_snoop_fv: SymbiYosys harness of elm_dcache_snoop with its checker
// elm_dcache_snoop_props bound into it (elm_dcache_snoop_props_bind.sv). Inputs are free
// within the checker's assumption; reset is asserted in the first cycle and may be asserted
// again at any time.
module elm_dcache_snoop_fv
  import elm_pkg::*;
#(
    localparam int unsigned LineW = PaddrW - LineOffW,
    localparam int unsigned DataW = LineBytes * 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input elm_snoop_req_t       snoop_req_i,
    input logic                 op_done_i,
    input logic                 res_hit_i,
    input logic                 res_dirty_i,
    input logic                 res_data_i,
    input logic     [DataW-1:0] data_i,
    input logic                 ic_inv_ready_i
);

  elm_snoop_rsp_t             snoop_rsp;
  logic                       op_valid;
  elm_snoop_op_e              op;
  logic           [LineW-1:0] line;
  logic                       busy;
  logic                       ic_inv_valid;
  logic           [LineW-1:0] ic_inv_line;
  logic                       init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  elm_dcache_snoop #(
      .Cfg(ElmCfgApplication)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .snoop_req_i   (snoop_req_i),
      .snoop_rsp_o   (snoop_rsp),
      .op_valid_o    (op_valid),
      .op_o          (op),
      .line_o        (line),
      .op_done_i     (op_done_i),
      .res_hit_i     (res_hit_i),
      .res_dirty_i   (res_dirty_i),
      .res_data_i    (res_data_i),
      .data_i        (data_i),
      .busy_o        (busy),
      .ic_inv_valid_o(ic_inv_valid),
      .ic_inv_line_o (ic_inv_line),
      .ic_inv_ready_i(ic_inv_ready_i)
  );

endmodule
