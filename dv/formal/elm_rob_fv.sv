// elm_rob_fv: SymbiYosys harness of elm_rob with its checker elm_rob_props bound into it
// (elm_rob_props_bind.sv). The configuration is the management one with RobEntries set by the
// parameter (not a power of two: the index wraps by compare). Inputs are free within the
// checker's assumptions; reset is asserted in the first cycle and may be asserted again.
module elm_rob_fv
  import elm_pkg::*;
#(
    parameter int unsigned RobEntries = 10,
    localparam int unsigned DecW = ElmCfgManagement.DecodeWidth,
    localparam int unsigned NumCpl = elm_complete_ports(ElmCfgManagement)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input elm_uop_t       [DecW-1:0]              dis_uop_i,
    input logic           [DecW-1:0]              dis_valid_i,
    input elm_complete_t  [NumCpl-1:0]            complete_i,
    input logic           [2:0]                   retire_cnt_i,
    input elm_br_update_t                         br_update_i,
    input elm_flush_t                             flush_i
);

  function automatic elm_cfg_t fv_cfg();
    elm_cfg_t c = ElmCfgManagement;
    c.RobEntries = RobEntries;
    return c;
  endfunction

  localparam elm_cfg_t FvCfg = fv_cfg();

  elm_rob_idx_t                           tail;
  logic           [RobIdxW:0]             free;
  elm_rob_entry_t [FvCfg.CommitWidth-1:0] head;
  logic           [FvCfg.CommitWidth-1:0] head_valid;
  elm_rob_idx_t                           head_idx;
  logic                                   init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  elm_rob #(
      .Cfg(FvCfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dis_uop_i   (dis_uop_i),
      .dis_valid_i (dis_valid_i),
      .tail_o      (tail),
      .free_o      (free),
      .complete_i  (complete_i),
      .head_o      (head),
      .head_valid_o(head_valid),
      .head_idx_o  (head_idx),
      .retire_cnt_i(retire_cnt_i),
      .br_update_i (br_update_i),
      .flush_i     (flush_i)
  );

endmodule
