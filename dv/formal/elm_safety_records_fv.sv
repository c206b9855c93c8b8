// elm_safety_records_fv: SymbiYosys harness of elm_safety_records with its checker
// elm_safety_records_props bound into it (elm_safety_records_props_bind.sv). Every input is
// free; reset is asserted in the first cycle and may be asserted again at any time.
module elm_safety_records_fv
  import elm_pkg::*;
#(
    parameter int unsigned NumRecords = 2,
    parameter int unsigned NumPorts   = 2,
    parameter int unsigned QueueDepth = 2,
    localparam int unsigned RecIdxW   = (NumRecords > 1) ? $clog2(NumRecords) : 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input elm_err_event_t [NumPorts-1:0] err_i,
    input logic           [RecIdxW-1:0]  rd_sel_i,
    input logic                          clr_sel_i,
    input logic                          clr_all_i,
    input logic                          clr_ovf_i
);

  elm_err_event_t        rd_rec;
  logic [15:0]           rd_count;
  logic [NumRecords-1:0] valid;
  logic                  table_ovf;
  logic                  queue_ovf;
  logic                  init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  elm_safety_records #(
      .NumRecords(NumRecords),
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .err_i      (err_i),
      .rd_sel_i   (rd_sel_i),
      .rd_rec_o   (rd_rec),
      .rd_count_o (rd_count),
      .valid_o    (valid),
      .clr_sel_i  (clr_sel_i),
      .clr_all_i  (clr_all_i),
      .clr_ovf_i  (clr_ovf_i),
      .table_ovf_o(table_ovf),
      .queue_ovf_o(queue_ovf)
  );

endmodule
