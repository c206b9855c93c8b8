// tb_elm_dm: unit testbench of the Debug Module. Random DMI sequences (halt, resume, data
// writes, Access Register commands on GPRs, FPRs and CSRs with both sizes, commands that are
// not supported or raise exceptions, busy errors, abstractauto, cmderr clears) against elm_dm
// with elm_dm_hart_model as the hart; every register read is compared with the register-map
// reference model (elm_dm_ref_pkg), and each command's effect on the hart's registers or on
// the data registers with the model's expectation. Prints PASS tb_elm_dm or FAIL with the
// reason; +ops=N random operations (default 400). In reset a request is held on the port:
// req_ready must stay low until the Debug Module is out of reset, and the request is then
// taken (its response is the read of dmcontrol), none lost.
module tb_elm_dm;

  import elm_pkg::*;
  import elm_dbg_pkg::*;
  import elm_dm_ref_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  elm_dmi_req_t     req;
  elm_dmi_rsp_t     rsp;
  logic             core_reset;
  elm_dbg_req_t     dbg_req;
  elm_dbg_rsp_t     dbg_rsp;
  logic             feed_valid;
  logic [31:0]      feed_instr;
  logic             feed_taken;
  logic [1:0][63:0] data;
  elm_dbg_data_wr_t data_wr;

  elm_dm #(
      .Cfg(ElmCfgManagement)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dmi_req_i        (req),
      .dmi_rsp_o        (rsp),
      .core_reset_o     (core_reset),
      .core_reset_busy_i(1'b0),
      .core_unavail_i   (1'b0),
      .dbg_req_o        (dbg_req),
      .dbg_rsp_i        (dbg_rsp),
      .feed_valid_o     (feed_valid),
      .feed_instr_o     (feed_instr),
      .feed_taken_i     (feed_taken),
      .data_o           (data),
      .data_wr_i        (data_wr)
  );

  elm_dm_hart_model u_hart (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dbg_req_i   (dbg_req),
      .dbg_rsp_o   (dbg_rsp),
      .feed_valid_i(feed_valid),
      .feed_instr_i(feed_instr),
      .feed_taken_o(feed_taken),
      .data_i      (data),
      .data_wr_o   (data_wr)
  );

  elm_dm_ref ref_m = new();
  int errors = 0;
  int n_cmds = 0;

  function automatic void fail(string why);
    $display("ERROR tb_elm_dm: %s", why);
    errors++;
  endfunction

  task automatic dmi(input elm_dmi_op_e op, input logic [6:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    logic taken;
    @(negedge clk);
    req = '{req_valid: 1'b1, addr: addr, data: wdata, op: op, rsp_ready: 1'b1};
    do begin
      taken = rsp.req_ready;
      @(negedge clk);
    end while (!taken);
    req.req_valid = 1'b0;
    while (!rsp.rsp_valid) @(negedge clk);
    rdata = rsp.data;
    @(negedge clk);
  endtask

  task automatic wr(input logic [6:0] addr, input logic [31:0] v);
    logic [31:0] unused;
    dmi(DmiOpWrite, addr, v, unused);
  endtask

  // Read and compare with the model
  task automatic rd_check(input logic [6:0] addr, output logic [31:0] v);
    logic [31:0] expv;
    dmi(DmiOpRead, addr, '0, v);
    expv = ref_m.read(addr, u_hart.halted, 1'b0);
    if (v !== expv) fail($sformatf("read 0x%02h: 0x%08h, model 0x%08h", addr, v, expv));
  endtask

  task automatic wait_idle();
    logic [31:0] cs;
    int n = 0;
    do begin
      dmi(DmiOpRead, DmAbstractcs, '0, cs);
      n++;
    end while (cs[12] && n < 1000);
    if (cs[12]) fail("command did not end");
  endtask

  // Expected error of a started command from the hart model's point of view
  function automatic logic [2:0] hart_err(logic [31:0] c);
    logic [11:0] csr = c[11:0];
    if (c[15:12] != 0) return 3'd0;
    if (!u_hart.csr.exists(csr) && csr != CsrDdata0 && csr != CsrDdata1) return 3'd3;
    if (c[16] && csr == 12'hF11) return 3'd3;
    return 3'd0;
  endfunction

  task automatic command(input logic [31:0] c);
    logic [63:0] x_before[32];
    logic [63:0] f_before[32];
    logic [63:0] expv;
    logic [15:0] regno = c[15:0];
    logic size64 = (c[22:20] == 3'd3);
    logic started;
    logic [31:0] v;
    foreach (x_before[i]) x_before[i] = u_hart.x[i];
    foreach (f_before[i]) f_before[i] = u_hart.f[i];
    started = ref_m.write(DmCommand, c, u_hart.halted);
    wr(DmCommand, c);
    wait_idle();
    n_cmds++;
    if (started) begin
      automatic logic [2:0] e = hart_err(c);
      if (e == 0 && !c[16]) begin
        // register read: arg0 gets the value
        if (regno >= RegnoFprFirst) expv = f_before[regno[4:0]];
        else if (regno >= RegnoGprFirst) expv = x_before[regno[4:0]];
        else expv = u_hart.csr[regno[11:0]];
        if (!size64) expv = {32'd0, expv[31:0]};
        ref_m.data[0] = expv[31:0];
        if (size64) ref_m.data[1] = expv[63:32];
      end else if (e == 0) begin
        // register write: the hart's register gets arg0 (32 bits: sign-extended, FPR boxed)
        expv = size64 ? {ref_m.data[1], ref_m.data[0]} : {{32{ref_m.data[0][31]}}, ref_m.data[0]};
        if (regno >= RegnoFprFirst) begin
          if (!size64) expv = {32'hFFFF_FFFF, ref_m.data[0]};
          if (u_hart.f[regno[4:0]] !== expv) fail($sformatf("f%0d not written", regno[4:0]));
        end else if (regno >= RegnoGprFirst) begin
          if (regno[4:0] != 0 && u_hart.x[regno[4:0]] !== expv) begin
            fail($sformatf(
                 "x%0d = 0x%016h after a write of 0x%016h", regno[4:0], u_hart.x[regno[4:0]], expv
                 ));
          end
        end else if (u_hart.csr[regno[11:0]] !== expv) begin
          fail($sformatf("CSR 0x%03h not written", regno[11:0]));
        end
      end
      ref_m.cmd_end(e);
      // s0 and s1 are restored by every sequence
      if (!(c[16] && regno == RegnoGprFirst + 16'd8) && u_hart.x[8] !== x_before[8]) begin
        fail($sformatf("s0 changed by command 0x%08h", c));
      end
    end
    rd_check(DmAbstractcs, v);
  endtask

  // A random Access Register command (mostly legal)
  function automatic logic [31:0] rand_cmd();
    logic [31:0] c = '0;
    int k = $urandom_range(0, 19);
    logic [15:0] regno;
    logic [11:0] csrs[5] = '{12'h340, 12'h300, CsrDscratch0, 12'h5C0, 12'hF11};
    case (k % 4)
      0, 1: regno = RegnoGprFirst + 16'($urandom_range(0, 31));
      2: regno = RegnoFprFirst + 16'($urandom_range(0, 31));
      default: regno = 16'(csrs[$urandom_range(0, 4)]);
    endcase
    c[22:20] = ($urandom_range(0, 3) == 0) ? 3'd2 : 3'd3;
    c[17] = 1'b1;
    c[16] = 1'($urandom_range(0, 1));
    c[15:0] = regno;
    if (k == 17) c[31:24] = 8'd1;  // quick access: not supported
    if (k == 18) c[22:20] = 3'd4;  // 128 bits: not supported
    if (k == 19) c[18] = 1'b1;  // postexec: not supported
    if (k == 16) c[15:0] = 16'hC000;  // beyond the FPRs: not supported
    return c;
  endfunction

  task automatic halt();
    logic [31:0] st;
    int n = 0;
    wr(DmControl, 32'h8000_0001);
    void'(ref_m.write(DmControl, 32'h8000_0001, u_hart.halted));
    do begin
      dmi(DmiOpRead, DmStatus, '0, st);
      n++;
    end while (!st[9] && n < 100);
    if (!st[9]) fail("hart did not halt");
    wr(DmControl, 32'h0000_0001);
    void'(ref_m.write(DmControl, 32'h0000_0001, u_hart.halted));
  endtask

  task automatic resume();
    logic [31:0] st;
    int n = 0;
    void'(ref_m.write(DmControl, 32'h4000_0001, u_hart.halted));
    wr(DmControl, 32'h4000_0001);
    do begin
      dmi(DmiOpRead, DmStatus, '0, st);
      n++;
    end while (!st[17] && n < 100);
    if (!st[17]) fail("no resume ack");
    ref_m.resumeack = 1'b1;
    if (u_hart.halted) fail("hart still halted after resume");
  endtask

  initial begin
    int ops;
    logic [31:0] v;
    if (!$value$plusargs("ops=%d", ops)) ops = 400;
    // A request presented in reset waits: req_ready low in every reset cycle, the request
    // taken after the release (its response arrives), not taken and lost in reset.
    req = '{req_valid: 1'b1, addr: DmControl, data: '0, op: DmiOpRead, rsp_ready: 1'b1};
    for (int c = 0; c < 5; c++) begin
      @(negedge clk);
      if (rsp.req_ready !== 1'b0) fail($sformatf("req_ready high in reset (cycle %0d)", c));
      if (rsp.rsp_valid !== 1'b0) fail("DMI response in reset");
    end
    rst_n = 1'b1;
    begin
      automatic int n = 0;
      while (rsp.req_ready !== 1'b1 && n < 8) begin
        @(negedge clk);
        n++;
      end
      if (rsp.req_ready !== 1'b1) fail("req_ready not raised after the reset");
      @(negedge clk);
      req.req_valid = 1'b0;
      n = 0;
      while (!rsp.rsp_valid && n < 8) begin
        @(negedge clk);
        n++;
      end
      if (!rsp.rsp_valid) fail("the request held through the reset got no response");
      else if (rsp.data !== 32'd0) fail($sformatf("dmcontrol read after reset 0x%08h", rsp.data));
      else $display("INFO tb_elm_dm: request held through reset taken after %0d cycles", n);
    end
    req = '0;
    repeat (3) @(posedge clk);
    // inactive DM: everything reads 0 but dmcontrol
    rd_check(DmStatus, v);
    rd_check(DmControl, v);
    wr(DmControl, 32'h0000_0001);
    void'(ref_m.write(DmControl, 32'h0000_0001, 1'b0));
    rd_check(DmStatus, v);
    rd_check(DmHartinfo, v);
    rd_check(DmAbstractcs, v);
    rd_check(DmHaltsum0, v);
    // a command while running: halt/resume error
    command(32'h0032_1005);
    wr(DmAbstractcs, 32'h0000_0700);
    void'(ref_m.write(DmAbstractcs, 32'h0000_0700, u_hart.halted));
    halt();
    rd_check(DmStatus, v);
    rd_check(DmHaltsum0, v);
    for (int i = 0; i < ops; i++) begin
      automatic int k = $urandom_range(0, 15);
      if (k < 8) begin
        command(rand_cmd());
      end else if (k < 10) begin
        automatic logic [1:0] d = 2'($urandom_range(0, 3));
        automatic logic [31:0] x = $urandom;
        automatic logic started = ref_m.write(DmData0 + 7'(d), x, u_hart.halted);
        wr(DmData0 + 7'(d), x);
        if (started) begin
          wait_idle();
          ref_m.cmd_end(hart_err(ref_m.command));
        end
      end else if (k < 11) begin
        automatic logic [1:0] d = 2'($urandom_range(0, 3));
        rd_check(DmData0 + 7'(d), v);
      end else if (k < 12) begin
        wr(DmAbstractcs, 32'h0000_0700);
        void'(ref_m.write(DmAbstractcs, 32'h0000_0700, u_hart.halted));
      end else if (k < 13) begin
        // busy: a second command while a CSR command runs
        automatic logic [31:0] c = 32'h0032_0340;
        wr(DmAbstractcs, 32'h0000_0700);
        void'(ref_m.write(DmAbstractcs, 32'h0000_0700, u_hart.halted));
        wr(DmCommand, c);
        wr(DmCommand, c);
        wait_idle();
        dmi(DmiOpRead, DmAbstractcs, '0, v);
        if (u_hart.halted && v[10:8] != 3'd1) fail($sformatf("busy: cmderr %0d", v[10:8]));
        ref_m.cmderr = u_hart.halted ? 3'd1 : 3'd4;
        ref_m.command = c;
        if (u_hart.halted) begin
          ref_m.data[0] = u_hart.csr[12'h340][31:0];
          ref_m.data[1] = u_hart.csr[12'h340][63:32];
        end
        rd_check(DmData0, v);
      end else if (k < 14) begin
        if (u_hart.halted) resume();
        else halt();
      end else if (k < 15) begin
        rd_check(DmStatus, v);
        rd_check(DmHaltsum0, v);
      end else if (u_hart.halted) begin
        // autoexecdata[0]: a write of data0 runs the command again (read of x1 into data0)
        automatic logic [31:0] x = $urandom;
        wr(DmAbstractcs, 32'h0000_0700);
        void'(ref_m.write(DmAbstractcs, 32'h0000_0700, u_hart.halted));
        command(32'h0032_1001);
        wr(DmAbstractauto, 32'h0000_0001);
        void'(ref_m.write(DmAbstractauto, 32'h0000_0001, u_hart.halted));
        rd_check(DmAbstractauto, v);
        wr(DmData0, x);
        wait_idle();
        ref_m.data[0] = u_hart.x[1][31:0];
        ref_m.data[1] = u_hart.x[1][63:32];
        // clear autoexec before reading data0 (a read would run the command again)
        wr(DmAbstractauto, 32'h0000_0000);
        void'(ref_m.write(DmAbstractauto, 32'h0000_0000, u_hart.halted));
        rd_check(DmAbstractauto, v);
        rd_check(DmData0, v);
      end
      if (!u_hart.halted && $urandom_range(0, 3) != 0) halt();
    end
    // dmactive low resets the registers
    wr(DmControl, 32'h0000_0000);
    void'(ref_m.write(DmControl, 32'h0000_0000, u_hart.halted));
    ref_m.reset();
    rd_check(DmControl, v);
    rd_check(DmData0, v);
    if (errors == 0 && n_cmds > 0) $display("PASS tb_elm_dm (%0d commands)", n_cmds);
    else $display("FAIL tb_elm_dm: %0d errors", errors);
    $finish;
  end

endmodule
