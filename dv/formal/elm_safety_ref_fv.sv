// elm_safety_ref_fv: SymbiYosys harness of elm_safety_ref with its checker
// elm_safety_ref_props bound into it (elm_safety_ref_props_bind.sv). Every input is free;
// reset is asserted in the first cycle and may be asserted again at any time.
module elm_safety_ref_fv #(
    parameter int unsigned ClsCntW = 3
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [2:0][ClsCntW-1:0]  cls_gray_i,
    input logic                     progress_i,
    input logic [31:0]              wdog_limit_i,
    input logic [15:0]              drain_limit_i,
    input logic [15:0]              quiesce_limit_i,
    input logic                     quiet_i,
    input logic                     fault_corrected_ack_i,
    input logic                     fault_uncorrected_ack_i,
    input logic                     fault_fatal_ack_i,
    input logic                     safe_state_gnt_i
);

  logic stop;
  logic abandon;
  logic gate;
  logic wdog_expired;
  logic fault_corrected;
  logic fault_uncorrected;
  logic fault_fatal;
  logic safe_state_req;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  elm_safety_ref #(
      .ClsCntW(ClsCntW)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cls_gray_i             (cls_gray_i),
      .progress_i             (progress_i),
      .wdog_limit_i           (wdog_limit_i),
      .drain_limit_i          (drain_limit_i),
      .quiesce_limit_i        (quiesce_limit_i),
      .quiet_i                (quiet_i),
      .stop_o                 (stop),
      .abandon_o              (abandon),
      .gate_o                 (gate),
      .wdog_expired_o         (wdog_expired),
      .fault_corrected_o      (fault_corrected),
      .fault_corrected_ack_i  (fault_corrected_ack_i),
      .fault_uncorrected_o    (fault_uncorrected),
      .fault_uncorrected_ack_i(fault_uncorrected_ack_i),
      .fault_fatal_o          (fault_fatal),
      .fault_fatal_ack_i      (fault_fatal_ack_i),
      .safe_state_req_o       (safe_state_req),
      .safe_state_gnt_i       (safe_state_gnt_i)
  );

endmodule
