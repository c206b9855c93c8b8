// tb_elm_iq_src: test of one issue-queue entry source (rtl/issue/elm_iq_src), two address
// pipes, four wakeup tags, four late-cancel tags. Expected values come from the issue
// chapter (Load speculation and replay, late cancel), written here as a model of the
// source: a source allocated in cycle t is not ready in t+1 when a late cancel of t+1 (the
// withdrawals of t, registered) names its register and the source reads a register of that
// class; a wakeup of t+1 still makes it ready in t+2; in any cycle a mask bit of age three
// whose pipe's registered load cancel is set makes it not ready; a not-ready source takes the
// next wakeup of its register with that wakeup's mask. Directed cases first (late cancel,
// late cancel with a wakeup of the same cycle, a source that does not read the class, a late
// cancel after the first cycle, another register), then 20,000 random cycles against the
// model. Inputs are driven after the rising edge, outputs checked before the next one.
module tb_elm_iq_src;
  import elm_pkg::*;

  localparam int unsigned NumPipes = 2;
  localparam int unsigned NumWb = 4;
  localparam int unsigned NumLc = 4;
  localparam int unsigned SpecW = LdShadow * NumPipes;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Seed = 32'h5eed_0105;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  elm_preg_t                        preg;
  logic                             alloc;
  logic                             alloc_rdy;
  logic      [SpecW-1:0]            alloc_spec;
  logic      [NumWb-1:0]            wk_valid;
  elm_preg_t [NumWb-1:0]            wk_pdst;
  logic      [NumWb-1:0][SpecW-1:0] wk_spec;
  logic      [NumPipes-1:0]         ldc;
  logic                             lc_need;
  logic      [NumLc-1:0]            lc_valid;
  elm_preg_t [NumLc-1:0]            lc_pdst;
  logic                             rdy;
  logic      [SpecW-1:0]            spec;

  elm_iq_src #(
      .NumWb   (NumWb),
      .NumPipes(NumPipes),
      .NumLc   (NumLc)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .preg_i      (preg),
      .alloc_i     (alloc),
      .alloc_rdy_i (alloc_rdy),
      .alloc_spec_i(alloc_spec),
      .wk_valid_i  (wk_valid),
      .wk_pdst_i   (wk_pdst),
      .wk_spec_i   (wk_spec),
      .ldc_i       (ldc),
      .lc_need_i   (lc_need),
      .lc_valid_i  (lc_valid),
      .lc_pdst_i   (lc_pdst),
      .rdy_o       (rdy),
      .spec_o      (spec)
  );

  always #5 clk = !clk;

  // Model state
  bit               m_rdy;
  bit   [SpecW-1:0] m_spec;
  bit               m_new;
  int unsigned      n_checks;
  int unsigned      n_late;
  int unsigned      n_late_wk;
  int unsigned      n_cancel;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_iq_src: %s", msg);
    $fatal(1);
  endtask

  function automatic bit [SpecW-1:0] aged(input bit [SpecW-1:0] m);
    bit [SpecW-1:0] a = '0;
    for (int p = 0; p < NumPipes; p++) begin
      for (int g = 1; g < LdShadow; g++) a[p*LdShadow+g] = m[p*LdShadow+g-1];
    end
    return a;
  endfunction

  function automatic bit model_ready(output bit late);
    bit hit = 1'b0;
    bit cancel = 1'b0;
    for (int c = 0; c < NumLc; c++) hit |= lc_valid[c] && (lc_pdst[c] == preg);
    for (int p = 0; p < NumPipes; p++) cancel |= m_spec[p*LdShadow+LdShadow-1] && ldc[p];
    late = m_new && lc_need && hit;
    return m_rdy && !cancel && !late;
  endfunction

  // Check this cycle's outputs against the model, then advance the model by the cycle.
  task automatic check_and_step(input string what);
    bit late;
    bit exp_rdy;
    bit wk_hit;
    bit [SpecW-1:0] wk_m;
    exp_rdy = model_ready(late);
    n_checks++;
    if (late && m_rdy) n_late++;
    if (rdy !== exp_rdy) fail($sformatf("%s: rdy_o %b, expected %b", what, rdy, exp_rdy));
    if (spec !== m_spec) fail($sformatf("%s: spec_o %b, expected %b", what, spec, m_spec));
    wk_hit = 1'b0;
    wk_m = '0;
    for (int w = 0; w < NumWb; w++) begin
      if (wk_valid[w] && (wk_pdst[w] == preg)) begin
        wk_hit = 1'b1;
        wk_m |= wk_spec[w];
      end
    end
    if (late && m_rdy && wk_hit) n_late_wk++;
    if (m_rdy && !exp_rdy && !late) n_cancel++;
    if (alloc) begin
      m_rdy  = alloc_rdy;
      m_spec = alloc_spec;
      m_new  = 1'b1;
    end else begin
      m_new = 1'b0;
      if (exp_rdy) begin
        m_spec = aged(m_spec);
      end else if (wk_hit) begin
        m_rdy  = 1'b1;
        m_spec = wk_m;
      end else begin
        m_rdy  = 1'b0;
        m_spec = '0;
      end
    end
  endtask

  task automatic idle_inputs();
    alloc      = 1'b0;
    alloc_rdy  = 1'b0;
    alloc_spec = '0;
    wk_valid   = '0;
    wk_pdst    = '0;
    wk_spec    = '0;
    ldc        = '0;
    lc_valid   = '0;
    lc_pdst    = '0;
  endtask

  // One cycle: inputs are set by the caller after the rising edge; check before the next.
  task automatic cycle(input string what);
    #4;
    check_and_step(what);
    @(posedge clk);
    #1;
  endtask

  task automatic do_alloc(input elm_preg_t r, input bit need);
    idle_inputs();
    preg      = r;
    lc_need   = need;
    alloc     = 1'b1;
    alloc_rdy = 1'b1;
    cycle("allocation");
    idle_inputs();
  endtask


  // A directed cycle: rdy_o must also equal the value the chapter gives for the case.
  task automatic cycle_exp(input bit e, input string what);
    #4;
    if (rdy !== e) fail($sformatf("%s: rdy_o %b, expected %b (directed)", what, rdy, e));
    check_and_step(what);
    @(posedge clk);
    #1;
  endtask

  initial begin
    void'($urandom(Seed));
    n_checks  = 0;
    n_late    = 0;
    n_late_wk = 0;
    n_cancel  = 0;
    idle_inputs();
    preg    = 7'd5;
    lc_need = 1'b1;
    m_rdy   = 1'b0;
    m_spec  = '0;
    m_new   = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;

    // 1. Late cancel in the first cycle after allocation: not ready, waits for a wakeup
    do_alloc(7'd9, 1'b1);
    lc_valid[2] = 1'b1;
    lc_pdst[2]  = 7'd9;
    cycle_exp(1'b0, "late cancel");
    idle_inputs();
    cycle_exp(1'b0, "after late cancel, no wakeup");
    wk_valid[1] = 1'b1;
    wk_pdst[1]  = 7'd9;
    cycle_exp(1'b0, "wakeup after late cancel");
    idle_inputs();
    cycle_exp(1'b1, "ready after the wakeup");

    // 2. Late cancel and a wakeup of the same cycle: ready in the next cycle
    do_alloc(7'd17, 1'b1);
    lc_valid[0] = 1'b1;
    lc_pdst[0]  = 7'd17;
    wk_valid[3] = 1'b1;
    wk_pdst[3]  = 7'd17;
    cycle_exp(1'b0, "late cancel with wakeup");
    idle_inputs();
    cycle_exp(1'b1, "woken after the late cancel");

    // 3. A source that does not read a register of the cancels' class ignores them
    do_alloc(7'd17, 1'b0);
    lc_valid[1] = 1'b1;
    lc_pdst[1]  = 7'd17;
    cycle_exp(1'b1, "late cancel of another class");

    // 4. Only the first cycle after allocation takes a late cancel
    do_alloc(7'd33, 1'b1);
    cycle_exp(1'b1, "first cycle, no cancel");
    lc_valid[3] = 1'b1;
    lc_pdst[3]  = 7'd33;
    cycle_exp(1'b1, "late cancel in the second cycle");

    // 5. A late cancel of another register
    do_alloc(7'd40, 1'b1);
    lc_valid[0] = 1'b1;
    lc_pdst[0]  = 7'd41;
    cycle_exp(1'b1, "late cancel of another register");

    // 6. A load cancel of a mask bit of age three in the first cycle after allocation
    idle_inputs();
    preg       = 7'd50;
    lc_need    = 1'b1;
    alloc      = 1'b1;
    alloc_rdy  = 1'b1;
    alloc_spec = '0;
    alloc_spec[LdShadow-1] = 1'b1;  // pipe 0, age three
    cycle("allocation with a speculative mask");
    idle_inputs();
    ldc[0] = 1'b1;
    cycle_exp(1'b0, "load cancel of age three");
    idle_inputs();
    cycle_exp(1'b0, "after the load cancel");

    // Random: allocations, wakeups (some of the source's register), load cancels, late
    // cancels (often of the source's register) in every mix
    for (int unsigned n = 0; n < Cycles; n++) begin
      idle_inputs();
      alloc = ($urandom_range(9) == 0);
      if (alloc) begin
        preg      = elm_preg_t'($urandom_range(7));
        lc_need   = ($urandom_range(3) != 0);
        alloc_rdy = ($urandom_range(1) == 0);
        alloc_spec = alloc_rdy ? SpecW'($urandom()) : '0;
      end
      for (int w = 0; w < NumWb; w++) begin
        wk_valid[w] = ($urandom_range(5) == 0);
        wk_pdst[w]  = elm_preg_t'($urandom_range(7));
        wk_spec[w]  = ($urandom_range(1) == 0) ? '0 : SpecW'($urandom());
      end
      for (int p = 0; p < NumPipes; p++) ldc[p] = ($urandom_range(3) == 0);
      for (int c = 0; c < NumLc; c++) begin
        lc_valid[c] = ($urandom_range(3) == 0);
        lc_pdst[c]  = elm_preg_t'($urandom_range(7));
      end
      cycle($sformatf("random cycle %0d", n));
    end

    if (n_late < 20) fail($sformatf("only %0d late cancels of a ready source", n_late));
    if (n_late_wk < 5) fail($sformatf("only %0d late cancels with a wakeup", n_late_wk));
    if (n_cancel < 20) fail($sformatf("only %0d load cancels of a ready source", n_cancel));
    $display("INFO checks %0d late cancels %0d (with wakeup %0d) load cancels %0d", n_checks,
             n_late, n_late_wk, n_cancel);
    $display("PASS tb_elm_iq_src");
    $finish;
  end

endmodule
