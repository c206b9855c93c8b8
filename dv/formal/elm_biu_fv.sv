// elm_biu_fv: SymbiYosys harness of elm_biu with its AXI checker elm_biu_props bound into it
// (elm_biu_props_bind.sv), in the management configuration (four AXI IDs). Client requests,
// AXI responses and the safety controls are free within the checker's assumptions and one
// rule of the clients (a word access is at most 8 bytes and aligned to its size, as the
// load-store unit makes them); reset is asserted in the first cycle and may be asserted again
// at any time.
module elm_biu_fv
  import elm_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            ic_req_valid_i,
    input elm_biu_req_t    ic_req_i,
    input logic            dc_req_valid_i,
    input elm_biu_req_t    dc_req_i,
    input logic            wb_req_valid_i,
    input elm_biu_req_t    wb_req_i,
    input logic            dev_req_valid_i,
    input elm_biu_req_t    dev_req_i,
    input elm_axi_rsp_t    axi_rsp_i,
    input elm_biu_safety_t safety_i
);

  logic           ic_req_ready;
  logic           dc_req_ready;
  logic           wb_req_ready;
  logic           dev_req_ready;
  elm_biu_rsp_t   ic_rsp;
  elm_biu_rsp_t   dc_rsp;
  elm_biu_rsp_t   wb_rsp;
  elm_biu_rsp_t   dev_rsp;
  elm_axi_req_t   axi_req;
  logic           bus_err_irq;
  elm_err_event_t err;
  logic           quiet;
  elm_err_event_t err_to;
  logic           init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  localparam int unsigned MaxWordSize = 3;

  function automatic logic word_ok(elm_biu_req_t r);
    return (32'(r.size) <= MaxWordSize) && ((r.addr & ((PaddrW'(1) << r.size) - PaddrW'(1))) == '0);
  endfunction

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (word_ok(ic_req_i) && word_ok(dc_req_i) && word_ok(wb_req_i) && word_ok(dev_req_i));
  end

  elm_biu #(
      .Cfg(ElmCfgManagement)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ic_req_valid_i (ic_req_valid_i),
      .ic_req_i       (ic_req_i),
      .ic_req_ready_o (ic_req_ready),
      .ic_rsp_o       (ic_rsp),
      .dc_req_valid_i (dc_req_valid_i),
      .dc_req_i       (dc_req_i),
      .dc_req_ready_o (dc_req_ready),
      .dc_rsp_o       (dc_rsp),
      .wb_req_valid_i (wb_req_valid_i),
      .wb_req_i       (wb_req_i),
      .wb_req_ready_o (wb_req_ready),
      .wb_rsp_o       (wb_rsp),
      .dev_req_valid_i(dev_req_valid_i),
      .dev_req_i      (dev_req_i),
      .dev_req_ready_o(dev_req_ready),
      .dev_rsp_o      (dev_rsp),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp_i),
      .bus_err_irq_o  (bus_err_irq),
      .err_o          (err),
      .safety_i       (safety_i),
      .quiet_o        (quiet),
      .idle_o         (),
      .err_to_o       (err_to)
  );

endmodule
