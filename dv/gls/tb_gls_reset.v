// tb_gls_reset: reset check of the Management core's synthesized netlist in Icarus. Every
// flop of the netlist starts X; rst_ni is low from time 0 for ResetCycles core cycles (both
// clocks running), then high for CheckCycles core cycles. The core's inputs are idle and known
// (no AXI response, no snoop, no DMI request, interrupts low, hart 0, boot address
// 0x8000_0000). From one core cycle after reset goes low to the end, every control output
// (elm_gls_ports ctrl_o) must be 0 or 1 at each falling core clock edge, and the address,
// length, size, burst and ID of an AXI request while its valid is high (the fields the
// request qualifies). Core clock 2.5 ns, reference clock 10 ns.
// Port widths: the macros ELM_*_W of the generated elm_gls_widths.vh (from the netlist).
// Prints "PASS gls_reset: ..." or "FAIL gls_reset: ..." (the first unknown bit and its time).
`timescale 1ns / 10ps
module tb_gls_reset;
  localparam integer ResetCycles = 32;
  localparam integer CheckCycles = 96;

  reg clk = 1'b0;
  reg clk_ref = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;
  always #5 clk_ref = ~clk_ref;
  initial $timeformat(-9, 2, " ns", 0);

  wire [`ELM_AXI_REQ_W-1:0] axi_req;
  wire [`ELM_SNOOP_RSP_W-1:0] snoop_rsp;
  wire [`ELM_DMI_RSP_W-1:0] dmi_rsp;
  wire fault_corrected, fault_uncorrected, fault_fatal, safe_state_req;
  wire [13:0] ctrl;
  wire [3:0] aw_id, ar_id;
  wire [55:0] aw_addr, ar_addr;
  wire [7:0] aw_len, ar_len;
  wire [2:0] aw_size, ar_size;
  wire [1:0] aw_burst, ar_burst;
  wire [127:0] w_data;
  wire [15:0] w_strb;
  wire w_last;
  wire [`ELM_AXI_RSP_W-1:0] axi_rsp;

  elm_core_mgmt u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .clk_ref_i(clk_ref),
      .hart_id_i(64'd0),
      .boot_addr_i(64'h0000_0000_8000_0000),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .snoop_req_i({`ELM_SNOOP_REQ_W{1'b0}}),
      .snoop_rsp_o(snoop_rsp),
      .irq_m_ext_i(1'b0),
      .irq_s_ext_i(1'b0),
      .irq_m_timer_i(1'b0),
      .irq_s_timer_i(1'b0),
      .irq_m_soft_i(1'b0),
      .irq_s_soft_i(1'b0),
      .time_i(64'd0),
      .fault_corrected_o(fault_corrected),
      .fault_corrected_ack_i(1'b0),
      .fault_uncorrected_o(fault_uncorrected),
      .fault_uncorrected_ack_i(1'b0),
      .fault_fatal_o(fault_fatal),
      .fault_fatal_ack_i(1'b0),
      .safe_state_req_o(safe_state_req),
      .safe_state_gnt_i(1'b0),
      .dmi_req_i({`ELM_DMI_REQ_W{1'b0}}),
      .dmi_rsp_o(dmi_rsp)
  );

  elm_gls_ports u_ports (
      .axi_req_i(axi_req),
      .snoop_rsp_i(snoop_rsp),
      .dmi_rsp_i(dmi_rsp),
      .fault_corrected_i(fault_corrected),
      .fault_uncorrected_i(fault_uncorrected),
      .fault_fatal_i(fault_fatal),
      .safe_state_req_i(safe_state_req),
      .ctrl_o(ctrl),
      .aw_id_o(aw_id),
      .aw_addr_o(aw_addr),
      .aw_len_o(aw_len),
      .aw_size_o(aw_size),
      .aw_burst_o(aw_burst),
      .w_data_o(w_data),
      .w_strb_o(w_strb),
      .w_last_o(w_last),
      .ar_id_o(ar_id),
      .ar_addr_o(ar_addr),
      .ar_len_o(ar_len),
      .ar_size_o(ar_size),
      .ar_burst_o(ar_burst),
      .aw_ready_i(1'b0),
      .w_ready_i(1'b0),
      .b_valid_i(1'b0),
      .b_id_i(4'd0),
      .b_resp_i(2'd0),
      .ar_ready_i(1'b0),
      .r_valid_i(1'b0),
      .r_id_i(4'd0),
      .r_data_i(128'd0),
      .r_resp_i(2'd0),
      .r_last_i(1'b0),
      .axi_rsp_o(axi_rsp)
  );

  integer cycle = 0;
  integer checked = 0;
  integer ar_seen = 0;
  integer i;
  reg failed = 1'b0;

  task fail_at(input [8*40-1:0] what, input integer bit_index);
    begin
      if (!failed) begin
        $display("FAIL gls_reset: %0s bit %0d unknown at %0t (core cycle %0d, %0s reset)",
                 what, bit_index, $time, cycle, rst_n ? "after" : "in");
      end
      failed = 1'b1;
    end
  endtask

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle > 1) begin
      checked = checked + 1;
      for (i = 0; i < 14; i = i + 1) if (ctrl[i] !== 1'b0 && ctrl[i] !== 1'b1) fail_at("ctrl", i);
      if (ctrl[3] === 1'b1) begin
        ar_seen = ar_seen + 1;
        if ((^{ar_id, ar_addr, ar_len, ar_size, ar_burst}) === 1'bx) fail_at("AR request", 0);
      end
      if (ctrl[0] === 1'b1 && (^{aw_id, aw_addr, aw_len, aw_size, aw_burst}) === 1'bx)
        fail_at("AW request", 0);
      if (ctrl[1] === 1'b1 && (^{w_strb, w_last}) === 1'bx) fail_at("W strobe or last", 0);
    end
    if (cycle == ResetCycles) rst_n <= 1'b1;
    if (cycle == ResetCycles + CheckCycles) begin
      if (!failed)
        $display({"PASS gls_reset: 14 control outputs known at %0d falling edges (%0d in ",
                  "reset, %0d after), AR valid at %0d of them with its request known"},
                 checked, ResetCycles - 1, CheckCycles, ar_seen);
      $finish;
    end
  end
endmodule
