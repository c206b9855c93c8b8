// tb_elm_lockstep: top-level testbench of elm_lockstep (CfgSel 0: Application, 1: Management;
// default Delay and FaultTol). Clocks, reset, memory, tohost and BFMs as tb_elm_core, once per
// port set (AXI model, snoop and safety BFM); the interrupt BFM and the debug transport model
// (elm_dmi_bfm, +dbg_seq) on port set A (B's lines low, B's DMI port idle).
// Lock mode unless +ls_split (core B runs +elf_image_b on its own AXI model; both must pass).
// Commit logs: core A +commit_log, core B +commit_log_b (elm_ls_commit_log).
// Lock mode, independent of the design's comparator: core B's outputs against core A's of Delay
// cycles before (payload only with its valid; AXI, snoop, DMI, and the uncorrected and fatal
// fault-class counts; the corrected class is not compared: one copy may correct alone), the
// two copies' safe-state requests on clk_ref, and the valid retire slots. A lockstep error fails
// unless +ls_expect_fatal:
// then the test ends at the fatal output and safe-state request, within the lockstep chapter's
// bound after the first difference. Stimulus and checks: the plusargs at "Test control".
// Coverage: "COVER ls_flt_ack_race" counts core A's uncorrected events that reach its reference
// domain in the cycle its acknowledge rises (the case the fault-class compare is for).
// Final line: "PASS <test>" or "FAIL <test>: reason".
module tb_elm_lockstep #(
    parameter int unsigned CfgSel = 1
);
  timeunit 1ps; timeprecision 1ps;
  import elm_pkg::*;
  import elm_ls_pkg::*;

  localparam int unsigned CfgMgmt = 1;
  localparam elm_cfg_t Cfg = (CfgSel == CfgMgmt) ? ElmCfgManagement : ElmCfgApplication;
  localparam int unsigned NumIds = (CfgSel == CfgMgmt) ? 4 : 16;
  localparam int unsigned Delay = 2;  // the top's default
  localparam int unsigned FaultTol = 4;  // the top's default
  localparam int unsigned RefRatio = 4;  // reference period / core period
  // chapter bounds, core cycles: core-domain group and fault group
  localparam longint BoundCore = 64'(Delay) + 64'd4 + 64'd4 * 64'(RefRatio);
  localparam longint BoundFault = (64'(FaultTol) + 64'd3) * 64'(RefRatio);
  localparam int unsigned ResetCycles = 10;
  localparam time CoreHalfPeriod = 1250ps;
  localparam time RefHalfPeriod = 5000ps;
  localparam logic [63:0] BootAddr = 64'h0000_0000_8000_0000;
  localparam int unsigned DrainCycles = 256;

  if (CfgSel > CfgMgmt) begin : gen_chk_cfgsel
    $fatal(1, "tb_elm_lockstep: CfgSel must be 0 (application) or 1 (management)");
  end

  logic clk = 1'b0;
  logic clk_ref = 1'b0;
  logic rst_n = 1'b1;
  logic rst_ref_n;
  logic [63:0] time_cnt;
  logic lock_mode;
  logic ls_selftest;
  elm_ls_status_t ls_status;

  initial forever #(CoreHalfPeriod) clk = ~clk;
  initial forever #(RefHalfPeriod) clk_ref = ~clk_ref;

  always @(posedge clk_ref or negedge rst_n) begin
    if (!rst_n) rst_ref_n <= 1'b0;
    else rst_ref_n <= 1'b1;
  end

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) time_cnt <= '0;
    else time_cnt <= time_cnt + 1;
  end

  // one set of port signals and BFMs per port set (0: A, 1: B)
  elm_axi_req_t axi_req[2];
  elm_axi_rsp_t axi_rsp[2];
  elm_snoop_req_t snoop_req[2];
  elm_snoop_rsp_t snoop_rsp[2];
  // The Debug Module Interface: the transport model on port set A, port set B idle.
  elm_dmi_req_t dmi_idle;
  elm_dmi_req_t dmi_req_a;
  elm_dmi_rsp_t dmi_rsp[2];
  logic dmi_error;
  assign dmi_idle = '{req_valid: 1'b0, addr: '0, data: '0, op: DmiOpNop, rsp_ready: 1'b1};
  logic [2:0] fault[2];  // corrected, uncorrected, fatal
  logic [2:0] fault_ack[2];
  logic safe_req[2], safe_gnt[2];
  logic tohost_valid[2];
  logic [63:0] tohost_data[2];
  logic axi_error[2], snoop_error[2], safety_error[2], safety_fault[2];
  logic irq_m_ext, irq_s_ext, irq_m_timer, irq_s_timer, irq_m_soft, irq_s_soft;

  elm_lockstep #(
      .Cfg        (Cfg),
      .axi_req_t  (elm_axi_req_t),
      .axi_rsp_t  (elm_axi_rsp_t),
      .snoop_req_t(elm_snoop_req_t),
      .snoop_rsp_t(elm_snoop_rsp_t),
      .dmi_req_t  (elm_dmi_req_t),
      .dmi_rsp_t  (elm_dmi_rsp_t)
  ) u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .clk_ref_i                (clk_ref),
      .lock_mode_i              (lock_mode),
      .ls_selftest_i            (ls_selftest),
      .ls_status_o              (ls_status),
      .hart_id_a_i              (64'd0),
      .boot_addr_a_i            (BootAddr),
      .axi_req_a_o              (axi_req[0]),
      .axi_rsp_a_i              (axi_rsp[0]),
      .snoop_req_a_i            (snoop_req[0]),
      .snoop_rsp_a_o            (snoop_rsp[0]),
      .dmi_req_a_i              (dmi_req_a),
      .dmi_rsp_a_o              (dmi_rsp[0]),
      .irq_m_ext_a_i            (irq_m_ext),
      .irq_s_ext_a_i            (irq_s_ext),
      .irq_m_timer_a_i          (irq_m_timer),
      .irq_s_timer_a_i          (irq_s_timer),
      .irq_m_soft_a_i           (irq_m_soft),
      .irq_s_soft_a_i           (irq_s_soft),
      .time_a_i                 (time_cnt),
      .fault_corrected_a_o      (fault[0][0]),
      .fault_corrected_ack_a_i  (fault_ack[0][0]),
      .fault_uncorrected_a_o    (fault[0][1]),
      .fault_uncorrected_ack_a_i(fault_ack[0][1]),
      .fault_fatal_a_o          (fault[0][2]),
      .fault_fatal_ack_a_i      (fault_ack[0][2]),
      .safe_state_req_a_o       (safe_req[0]),
      .safe_state_gnt_a_i       (safe_gnt[0]),
      .hart_id_b_i              (64'd0),
      .boot_addr_b_i            (BootAddr),
      .axi_req_b_o              (axi_req[1]),
      .axi_rsp_b_i              (axi_rsp[1]),
      .snoop_req_b_i            (snoop_req[1]),
      .snoop_rsp_b_o            (snoop_rsp[1]),
      .dmi_req_b_i              (dmi_idle),
      .dmi_rsp_b_o              (dmi_rsp[1]),
      .irq_m_ext_b_i            (1'b0),
      .irq_s_ext_b_i            (1'b0),
      .irq_m_timer_b_i          (1'b0),
      .irq_s_timer_b_i          (1'b0),
      .irq_m_soft_b_i           (1'b0),
      .irq_s_soft_b_i           (1'b0),
      .time_b_i                 (time_cnt),
      .fault_corrected_b_o      (fault[1][0]),
      .fault_corrected_ack_b_i  (fault_ack[1][0]),
      .fault_uncorrected_b_o    (fault[1][1]),
      .fault_uncorrected_ack_b_i(fault_ack[1][1]),
      .fault_fatal_b_o          (fault[1][2]),
      .fault_fatal_ack_b_i      (fault_ack[1][2]),
      .safe_state_req_b_o       (safe_req[1]),
      .safe_state_gnt_b_i       (safe_gnt[1])
  );

  for (genvar p = 0; p < 2; p++) begin : gen_port
    logic snoop_open, snoop_cd_valid, fclean_valid, fclean_done;
    logic [AxiAddrW-7:0] fclean_line, fclean_done_line;
    logic [AxiAddrW-1:0] snoop_cd_addr, snoop_wr_addr, snoop_ack_addr;
    logic [AxiDataW-1:0] snoop_cd_data;
    logic snoop_wr_valid;
    logic [511:0] snoop_wr_data;
    logic [63:0] snoop_ack_data;

    elm_axi_mem_bfm #(
        .axi_req_t (elm_axi_req_t),
        .axi_rsp_t (elm_axi_rsp_t),
        .NumIds    (NumIds),
        .FetchClean(1'b1)
    ) u_axi (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .req_i             (axi_req[p]),
        .rsp_o             (axi_rsp[p]),
        .tohost_valid_o    (tohost_valid[p]),
        .tohost_data_o     (tohost_data[p]),
        .hold_b_i          (snoop_open),
        .fclean_valid_o    (fclean_valid),
        .fclean_line_o     (fclean_line),
        .fclean_done_i     (fclean_done),
        .fclean_done_line_i(fclean_done_line),
        .error_o           (axi_error[p])
    );

    elm_snoop_bfm #(
        .snoop_req_t(elm_snoop_req_t),
        .snoop_rsp_t(elm_snoop_rsp_t)
    ) u_snoop (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .req_o             (snoop_req[p]),
        .rsp_i             (snoop_rsp[p]),
        .open_o            (snoop_open),
        .cd_valid_o        (snoop_cd_valid),
        .cd_addr_o         (snoop_cd_addr),
        .cd_data_o         (snoop_cd_data),
        .wr_valid_o        (snoop_wr_valid),
        .wr_addr_o         (snoop_wr_addr),
        .wr_data_o         (snoop_wr_data),
        .ack_addr_o        (snoop_ack_addr),
        .ack_data_i        (snoop_ack_data),
        .fclean_valid_i    (fclean_valid),
        .fclean_line_i     (fclean_line),
        .fclean_done_o     (fclean_done),
        .fclean_done_line_o(fclean_done_line),
        .flush_i           (1'b0),
        .flush_done_o      (),
        .wake_irq_o        (),
        .error_o           (snoop_error[p])
    );

    // the L2 takes the core's snoop data into memory
    always @(posedge clk) begin
      if (snoop_cd_valid) u_axi.row_write(snoop_cd_addr, snoop_cd_data, '1);
      if (snoop_wr_valid) begin
        for (int r = 0; r < 4; r++) begin
          u_axi.row_write(snoop_wr_addr + AxiAddrW'(16 * r), snoop_wr_data[r*128+:128], '1);
        end
      end
      snoop_ack_data <= u_axi.peek64({snoop_ack_addr[AxiAddrW-1:3], 3'd0});
    end

    elm_safety_bfm u_safety (
        .clk_i                  (clk_ref),
        .rst_ni                 (rst_ref_n),
        .fault_corrected_i      (fault[p][0]),
        .fault_corrected_ack_o  (fault_ack[p][0]),
        .fault_uncorrected_i    (fault[p][1]),
        .fault_uncorrected_ack_o(fault_ack[p][1]),
        .fault_fatal_i          (fault[p][2]),
        .fault_fatal_ack_o      (fault_ack[p][2]),
        .safe_state_req_i       (safe_req[p]),
        .safe_state_gnt_o       (safe_gnt[p]),
        .error_o                (safety_error[p]),
        .fault_o                (safety_fault[p])
    );
  end

  // The transport model starts two cycles after the top's reset input rises, while the Debug
  // Modules are still in reset behind the top's and the cores' reset synchronizers: its first
  // request waits for their req_ready.
  elm_dmi_bfm u_dmi (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_o  (dmi_req_a),
      .rsp_i  (dmi_rsp[0]),
      .error_o(dmi_error)
  );

  elm_irq_bfm u_irq (
      .clk_i        (clk_ref),
      .rst_ni       (rst_ref_n),
      .irq_m_ext_o  (irq_m_ext),
      .irq_s_ext_o  (irq_s_ext),
      .irq_m_timer_o(irq_m_timer),
      .irq_s_timer_o(irq_s_timer),
      .irq_m_soft_o (irq_m_soft),
      .irq_s_soft_o (irq_s_soft)
  );

  // commit logs of both cores
  elm_ls_commit_log #(
      .LogArg     ("commit_log"),
      .CommitWidth(Cfg.CommitWidth),
      .IntPhysRegs(Cfg.IntPhysRegs),
      .FpPhysRegs (Cfg.FpPhysRegs)
  ) u_log_a (
      .clk_i    (u_dut.u_core_a.clk_core),
      .rst_ni   (u_dut.u_core_a.rst_core_n),
      .hart_id_i(64'd0),
      .retire_i (u_dut.u_core_a.u_commit.retire_o),
      .rf_i     (u_dut.u_core_a.u_exu.u_int_rf.rf_q),
      .fp_rf_i  (u_dut.u_core_a.u_fp_exu.u_fp_rf.rf_q)
  );

  elm_ls_commit_log #(
      .LogArg     ("commit_log_b"),
      .CommitWidth(Cfg.CommitWidth),
      .IntPhysRegs(Cfg.IntPhysRegs),
      .FpPhysRegs (Cfg.FpPhysRegs)
  ) u_log_b (
      .clk_i    (u_dut.u_core_b.clk_core),
      .rst_ni   (u_dut.u_core_b.rst_core_n),
      .hart_id_i(64'd0),
      .retire_i (u_dut.u_core_b.u_commit.retire_o),
      .rf_i     (u_dut.u_core_b.u_exu.u_int_rf.rf_q),
      .fp_rf_i  (u_dut.u_core_b.u_fp_exu.u_fp_rf.rf_q)
  );

  // ---------------------------------------------------------------------------
  // Testbench compare of the two copies (lock mode), from the lockstep chapter's rules
  // ---------------------------------------------------------------------------
  typedef struct packed {
    elm_axi_req_t   axi;
    elm_snoop_rsp_t snoop;
    elm_dmi_rsp_t   dmi;
    logic [1:0][FaultClsCntW-1:0] cls;  // fault-class counts: {fatal, uncorrected}
  } outs_t;

  typedef elm_retire_t [Cfg.CommitWidth-1:0] retire_vec_t;

  // retire slots: the fields of an invalid slot are don't-care (datapath registers without a
  // reset hold different values in the two copies)
  function automatic retire_vec_t qualify_retire(input retire_vec_t r);
    retire_vec_t q = r;
    for (int s = 0; s < int'(Cfg.CommitWidth); s++) begin
      if (!r[s].valid) q[s] = '0;
    end
    return q;
  endfunction

  // payload of a channel counts only with its valid
  function automatic outs_t qualify(input elm_axi_req_t a, input elm_snoop_rsp_t s,
                                    input elm_dmi_rsp_t d, input elm_fault_cls_t c);
    outs_t o;
    o.axi = a;
    o.snoop = s;
    o.dmi = d;
    o.cls = {c[FaultClsFatal], c[FaultClsUncorrected]};
    if (!d.rsp_valid) begin
      o.dmi.data = '0;
      o.dmi.resp = DmiRespSuccess;
    end
    if (!a.aw_valid) o.axi.aw = '0;
    if (!a.w_valid) o.axi.w = '0;
    if (!a.ar_valid) o.axi.ar = '0;
    if (!s.cr_valid) o.snoop.cr = '0;
    if (!s.cd_valid) o.snoop.cd = '0;
    return o;
  endfunction

  function automatic string diff_group(input outs_t a, input outs_t b);
    if (a.axi.aw_valid != b.axi.aw_valid || a.axi.aw != b.axi.aw) return "LsGrpAxiAw";
    if (a.axi.w_valid != b.axi.w_valid || a.axi.w != b.axi.w) return "LsGrpAxiW";
    if (a.axi.ar_valid != b.axi.ar_valid || a.axi.ar != b.axi.ar) return "LsGrpAxiAr";
    if (a.axi.b_ready != b.axi.b_ready || a.axi.r_ready != b.axi.r_ready) return "LsGrpAxiRdy";
    if (a.snoop.cr_valid != b.snoop.cr_valid || a.snoop.cr != b.snoop.cr) return "LsGrpSnpCr";
    if (a.snoop.cd_valid != b.snoop.cd_valid || a.snoop.cd != b.snoop.cd) return "LsGrpSnpCd";
    if (a.snoop.ac_ready != b.snoop.ac_ready) return "LsGrpSnpRdy";
    if (a.dmi.req_ready != b.dmi.req_ready) return "LsGrpDmiRdy";
    if (a.cls != b.cls) return "LsGrpFltCls";
    return "LsGrpDmiRsp";
  endfunction

  outs_t out_a_hist[Delay];
  retire_vec_t ret_a_hist[Delay];
  longint cycles;
  longint first_diff_cycle;  // core cycle core A drove the first differing output
  bit diff_seen;
  string first_diff_grp;
  longint first_fault_diff_cycle;  // core cycle of the first lasting fault-level difference
  longint retire_cmp_cycles, retire_diff_cycles;

  always @(posedge clk) begin
    automatic outs_t a_now = qualify(u_dut.axi_req_a, u_dut.snoop_rsp_a, u_dut.dmi_rsp_a,
                                     u_dut.fault_cls_a);
    automatic outs_t b_now = qualify(u_dut.axi_req_b, u_dut.snoop_rsp_b, u_dut.dmi_rsp_b,
                                     u_dut.fault_cls_b);
    automatic retire_vec_t ra = qualify_retire(u_dut.u_core_a.u_commit.retire_o);
    automatic retire_vec_t rb = qualify_retire(u_dut.u_core_b.u_commit.retire_o);
    if (!rst_n) begin
      for (int i = 0; i < int'(Delay); i++) begin
        out_a_hist[i] = '0;
        ret_a_hist[i] = '0;
      end
    end else begin
      // compared from the checker's reset release; the history shifts every cycle
      if (u_dut.lock_q && u_dut.rst_b_n) begin
        if (b_now != out_a_hist[Delay-1] && !diff_seen) begin
          diff_seen = 1'b1;
          first_diff_cycle = cycles - longint'(Delay);
          first_diff_grp = diff_group(out_a_hist[Delay-1], b_now);
          $display("LOCKSTEP first differing output at core cycle %0d (%s)", first_diff_cycle,
                   first_diff_grp);
        end
        retire_cmp_cycles++;
        if (rb != ret_a_hist[Delay-1]) retire_diff_cycles++;
      end
      for (int i = int'(Delay) - 1; i > 0; i--) begin
        out_a_hist[i] = out_a_hist[i-1];
        ret_a_hist[i] = ret_a_hist[i-1];
      end
      out_a_hist[0] = a_now;
      ret_a_hist[0] = ra;
    end
  end

  // safe-state requests of the two copies (the fault classes are compared as counts above)
  int unsigned flt_run;
  longint flt_run_start;

  always @(posedge clk_ref) begin
    automatic logic fa = u_dut.flt_a[3];
    automatic logic fb = u_dut.flt_b[3];
    if (!rst_ref_n || !u_dut.lock_q || !u_dut.rst_b_n) begin
      flt_run = 0;
    end else if (fa != fb) begin
      if (flt_run == 0) flt_run_start = cycles;
      flt_run++;
      if (flt_run > FaultTol && first_fault_diff_cycle < 0) begin
        first_fault_diff_cycle = flt_run_start;
        $display(
            "LOCKSTEP safe-state requests differ for more than %0d reference cycles from core cycle %0d",
            FaultTol, flt_run_start);
      end
    end else begin
      flt_run = 0;
    end
  end

  // Coverage of the coalescing case: an uncorrected event of core A reaches its reference
  // domain (its synchronized class count changes) in the reference cycle in which the
  // acknowledge rises. Printed at the end ("COVER ls_flt_ack_race").
  int unsigned cov_race;
  logic [2:0] cov_cls_q;
  logic cov_ack_q;

  always @(posedge clk_ref) begin
    automatic logic [2:0] g = u_dut.u_core_a.u_safety.cls_gray_r[1];
    if (!rst_ref_n) begin
      cov_race = 0;
    end else if (g != cov_cls_q && fault_ack[0][1] && !cov_ack_q) begin
      cov_race++;
    end
    cov_cls_q = g;
    cov_ack_q = fault_ack[0][1];
  end

  final $display("COVER ls_flt_ack_race: n %0d", cov_race);

  // fault outputs seen in each copy (lock mode: the checker's are internal) and at port set A
  logic [2:0] seen_a, seen_b, seen_port;

  always @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      seen_a <= '0;
      seen_b <= '0;
      seen_port <= '0;
    end else begin
      seen_a <= seen_a | u_dut.flt_a[2:0];
      seen_b <= seen_b | u_dut.flt_b[2:0];
      seen_port <= seen_port | fault[0];
    end
  end

  // DMI handshakes on port set A (requests taken, responses), reported at the end
  longint dmi_req_n, dmi_rsp_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      dmi_req_n <= 0;
      dmi_rsp_n <= 0;
    end else begin
      if (dmi_req_a.req_valid && dmi_rsp[0].req_ready) dmi_req_n <= dmi_req_n + 1;
      if (dmi_rsp[0].rsp_valid && dmi_req_a.rsp_ready) dmi_rsp_n <= dmi_rsp_n + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Test control. Plusargs: +ls_flip_at=N [+ls_flip_bits=2] [+ls_flip_pos=P] flips bit P (5
  // unless given; 2 bits: P and P+1) of the code word of the checker's register of the next
  // retired integer write after cycle N; +ls_expect_masked: that flip is corrected by the
  // checker alone (a check bit): no lockstep error, the record names the checker's correction;
  // +ls_check_iso: after the fatal and the grant, port set A starts no new handshake, a valid
  // waiting at the isolation stays up until its ready (memory model's protocol check on);
  // +ls_flip_rob_at=N flips the exception flag of the checker's oldest ROB entry of bank 0;
  // +ls_selftest_at=N raises ls_selftest_i; +ls_mode_change_at=N inverts lock_mode_i;
  // +ls_expect_faults_both: corrected and uncorrected outputs in both copies; +reset_at=N:
  // reset under traffic as tb_elm_core.
  // ---------------------------------------------------------------------------
  string test_name, image, image_b;
  longint expect_end = -1;
  longint max_cycles, reset_at, flip_at, flip_rob_at, selftest_at, mode_change_at, trigger_cycle;
  int flip_bits, flip_pos;
  bit split, allow_faults, expect_fatal, expect_both, reset_done, flip_done;
  bit expect_masked, check_iso;
  bit done_a, done_b;

  // After a deliberate flip in the checker, its first differing output ends its agreement with
  // the bus: it then receives the responses to the main core's requests, and its own protocol
  // assertions would stop the run before the fatal output is seen. The bench turns the
  // assertions off at that point in the fault tests only (Verilator applies $assertoff to the
  // whole model: its scope argument is not honoured).
  bit assert_off_done;
  always @(posedge clk) begin
    if (diff_seen && !assert_off_done && (flip_at >= 0 || flip_rob_at >= 0)) begin
      assert_off_done = 1'b1;
      $assertoff;
      $display("LOCKSTEP assertions off after the first differing output (fault test)");
    end
  end

  task automatic fail(input string why);
    $display("FAIL %s: %s", test_name, why);
    $fatal(1, "test failed");
  endtask

  task automatic pass();
    $display("PASS %s", test_name);
    $finish;
  endtask

  // names of the groups of a record mask (elm_ls_grp_e), space-separated
  function automatic string grp_names(input logic [LsNumGroups-1:0] m);
    string n = "";
    elm_ls_grp_e e;
    for (int g = 0; g < int'(LsNumGroups); g++) begin
      e = elm_ls_grp_e'(g);
      if (m[g]) n = {n, (n == "") ? "" : " ", e.name()};
    end
    return (n == "") ? "none" : n;
  endfunction

  function automatic string status_str(input elm_ls_status_t s);
    return {
      $sformatf(
          "err %0b lock %0b selftest %0b mode_chg %0b first 0x%03h seen 0x%03h corr %0b%0b%0b",
          s.err,
          s.lock,
          s.selftest,
          s.mode_chg,
          s.first,
          s.seen,
          s.corr_both,
          s.corr_b,
          s.corr_a
      ),
      " (first: ",
      grp_names(s.first),
      ")"
    };
  endfunction

  // flip bits of the checker's copy of the register written by its next retired integer write
  task automatic flip_checker_reg();
    automatic int p = -1;
    automatic int b0 = flip_pos;
    while (p < 0) begin
      @(negedge clk);
      for (int s = 0; s < int'(Cfg.CommitWidth); s++) begin
        automatic elm_retire_t r = u_dut.u_core_b.u_commit.retire_o[s];
        if (p < 0 && r.valid && r.rd_we && !r.rd_fp && r.rd != 0) p = int'(r.pdst);
      end
    end
    @(negedge clk);
    u_dut.u_core_b.u_exu.u_int_rf.rf_q[p][b0] = !u_dut.u_core_b.u_exu.u_int_rf.rf_q[p][b0];
    if (flip_bits > 1) begin
      u_dut.u_core_b.u_exu.u_int_rf.rf_q[p][b0+1] = !u_dut.u_core_b.u_exu.u_int_rf.rf_q[p][b0+1];
    end
    $display("LOCKSTEP flipped %0d bit(s) of the checker's physical register %0d at core cycle %0d",
             flip_bits, p, cycles);
  endtask

  // set the exception flag of the checker's oldest ROB entry of bank 0 (an entry in flight:
  // the checker traps at that instruction, the main core does not)
  task automatic flip_checker_rob();
    automatic int row = int'(u_dut.u_core_b.u_rob.gen_bank[0].rd_row);
    @(negedge clk);
    row = int'(u_dut.u_core_b.u_rob.gen_bank[0].rd_row);
    u_dut.u_core_b.u_rob.gen_bank[0].u_bank.status_q[row].exc_valid =
        !u_dut.u_core_b.u_rob.gen_bank[0].u_bank.status_q[row].exc_valid;
    $display(
        "LOCKSTEP flipped the exception flag of the checker's ROB bank 0 row %0d at core cycle %0d",
        row, cycles);
  endtask

  // end of an expected-fault test: fatal and request within the bound, record checked
  task automatic check_fatal();
    automatic longint lat;
    automatic longint bound;
    automatic longint start;
    if (diff_seen &&
        (first_fault_diff_cycle < 0 || first_diff_cycle + BoundCore <=
         first_fault_diff_cycle + BoundFault)) begin
      start = first_diff_cycle;
      bound = BoundCore;
    end else if (first_fault_diff_cycle >= 0) begin
      start = first_fault_diff_cycle;
      bound = BoundFault;
    end else begin
      start = trigger_cycle;
      bound = (selftest_at >= 0) ? BoundCore + 2 : BoundCore + 2 * RefRatio;
    end
    lat = cycles - start;
    $display(
        "LOCKSTEP fatal and safe-state request %0d core cycles after the first difference (bound %0d); record: %s",
        lat, bound, status_str(ls_status));
    if (lat > bound)
      fail($sformatf("fatal %0d core cycles after the difference, bound %0d", lat, bound));
    if (!ls_status.err) fail("fatal without the lockstep error in the record");
    if (selftest_at >= 0) begin
      if (!ls_status.selftest) fail("self-test not in the record");
      if (ls_status.first[LsNumCoreGroups-1:0] != '1)
        fail("self-test: not every group differed first");
    end
    if (mode_change_at >= 0 && !ls_status.mode_chg) fail("mode change not in the record");
    if ((flip_at >= 0 || flip_rob_at >= 0) && ls_status.first == '0) fail("no group in the record");
    if (check_iso) check_isolation();
    pass();
  endtask

  // After the lockstep error and the grant, port set A starts no new AXI or snoop-response
  // handshake (the chapter: the grant crosses one synchronizer, the hold register follows), and
  // a valid shown before keeps its AXI rule: it stays up until its ready. Checked for IsoCycles
  // core cycles from IsoStart cycles after the grant: a valid of port set A is high only if it
  // was high without its ready in the cycle before (a held one), and the memory model's and
  // snoop model's protocol checks stay on. The isolation must have done something: core A's own
  // valids held back are counted, and valids that were waiting at the isolation and were held
  // until their handshake (the test runs with stalled AR readies, so one is waiting).
  localparam int unsigned IsoStart = 4;
  localparam int unsigned IsoCycles = 4000;

  // valids of port set A waiting for their ready in the first cycle of the isolation (the top's
  // hold register, read only to count what the isolation had to keep)
  int iso_waiting = -1;

  always @(negedge clk) begin
    if (iso_waiting < 0 && u_dut.iso_q) begin
      iso_waiting = int'(axi_req[0].ar_valid) + int'(axi_req[0].aw_valid) +
          int'(axi_req[0].w_valid) + int'(snoop_rsp[0].cr_valid) + int'(snoop_rsp[0].cd_valid);
      $display("LOCKSTEP isolation starts with %0d valid(s) of port set A waiting for ready",
               iso_waiting);
    end
  end

  task automatic check_isolation();
    automatic int unsigned held = 0;
    automatic int unsigned wait_n = 0;
    automatic logic [4:0] pend = '0;
    automatic logic [4:0] v, r;
    while (!safe_gnt[0]) begin
      @(posedge clk);
      wait_n++;
      if (wait_n > 100000) fail("isolation: no safe-state grant");
    end
    repeat (IsoStart) @(posedge clk);
    for (int unsigned c = 0; c < IsoCycles; c++) begin
      @(negedge clk);
      v = {snoop_rsp[0].cd_valid, snoop_rsp[0].cr_valid, axi_req[0].w_valid, axi_req[0].aw_valid,
           axi_req[0].ar_valid};
      r = {snoop_req[0].cd_ready, snoop_req[0].cr_ready, axi_rsp[0].w_ready, axi_rsp[0].aw_ready,
           axi_rsp[0].ar_ready};
      if (c != 0 && (v & ~pend) != '0)
        fail($sformatf(
             "isolation: a new valid of port set A (channels %05b) %0d cycles after the grant",
             v & ~pend,
             c + IsoStart
             ));
      pend = v & ~r;
      if (u_dut.axi_req_a.aw_valid || u_dut.axi_req_a.w_valid || u_dut.axi_req_a.ar_valid ||
          u_dut.snoop_rsp_a.cr_valid || u_dut.snoop_rsp_a.cd_valid)
        held++;
      if (axi_error[0]) fail("isolation: AXI protocol error at port set A (see ERROR lines above)");
      if (snoop_error[0]) fail("isolation: snoop protocol error (see ERROR lines above)");
    end
    $display(
        "LOCKSTEP isolation: no new valid at port A for %0d cycles after the grant, core A's held in %0d, %0d waiting at the start, protocol checks on",
        IsoCycles, held, iso_waiting);
    if (held == 0) fail("isolation: core A raised no valid after the grant (nothing was isolated)");
    if (iso_waiting <= 0)
      fail("isolation: no valid was waiting for its ready at the isolation (hold not exercised)");
  endtask

  task automatic apply_reset();
    #1ps;
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // With random initial values of the flops a reset synchronizer may see no falling edge of
  // its reset input: the flops behind it then keep random state until the first clock edge
  // applies the reset, and their assertions would judge that state. The assertions are off
  // from time 0 until the reset input rises (held for ResetCycles core cycles, the reset has
  // reached every flop by then); a later reset (+reset_at) leaves them on.
  initial begin
    $assertoff;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_elm_lockstep";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("ls_flip_at=%d", flip_at)) flip_at = -1;
    if (!$value$plusargs("ls_flip_bits=%d", flip_bits)) flip_bits = 1;
    if (!$value$plusargs("ls_flip_pos=%d", flip_pos)) flip_pos = 5;
    expect_masked = $test$plusargs("ls_expect_masked");
    check_iso = $test$plusargs("ls_check_iso");
    if (!$value$plusargs("ls_flip_rob_at=%d", flip_rob_at)) flip_rob_at = -1;
    if (!$value$plusargs("ls_selftest_at=%d", selftest_at)) selftest_at = -1;
    if (!$value$plusargs("ls_mode_change_at=%d", mode_change_at)) mode_change_at = -1;
    split = $test$plusargs("ls_split");
    allow_faults = $test$plusargs("safety_allow_faults");
    expect_fatal = $test$plusargs("ls_expect_fatal");
    expect_both = $test$plusargs("ls_expect_faults_both");
    lock_mode = !split;
    ls_selftest = 1'b0;
    first_diff_cycle = -1;
    diff_seen = 1'b0;
    first_fault_diff_cycle = -1;
    retire_cmp_cycles = 0;
    retire_diff_cycles = 0;
    trigger_cycle = -1;
    cycles = 0;
    if (!$value$plusargs("elf_image=%s", image)) #1ps fail("no +elf_image=FILE given");
    if (split && !$value$plusargs("elf_image_b=%s", image_b)) begin
      #1ps fail("split mode: no +elf_image_b=FILE given");
    end
    if (expect_fatal && split) #1ps fail("+ls_expect_fatal needs lock mode");
    #1ps;
    if (split && gen_port[1].u_axi.load_image(image_b) < 0) fail("cannot load +elf_image_b");
    reset_done = 1'b0;
    flip_done = 1'b0;
    done_a = 1'b0;
    done_b = !split;
    apply_reset();
    $asserton;
    forever begin
      @(posedge clk);
      cycles++;
      for (int p = 0; p < 2; p++) begin
        // the program ends at most a drain later than an expected fatal would have come
        if (tohost_valid[p] && expect_fatal && expect_end < 0)
          expect_end = cycles + longint'(DrainCycles);
        if (tohost_valid[p] && !expect_fatal) begin
          if (!tohost_data[p][0] || tohost_data[p][63:1] != 0) begin
            fail($sformatf(
                 "program of port set %s reports tohost 0x%h", p == 0 ? "A" : "B", tohost_data[p]));
          end
          if (p == 0) done_a = 1'b1;
          else done_b = 1'b1;
        end
        if (axi_error[p]) fail("AXI protocol error (see ERROR lines above)");
        if (p == 0 && dmi_error) begin
          // a debugger read that differs between the copies: the design's lockstep error
          // follows within the bound; the failure names both
          repeat (int'(BoundCore)) @(posedge clk);
          if (ls_status.err) begin
            fail({
                 "debug transport model error (see ERROR lines above); lockstep error: ",
                 status_str(ls_status)
                 });
          end
          fail("debug transport model error (see ERROR lines above)");
        end
        if (snoop_error[p]) fail("snoop protocol error (see ERROR lines above)");
        if (safety_error[p]) fail("safety handshake error (see ERROR lines above)");
        if (safety_fault[p] && !allow_faults && !expect_fatal) begin
          fail("uncorrected or fatal fault reported");
        end
      end
      if (ls_status.err && !expect_fatal)
        fail($sformatf("lockstep error: %s", status_str(ls_status)));
      if (expect_fatal && safe_req[0] && fault[0][2]) check_fatal();
      if (expect_end >= 0 && cycles >= expect_end)
        fail("the program ended without the expected fatal");
      if (done_a && done_b) begin
        repeat (DrainCycles) @(posedge clk);
        if (ls_status.err) fail($sformatf("lockstep error: %s", status_str(ls_status)));
        if (ls_status.lock != !split) fail("status port reports the wrong mode");
        $display("LOCKSTEP DMI requests on port set A: %0d taken, %0d responses", dmi_req_n,
                 dmi_rsp_n);
        if (!split) begin
          $display(
              "LOCKSTEP retire slots compared in %0d cycles, %0d differ; first differing output: %0d",
              retire_cmp_cycles, retire_diff_cycles, first_diff_cycle);
          if (retire_diff_cycles != 0)
            fail("the checker's retirement differs from the main core's");
          if (diff_seen) fail("the testbench saw a differing output, the design did not");
        end
        if (expect_both && (seen_a[1:0] != 2'b11 || seen_b[1:0] != 2'b11)) begin
          fail($sformatf(
               "fault outputs seen: main %03b checker %03b, expected corrected and uncorrected in both",
               seen_a,
               seen_b
               ));
        end
        if (expect_both) begin
          $display("LOCKSTEP fault outputs seen: main %03b checker %03b", seen_a, seen_b);
          if (!ls_status.corr_both) fail("corrected in both copies: not in the record");
        end
        if (expect_masked) begin
          $display("LOCKSTEP fault outputs seen: main %03b checker %03b port %03b; record: %s",
                   seen_a, seen_b, seen_port, status_str(ls_status));
          if (!flip_done) fail("masked flip: the flip was not applied");
          if (seen_b[0] != 1'b1 || seen_a[0] != 1'b0)
            fail("masked flip: expected a corrected output of the checker alone");
          if (!seen_port[0]) fail("masked flip: no corrected output at port set A");
          if (!ls_status.corr_b || ls_status.corr_a)
            fail("masked flip: the record does not name the checker's correction alone");
        end
        pass();
      end
      if (cycles >= max_cycles)
        fail($sformatf("watchdog: not done after %0d core cycles", max_cycles));
      if (flip_at >= 0 && !flip_done && cycles == flip_at) begin
        flip_done = 1'b1;
        fork
          flip_checker_reg();
        join_none
        trigger_cycle = cycles;
      end
      if (flip_rob_at >= 0 && cycles == flip_rob_at) begin
        fork
          flip_checker_rob();
        join_none
        trigger_cycle = cycles;
      end
      if (selftest_at >= 0 && cycles == selftest_at) begin
        ls_selftest <= 1'b1;
        trigger_cycle = cycles;
      end
      if (mode_change_at >= 0 && cycles == mode_change_at) begin
        lock_mode <= !lock_mode;
        trigger_cycle = cycles;
      end
      if (!reset_done && reset_at > 0 && cycles == reset_at) begin
        reset_done = 1'b1;
        $display("INFO reset under traffic at core cycle %0d: re-running the program", cycles);
        rst_n <= 1'b0;
        repeat (ResetCycles) @(posedge clk);
        if (gen_port[0].u_axi.load_image(image) < 0) fail("cannot reload the image");
        if (split && gen_port[1].u_axi.load_image(image_b) < 0) fail("cannot reload image B");
        rst_n <= 1'b1;
      end
    end
  end

endmodule
