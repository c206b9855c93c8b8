// tb_axi_bfm_selftest: self-test of elm_axi_mem_bfm with the random master
// elm_axi_rand_master. Core clock 400 MHz (2.5 ns), reset for 10 cycles, cycle watchdog
// (+max_cycles, default 2000000). Passes when the master saw no data, response or ordering
// error, the BFM counted exactly the one deliberate protocol error (the FIXED read at the
// end), and, in random mode, reordering, R interleaving, W-before-AW and back-pressure all
// occurred; in fixed-latency mode (+axi_fixed_latency=N) at least one latency was checked.
// Final line: "PASS <test>" or "FAIL <test>: reason" (+test=NAME, default axi_bfm_selftest).

module tb_axi_bfm_selftest;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned NumIds = 16;
  localparam int unsigned ResetCycles = 10;
  localparam time CoreHalfPeriod = 1250ps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  elm_pkg::elm_axi_req_t axi_req;
  elm_pkg::elm_axi_rsp_t axi_rsp;
  logic tohost_valid;
  logic [63:0] tohost_data;
  logic bfm_error;
  logic done;
  int errors;
  string test_name;
  longint max_cycles;
  longint cycles;
  int unsigned fixed_lat;

  elm_axi_mem_bfm #(
      .axi_req_t(elm_pkg::elm_axi_req_t),
      .axi_rsp_t(elm_pkg::elm_axi_rsp_t),
      .NumIds(NumIds)
  ) u_bfm (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(axi_req),
      .rsp_o(axi_rsp),
      .tohost_valid_o(tohost_valid),
      .tohost_data_o(tohost_data),
      .hold_b_i(1'b0),
      .fclean_valid_o(),
      .fclean_line_o(),
      .error_o(bfm_error)
  );

  elm_axi_rand_master #(
      .axi_req_t(elm_pkg::elm_axi_req_t),
      .axi_rsp_t(elm_pkg::elm_axi_rsp_t),
      .NumIds(NumIds),
      .NumTxns(20000)
  ) u_master (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_o(axi_req),
      .rsp_i(axi_rsp),
      .done_o(done),
      .errors_o(errors)
  );

  initial begin
    forever #(CoreHalfPeriod) clk = ~clk;
  end

  task automatic finish(input bit pass, input string why);
    if (pass) $display("PASS %s", test_name);
    else $display("FAIL %s: %s", test_name, why);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "axi_bfm_selftest";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("axi_fixed_latency=%d", fixed_lat)) fixed_lat = 0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    while (!done && cycles < max_cycles) begin
      @(posedge clk);
      cycles++;
    end
    if (!done)
      finish(0, $sformatf(
             "watchdog: not done after %0d cycles (issued %0d, completed %0d)",
             max_cycles,
             u_master.issued,
             u_master.completed
             ));
    if (errors != 0) finish(0, $sformatf("%0d data/response errors", errors));
    if (u_bfm.err_cnt != 1)
      finish(0, $sformatf("BFM counted %0d protocol errors, expected 1 (FIXED read)", u_bfm.err_cnt
             ));
    if (fixed_lat == 0) begin
      if (u_master.n_reorder == 0) finish(0, "no reordered response seen");
      if (u_master.n_interleave == 0) finish(0, "no interleaved R beats seen");
      if (u_master.n_w_early == 0) finish(0, "no W beat before its AW seen");
      if (u_master.n_stall == 0) finish(0, "no back-pressure seen");
    end else if (u_master.n_fixed_chk == 0) begin
      finish(0, "no fixed-latency read checked");
    end
    $display("INFO cycles %0d", cycles);
    finish(1, "");
  end
endmodule
