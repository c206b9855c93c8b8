// tb_elm_core: top-level testbench of the Elmwood core. CfgSel 0 instantiates elm_core_app
// (16 AXI IDs), 1 elm_core_mgmt (4 AXI IDs), 2 elm_core_app_tage (16 AXI IDs), 3 elm_core with
// the Management configuration and Cfg.Tcontrol set (4 AXI IDs; a test configuration of the
// Sdtrig tcontrol register, which no shipped configuration builds). Clocks: core
// 400 MHz (2.5 ns), reference 100 MHz (10 ns); reset low for 10 core cycles. hart_id_i = 0,
// boot_addr_i = 0x8000_0000, time_i counts reference-clock cycles. Memory: elm_axi_mem_bfm
// loaded from +elf_image.
// The test ends when the program writes tohost: (code << 1) | 1 with code 0 is a pass.
// +max_cycles=N (default 2,000,000 core cycles) fails a hung test. +reset_at=N asserts
// reset again at core cycle N for 10 cycles, reloads the image and re-runs the program.
// An AXI, snoop or safety protocol error, or an uncorrected/fatal fault
// (unless +safety_allow_faults), fails the test at once. On a pass, perf tests' raw mcycle
// and minstret values at the start and end of their kernel (0x6000_0080..0x6000_009F) are
// reported as "PERF <test> ..." differences. Final line: "PASS <test>" or "FAIL <test>: reason"
// (+test=NAME); a failure then ends the simulation with a non-zero exit status. With
// +snoop_cr_max a pass also needs every snoop taken answered: after the drain the snoop BFM
// starts no new snoop, and all must end within that bound.
// Coherence: the snoop BFM's agent writes go to memory after its CD data; with the memory
// checker on (+coh_check) a pass also needs the checker's verdict and its final memory image
// (its lines cleaned through the snoop BFM, then compared).
// Safety: elm_safety_probe (injection stimulus, fault latency, race cover, expectations);
// +safety_expect_safe_state ends the test at the safe-state grant instead of tohost: it passes
// when no AXI transaction is open at the grant, the AXI valids are low and the core clock
// stays gated.
module tb_elm_core #(
    parameter int unsigned CfgSel = 0
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned CfgApp = 0;
  localparam int unsigned CfgMgmt = 1;
  localparam int unsigned CfgAppTage = 2;
  localparam int unsigned CfgMgmtTc = 3;
  localparam int unsigned NumIds = ((CfgSel == CfgMgmt) || (CfgSel == CfgMgmtTc)) ? 4 : 16;

  function automatic elm_pkg::elm_cfg_t cfg_with_tcontrol(elm_pkg::elm_cfg_t c);
    c.Tcontrol = 1'b1;
    return c;
  endfunction
  localparam int unsigned ResetCycles = 10;
  localparam time CoreHalfPeriod = 1250ps;
  localparam time RefHalfPeriod = 5000ps;
  localparam logic [63:0] BootAddr = 64'h0000_0000_8000_0000;
  localparam logic [55:0] PerfAddr = 56'h6000_0080;  // raw mcycle, minstret at start and end

  if (CfgSel > CfgMgmtTc) begin : gen_chk_cfgsel
    $fatal(1, "tb_elm_core: CfgSel must be 0 (app), 1 (mgmt), 2 (app_tage) or 3 (mgmt_tc)");
  end

  // clocks and reset
  logic clk = 1'b0;
  logic clk_ref = 1'b0;
  logic rst_n = 1'b1;
  logic rst_ref_n;
  logic [63:0] time_cnt;

  // DUT interfaces
  elm_pkg::elm_axi_req_t axi_req;
  elm_pkg::elm_axi_rsp_t axi_rsp;
  elm_pkg::elm_snoop_req_t snoop_req;
  elm_pkg::elm_snoop_rsp_t snoop_rsp;
  logic irq_m_ext, irq_s_ext, irq_m_timer, irq_s_timer, irq_m_soft, irq_s_soft;
  logic fault_corrected, fault_corrected_ack;
  logic fault_uncorrected, fault_uncorrected_ack;
  logic fault_fatal, fault_fatal_ack;
  logic safe_state_req, safe_state_gnt;
  elm_pkg::elm_dmi_req_t dmi_req;
  elm_pkg::elm_dmi_rsp_t dmi_rsp;
  logic dmi_error;

  // testbench status
  logic tohost_valid;
  logic [63:0] tohost_data;
  logic axi_error, snoop_error, safety_error, safety_fault;
  logic snoop_open;
  logic snoop_cd_valid;
  // clean snoop before a fetch read (L2 directory model of the AXI model) and its end
  logic fclean_valid, fclean_done;
  logic [elm_pkg::AxiAddrW-7:0] fclean_line, fclean_done_line;
  logic [elm_pkg::AxiAddrW-1:0] snoop_cd_addr;
  logic [elm_pkg::AxiDataW-1:0] snoop_cd_data;
  logic snoop_wr_valid;
  logic [elm_pkg::AxiAddrW-1:0] snoop_wr_addr;
  logic [511:0] snoop_wr_data;
  logic [elm_pkg::AxiAddrW-1:0] snoop_ack_addr;
  logic [63:0] snoop_ack_data;
  logic snoop_flush;
  logic snoop_flush_done;
  // WFI rounds of the snoop BFM: its wake-up interrupt, ORed into the machine timer line
  logic snoop_wake_irq;

  initial forever #(CoreHalfPeriod) clk = ~clk;
  initial forever #(RefHalfPeriod) clk_ref = ~clk_ref;

  // reference-domain reset: released on a reference edge after the core reset
  always @(posedge clk_ref or negedge rst_n) begin
    if (!rst_n) rst_ref_n <= 1'b0;
    else rst_ref_n <= 1'b1;
  end

  // time_i: reference-clock cycle count (mtime)
  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) time_cnt <= '0;
    else time_cnt <= time_cnt + 1;
  end

  if (CfgSel == CfgMgmt) begin : gen_mgmt
    elm_core_mgmt u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .clk_ref_i(clk_ref),
        .hart_id_i(64'd0),
        .boot_addr_i(BootAddr),
        .axi_req_o(axi_req),
        .axi_rsp_i(axi_rsp),
        .snoop_req_i(snoop_req),
        .snoop_rsp_o(snoop_rsp),
        .irq_m_ext_i(irq_m_ext),
        .irq_s_ext_i(irq_s_ext),
        .irq_m_timer_i(irq_m_timer),
        .irq_s_timer_i(irq_s_timer),
        .irq_m_soft_i(irq_m_soft),
        .irq_s_soft_i(irq_s_soft),
        .time_i(time_cnt),
        .fault_corrected_o(fault_corrected),
        .fault_corrected_ack_i(fault_corrected_ack),
        .fault_uncorrected_o(fault_uncorrected),
        .fault_uncorrected_ack_i(fault_uncorrected_ack),
        .fault_fatal_o(fault_fatal),
        .fault_fatal_ack_i(fault_fatal_ack),
        .safe_state_req_o(safe_state_req),
        .safe_state_gnt_i(safe_state_gnt),
        .dmi_req_i(dmi_req),
        .dmi_rsp_o(dmi_rsp)
    );
  end else if (CfgSel == CfgMgmtTc) begin : gen_mgmt_tc
    elm_core #(
        .Cfg(cfg_with_tcontrol(elm_pkg::ElmCfgManagement))
    ) u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .clk_ref_i(clk_ref),
        .hart_id_i(64'd0),
        .boot_addr_i(BootAddr),
        .axi_req_o(axi_req),
        .axi_rsp_i(axi_rsp),
        .snoop_req_i(snoop_req),
        .snoop_rsp_o(snoop_rsp),
        .irq_m_ext_i(irq_m_ext),
        .irq_s_ext_i(irq_s_ext),
        .irq_m_timer_i(irq_m_timer),
        .irq_s_timer_i(irq_s_timer),
        .irq_m_soft_i(irq_m_soft),
        .irq_s_soft_i(irq_s_soft),
        .time_i(time_cnt),
        .fault_corrected_o(fault_corrected),
        .fault_corrected_ack_i(fault_corrected_ack),
        .fault_uncorrected_o(fault_uncorrected),
        .fault_uncorrected_ack_i(fault_uncorrected_ack),
        .fault_fatal_o(fault_fatal),
        .fault_fatal_ack_i(fault_fatal_ack),
        .safe_state_req_o(safe_state_req),
        .safe_state_gnt_i(safe_state_gnt),
        .dmi_req_i(dmi_req),
        .dmi_rsp_o(dmi_rsp),
        .fault_cls_o()  // compared only by the lockstep top
    );
  end else if (CfgSel == CfgAppTage) begin : gen_app_tage
    elm_core_app_tage u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .clk_ref_i(clk_ref),
        .hart_id_i(64'd0),
        .boot_addr_i(BootAddr),
        .axi_req_o(axi_req),
        .axi_rsp_i(axi_rsp),
        .snoop_req_i(snoop_req),
        .snoop_rsp_o(snoop_rsp),
        .irq_m_ext_i(irq_m_ext),
        .irq_s_ext_i(irq_s_ext),
        .irq_m_timer_i(irq_m_timer),
        .irq_s_timer_i(irq_s_timer),
        .irq_m_soft_i(irq_m_soft),
        .irq_s_soft_i(irq_s_soft),
        .time_i(time_cnt),
        .fault_corrected_o(fault_corrected),
        .fault_corrected_ack_i(fault_corrected_ack),
        .fault_uncorrected_o(fault_uncorrected),
        .fault_uncorrected_ack_i(fault_uncorrected_ack),
        .fault_fatal_o(fault_fatal),
        .fault_fatal_ack_i(fault_fatal_ack),
        .safe_state_req_o(safe_state_req),
        .safe_state_gnt_i(safe_state_gnt),
        .dmi_req_i(dmi_req),
        .dmi_rsp_o(dmi_rsp)
    );
  end else begin : gen_app
    elm_core_app u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .clk_ref_i(clk_ref),
        .hart_id_i(64'd0),
        .boot_addr_i(BootAddr),
        .axi_req_o(axi_req),
        .axi_rsp_i(axi_rsp),
        .snoop_req_i(snoop_req),
        .snoop_rsp_o(snoop_rsp),
        .irq_m_ext_i(irq_m_ext),
        .irq_s_ext_i(irq_s_ext),
        .irq_m_timer_i(irq_m_timer),
        .irq_s_timer_i(irq_s_timer),
        .irq_m_soft_i(irq_m_soft),
        .irq_s_soft_i(irq_s_soft),
        .time_i(time_cnt),
        .fault_corrected_o(fault_corrected),
        .fault_corrected_ack_i(fault_corrected_ack),
        .fault_uncorrected_o(fault_uncorrected),
        .fault_uncorrected_ack_i(fault_uncorrected_ack),
        .fault_fatal_o(fault_fatal),
        .fault_fatal_ack_i(fault_fatal_ack),
        .safe_state_req_o(safe_state_req),
        .safe_state_gnt_i(safe_state_gnt),
        .dmi_req_i(dmi_req),
        .dmi_rsp_o(dmi_rsp)
    );
  end

  elm_axi_mem_bfm #(
      .axi_req_t(elm_pkg::elm_axi_req_t),
      .axi_rsp_t(elm_pkg::elm_axi_rsp_t),
      .NumIds(NumIds),
      .FetchClean(1'b1)
  ) u_axi (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(axi_req),
      .rsp_o(axi_rsp),
      .tohost_valid_o(tohost_valid),
      .tohost_data_o(tohost_data),
      .hold_b_i(snoop_open),
      .fclean_valid_o(fclean_valid),
      .fclean_line_o(fclean_line),
      .fclean_done_i(fclean_done),
      .fclean_done_line_i(fclean_done_line),
      .error_o(axi_error)
  );

  elm_snoop_bfm #(
      .snoop_req_t(elm_pkg::elm_snoop_req_t),
      .snoop_rsp_t(elm_pkg::elm_snoop_rsp_t)
  ) u_snoop (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_o(snoop_req),
      .rsp_i(snoop_rsp),
      .open_o(snoop_open),
      .cd_valid_o(snoop_cd_valid),
      .cd_addr_o(snoop_cd_addr),
      .cd_data_o(snoop_cd_data),
      .wr_valid_o(snoop_wr_valid),
      .wr_addr_o(snoop_wr_addr),
      .wr_data_o(snoop_wr_data),
      .ack_addr_o(snoop_ack_addr),
      .ack_data_i(snoop_ack_data),
      .fclean_valid_i(fclean_valid),
      .fclean_line_i(fclean_line),
      .fclean_done_o(fclean_done),
      .fclean_done_line_o(fclean_done_line),
      .flush_i(snoop_flush),
      .flush_done_o(snoop_flush_done),
      .sleep_i(!elm_safety_probe_pkg::core_clk_en),
      .wake_irq_o(snoop_wake_irq),
      .error_o(snoop_error)
  );

  // Snoop data is written into memory (the L2 takes the core's dirty line); a write of the
  // second agent follows it (the agent writes after the core's data of its snoop arrived).
  always @(posedge clk) begin
    if (snoop_cd_valid) u_axi.row_write(snoop_cd_addr, snoop_cd_data, '1);
    if (snoop_wr_valid) begin
      for (int r = 0; r < 4; r++) begin
        u_axi.row_write(snoop_wr_addr + 56'(16 * r), snoop_wr_data[r*128+:128], '1);
      end
    end
    snoop_ack_data <= u_axi.peek64({snoop_ack_addr[elm_pkg::AxiAddrW-1:3], 3'd0});
  end

  // Final memory image of the coherence checker: clean its lines through the snoop BFM, then
  // compare memory with the expected bytes. Returns "" when they match.
  localparam int unsigned FlushLimit = 200000;

  task automatic coh_final_image(output string why);
    int unsigned n = 0;
    int unsigned bad = 0;
    why = "";
    snoop_flush <= 1'b1;
    while (!snoop_flush_done) begin
      @(posedge clk);
      n++;
      if (n > FlushLimit) begin
        why = "coherence checker: final clean of its lines did not end";
        return;
      end
    end
    repeat (4) @(posedge clk);
    foreach (elm_coh_pkg::exp_byte[a]) begin
      automatic logic [127:0] row = u_axi.row_read(56'(a));
      automatic byte unsigned got = row[7'((a%16)*8)+:8];
      if (got != elm_coh_pkg::exp_byte[a]) begin
        if (bad < 8) begin
          $display("ERROR coherence checker: final memory byte 0x%0h is 0x%02h, expected 0x%02h",
                   a, got, elm_coh_pkg::exp_byte[a]);
        end
        bad++;
      end
    end
    $display("INFO coherence checker: final image of %0d lines, %0d bytes compared, %0d differ",
             elm_coh_pkg::final_lines.size(), elm_coh_pkg::exp_byte.num(), bad);
    if (bad != 0) why = $sformatf("coherence checker: %0d bytes of the final image differ", bad);
  endtask

  // the interrupt model's lines, ORed with those of the AXI model's device test page and, for
  // the machine timer line, with the snoop BFM's wake-up interrupt
  logic irq_m_ext_bfm, irq_m_timer_bfm;
  assign irq_m_ext   = irq_m_ext_bfm | u_axi.dev_irq_q[0];
  assign irq_m_timer = irq_m_timer_bfm | u_axi.dev_irq_q[1] | snoop_wake_irq;

  elm_irq_bfm u_irq (
      .clk_i(clk_ref),
      .rst_ni(rst_ref_n),
      .irq_m_ext_o(irq_m_ext_bfm),
      .irq_s_ext_o(irq_s_ext),
      .irq_m_timer_o(irq_m_timer_bfm),
      .irq_s_timer_o(irq_s_timer),
      .irq_m_soft_o(irq_m_soft),
      .irq_s_soft_o(irq_s_soft)
  );

  // Debug transport model on the DMI port (+dbg_seq=NAME; idle without it)
  elm_dmi_bfm u_dmi (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_o  (dmi_req),
      .rsp_i  (dmi_rsp),
      .error_o(dmi_error)
  );

  elm_safety_bfm u_safety (
      .clk_i(clk_ref),
      .rst_ni(rst_ref_n),
      .fault_corrected_i(fault_corrected),
      .fault_corrected_ack_o(fault_corrected_ack),
      .fault_uncorrected_i(fault_uncorrected),
      .fault_uncorrected_ack_o(fault_uncorrected_ack),
      .fault_fatal_i(fault_fatal),
      .fault_fatal_ack_o(fault_fatal_ack),
      .safe_state_req_i(safe_state_req),
      .safe_state_gnt_o(safe_state_gnt),
      .error_o(safety_error),
      .fault_o(safety_fault)
  );

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  string test_name;
  string image;
  longint max_cycles;
  longint reset_at;
  longint cycles;
  bit allow_faults;
  bit expect_safe;
  bit reset_done;

  // The tohost store is performed at the ROB head before it retires: a pass waits a few
  // cycles so that the commit log holds the store, as Spike's does.
  localparam int unsigned DrainCycles = 256;

  task automatic finish(input bit pass, input string why);
    string safety_why;
    int snoop_end_wait;
    if (pass) begin
      repeat (DrainCycles) @(posedge clk);
      // with the snoop BFM's answer bound: no new snoop, and every one taken answered in time
      if ($value$plusargs("snoop_cr_max=%d", snoop_end_wait)) begin
        snoop_flush <= 1'b1;
        for (int n = 0; n <= snoop_end_wait + 16 && !snoop_flush_done && !snoop_error; n++) begin
          @(posedge clk);
        end
        if (!snoop_flush_done && !snoop_error) begin
          $display("FAIL %s: snoops taken and not answered at the end of the test", test_name);
          $fatal(1, "test failed");
        end
      end
      if (snoop_error) begin
        $display("FAIL %s: snoop protocol error (see ERROR lines above)", test_name);
        $fatal(1, "test failed");
      end
      if (elm_coh_pkg::checker_on) begin
        string coh_why;
        coh_final_image(coh_why);
        if (coh_why == "") coh_why = elm_coh_pkg::end_reason;
        if (coh_why != "") begin
          $display("FAIL %s: %s", test_name, coh_why);
          $fatal(1, "test failed");
        end
      end
      safety_why = elm_safety_probe_pkg::end_reason;
      if (!elm_safety_probe_pkg::present) safety_why = "safety probe not bound";
      if (safety_why != "") begin
        $display("FAIL %s: %s", test_name, safety_why);
        $fatal(1, "test failed");
      end
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, why);
      $fatal(1, "test failed");
    end
  endtask

  task automatic report_perf();
    automatic logic [63:0] cyc = u_axi.peek64(PerfAddr + 16) - u_axi.peek64(PerfAddr);
    automatic logic [63:0] ins = u_axi.peek64(PerfAddr + 24) - u_axi.peek64(PerfAddr + 8);
    if (cyc != 0) begin
      $display("PERF %s: mcycle %0d minstret %0d IPC %0.3f (kernel, as measured by the program)",
               test_name, cyc, ins, real'(ins) / real'(cyc));
    end
  endtask

  // A falling edge of rst_n at the start, so that every asynchronously reset flop is reset
  // before the first clock edge, whatever its random initial value.
  task automatic apply_reset();
    #1ps;
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_elm_core";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    allow_faults = $test$plusargs("safety_allow_faults");
    expect_safe = $test$plusargs("safety_expect_safe_state");
    if (!$value$plusargs("elf_image=%s", image)) begin
      #1ps finish(0, "no +elf_image=FILE given");
    end
    reset_done = 1'b0;
    snoop_flush = 1'b0;
    apply_reset();
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (tohost_valid) begin
        if (!tohost_data[0]) finish(0, $sformatf("tohost 0x%h is not an exit code", tohost_data));
        else if (tohost_data[63:1] != 0) begin
          finish(0, $sformatf("program reports failure code %0d", tohost_data[63:1]));
        end else begin
          report_perf();
          finish(1, "");
        end
      end
      if (axi_error) finish(0, "AXI protocol error (see ERROR lines above)");
      if (snoop_error) finish(0, "snoop protocol error (see ERROR lines above)");
      if (safety_error) finish(0, "safety handshake error (see ERROR lines above)");
      if (dmi_error) finish(0, "debug transport model error (see ERROR lines above)");
      if (safety_fault && !allow_faults) finish(0, "uncorrected or fatal fault reported");
      if (elm_coh_pkg::end_reason != "") finish(0, elm_coh_pkg::end_reason);
      if (elm_safety_probe_pkg::probe_error)
        finish(0, "safety probe error (see ERROR lines above)");
      if (safe_state_gnt && !expect_safe) finish(0, "safe state granted unexpectedly");
      if (safe_state_gnt && expect_safe) begin
        automatic int open_n = u_axi.open_txns();
        $display("SAFETY safe state granted at core cycle %0d, %0d AXI transactions open", cycles,
                 open_n);
        if (open_n != 0) finish(0, "AXI transactions open at the safe-state grant");
        if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) begin
          finish(0, "AXI valid high at the safe-state grant");
        end
        repeat (64) @(posedge clk);
        if (elm_safety_probe_pkg::core_clk_en)
          finish(0, "core clock enabled after the safe-state grant");
        if (!safe_state_req) finish(0, "safe-state request dropped after the grant");
        finish(1, "");
      end
      if (cycles >= max_cycles) begin
        finish(0, $sformatf("watchdog: no tohost write after %0d core cycles", max_cycles));
      end
      if (!reset_done && reset_at > 0 && cycles == reset_at) begin
        reset_done = 1'b1;
        $display("INFO reset under traffic at core cycle %0d: re-running the program", cycles);
        rst_n <= 1'b0;
        repeat (ResetCycles) @(posedge clk);
        if (u_axi.load_image(image) < 0) finish(0, "cannot reload the image");
        rst_n <= 1'b1;
      end
    end
  end

endmodule
