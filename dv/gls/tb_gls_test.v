// tb_gls_test: program test of the Management core's synthesized netlist in Icarus: the core
// runs the image of +gls_image=FILE (dv/gls/gls_smoke.S) from 0x8000_0000 with the memory of
// elm_gls_axi_mem, which prints every store to the device region ("GLS store ..."); the
// comparison with Spike's stores is dv/gls/gls_tools.py compare. Reset low for ResetCycles
// core cycles from time 0, then the program runs until it writes tohost: 1 is a pass, any
// other value a failure; +max_cycles=N (default 20000) fails a run without a tohost write.
// Interrupts low, no snoop, no DMI request, the fault acknowledges and the safe-state grant
// low (a fault output that rises fails the run). Core clock 2.5 ns, reference clock 10 ns.
// Port widths: the macros ELM_*_W of the generated elm_gls_widths.vh (from the netlist).
// Prints "PASS tb_gls_test" or "FAIL tb_gls_test: <reason>".
`timescale 1ns / 10ps
module tb_gls_test;
  localparam integer ResetCycles = 32;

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
  wire aw_ready, w_ready, b_valid, ar_ready, r_valid, r_last;
  wire [3:0] b_id, r_id;
  wire [1:0] b_resp, r_resp;
  wire [127:0] r_data;
  wire tohost_valid;
  wire [63:0] tohost_data;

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
      .aw_ready_i(aw_ready),
      .w_ready_i(w_ready),
      .b_valid_i(b_valid),
      .b_id_i(b_id),
      .b_resp_i(b_resp),
      .ar_ready_i(ar_ready),
      .r_valid_i(r_valid),
      .r_id_i(r_id),
      .r_data_i(r_data),
      .r_resp_i(r_resp),
      .r_last_i(r_last),
      .axi_rsp_o(axi_rsp)
  );

  elm_gls_axi_mem u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .aw_valid_i(ctrl[0]),
      .aw_ready_o(aw_ready),
      .aw_id_i(aw_id),
      .aw_addr_i(aw_addr),
      .aw_len_i(aw_len),
      .aw_burst_i(aw_burst),
      .w_valid_i(ctrl[1]),
      .w_ready_o(w_ready),
      .w_data_i(w_data),
      .w_strb_i(w_strb),
      .w_last_i(w_last),
      .b_valid_o(b_valid),
      .b_ready_i(ctrl[2]),
      .b_id_o(b_id),
      .b_resp_o(b_resp),
      .ar_valid_i(ctrl[3]),
      .ar_ready_o(ar_ready),
      .ar_id_i(ar_id),
      .ar_addr_i(ar_addr),
      .ar_len_i(ar_len),
      .ar_burst_i(ar_burst),
      .r_valid_o(r_valid),
      .r_ready_i(ctrl[4]),
      .r_id_o(r_id),
      .r_data_o(r_data),
      .r_resp_o(r_resp),
      .r_last_o(r_last),
      .tohost_valid_o(tohost_valid),
      .tohost_data_o(tohost_data)
  );

  integer cycle = 0;
  integer max_cycles;
  integer reads = 0;
  integer i;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
  end

  task finish_run(input pass, input [8*80-1:0] why);
    begin
      if (pass) $display("PASS tb_gls_test: tohost 1 at core cycle %0d, %0d AXI reads", cycle,
                         reads);
      else $display("FAIL tb_gls_test: %0s at core cycle %0d (%0d AXI reads)", why, cycle,
                    reads);
      $finish;
    end
  endtask

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle == ResetCycles) rst_n <= 1'b1;
    if (cycle % 1000 == 0) $display("INFO tb_gls_test: core cycle %0d, %0d AXI reads", cycle,
                                    reads);
    if (rst_n) begin
      for (i = 0; i < 14; i = i + 1)
        if (ctrl[i] !== 1'b0 && ctrl[i] !== 1'b1) finish_run(1'b0, "a control output unknown");
      if (ctrl[3] === 1'b1 && ar_ready) reads = reads + 1;
      if (fault_uncorrected === 1'b1 || fault_fatal === 1'b1)
        finish_run(1'b0, "uncorrected or fatal fault raised");
      if (tohost_valid) begin
        if (tohost_data === 64'd1) finish_run(1'b1, "");
        else finish_run(1'b0, "tohost is not 1 (program failure or trap)");
      end
      if (cycle >= max_cycles) finish_run(1'b0, "no tohost write before +max_cycles");
    end
  end
endmodule
