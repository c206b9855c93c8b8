// tb_elm_fpu: unit test of elm_fpu against vectors of the reference model (gen_vectors.py,
// written from the IEEE 754 and RISC-V specifications). Both ports issue back to back (with
// random bubbles); FpDiv/FpSqrt vectors go to port P1 whenever the divide/sqrt unit is free.
// Random branch resolutions (mispredicts and correct resolutions on random checkpoints) and
// flushes kill uops in flight from the next cycle on (the FPU registers the kill; a correct
// resolution clears its bit at once); the test keeps its own copy of each uop's branch mask,
// expects a response exactly at its fixed latency (P0 4, P1 3, divide 2 cycles after the grant)
// when it is still live, expects none when killed, and issues a killed vector again later. The
// divide write-slot grant is withheld at random. Data, fflags, tag and branch mask are
// compared bit for bit; every response of P0 and P1 must have been announced by fma_tag_o /
// misc_tag_o in the cycle before, and an announced one missing only after a kill. Plusargs:
// +vectors=FILE (required), +seed=N, +ports=MASK (bit n
// loads the vectors of port n; default all three).
// Ends with "PASS tb_elm_fpu" or "FAIL tb_elm_fpu".
module tb_elm_fpu;
  import elm_pkg::*;

  parameter int unsigned CfgSel = 0;
  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;

  localparam longint LatFma = 4;
  localparam longint LatMisc = 3;
  localparam longint LatDivGnt = 2;
  localparam longint MaxCycles = 4000000;
  localparam int unsigned NumPorts = 3;
  localparam int unsigned TagW = RobIdxW + 1 + PregW;

  typedef struct {
    int unsigned port;
    elm_fp_op_e  op;
    logic        dbl;
    logic        word;
    logic [2:0]  rm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] data;
    logic [4:0]  flags;
  } vec_t;

  // A uop in flight: vector index, due cycle (0 for divides: set by the grant), own mask
  typedef struct {
    int unsigned  idx;
    int unsigned  port;
    longint       due;
    elm_br_mask_t mask;
  } live_t;

  logic           clk;
  logic           rst_n;
  elm_fpu_req_t   fma_req;
  elm_fpu_rsp_t   fma_rsp;
  elm_fpu_req_t   misc_req;
  elm_fpu_rsp_t   misc_rsp;
  logic           div_busy;
  elm_wakeup_t    div_wb_req;
  logic           div_wb_gnt;
  elm_fpu_rsp_t   div_rsp;
  elm_br_update_t br_update;
  logic           flush;
  elm_wakeup_t    fma_tag;
  elm_wakeup_t    misc_tag;

  elm_fpu #(
      .Cfg  (Cfg),
      .req_t(elm_fpu_req_t),
      .rsp_t(elm_fpu_rsp_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fma_req_i   (fma_req),
      .fma_rsp_o   (fma_rsp),
      .fma_tag_o   (fma_tag),
      .misc_req_i  (misc_req),
      .misc_rsp_o  (misc_rsp),
      .misc_tag_o  (misc_tag),
      .div_busy_o  (div_busy),
      .div_wb_req_o(div_wb_req),
      .div_wb_gnt_i(div_wb_gnt),
      .div_rsp_o   (div_rsp),
      .br_update_i (br_update),
      .flush_i     (flush)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  vec_t        vecs[$];
  int unsigned todo[NumPorts][$];
  live_t       live[$];
  int unsigned errors;
  int unsigned checked[NumPorts];
  int unsigned killed;
  longint      cyc;
  longint      gnt_cyc;
  logic        div_live;

  function automatic logic [TagW-1:0] tag_of(int unsigned idx);
    return TagW'(idx);
  endfunction

  task automatic load_vectors(string path, int unsigned ports);
    int fd;
    int n;
    int unsigned port;
    int unsigned op;
    int unsigned dbl;
    int unsigned word;
    int unsigned rm;
    int unsigned fl;
    vec_t v;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_elm_fpu: cannot open %s", path);
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h\n", port, op, dbl, word, rm, v.a, v.b, v.c,
                  v.data, fl);
      if (n != 10) begin
        if (n > 0) begin
          $display("FAIL tb_elm_fpu: unparsed vector line %0d", vecs.size() + 1);
          $finish;
        end
        break;
      end
      v.port  = port;
      v.op    = elm_fp_op_e'(op);
      v.dbl   = dbl[0];
      v.word  = word[0];
      v.rm    = rm[2:0];
      v.flags = fl[4:0];
      if (ports[port]) begin
        vecs.push_back(v);
        todo[port].push_back(vecs.size() - 1);
      end
    end
    $fclose(fd);
  endtask

  function automatic elm_fpu_req_t make_req(int unsigned idx, elm_br_mask_t mask);
    elm_fpu_req_t r;
    logic [TagW-1:0] t;
    t = tag_of(idx);
    r = '0;
    r.valid = 1'b1;
    r.op = vecs[idx].op;
    r.fp_double = vecs[idx].dbl;
    r.word = vecs[idx].word;
    r.rm = vecs[idx].rm;
    r.a = vecs[idx].a;
    r.b = vecs[idx].b;
    r.c = vecs[idx].c;
    r.pdst = t[PregW-1:0];
    r.rob_idx = t[TagW-1:PregW];
    r.pdst_fp = idx[0];
    r.br_mask = mask;
    return r;
  endfunction

  function automatic elm_br_mask_t rand_mask();
    elm_br_mask_t m;
    for (int unsigned i = 0; i < MaxCheckpoints; i++) begin
      m[i] = ($urandom_range(99) < 20);
    end
    return m;
  endfunction

  // Checks one response against the live uop it names; returns its live index or -1.
  task automatic check_rsp(int unsigned port, elm_fpu_rsp_t r);
    int found;
    int unsigned idx;
    found = -1;
    foreach (live[i]) begin
      if (live[i].port == port && tag_of(live[i].idx) == {r.rob_idx, r.pdst}) begin
        found = i;
      end
    end
    if (found < 0) begin
      errors++;
      $display("ERROR cycle %0d port %0d: response for no live uop (tag %h)", cyc, port, {
               r.rob_idx, r.pdst});
      return;
    end
    idx = live[found].idx;
    if (live[found].due != cyc) begin
      errors++;
      $display("ERROR cycle %0d port %0d vector %0d: response due in cycle %0d", cyc, port, idx,
               live[found].due);
    end
    if (r.data !== vecs[idx].data || r.fflags !== vecs[idx].flags ||
        r.br_mask !== live[found].mask || r.pdst_fp !== idx[0]) begin
      errors++;
      $display("ERROR vector %0d op %s dbl %0d word %0d rm %0d a %h b %h c %h", idx,
               vecs[idx].op.name(), vecs[idx].dbl, vecs[idx].word, vecs[idx].rm, vecs[idx].a,
               vecs[idx].b, vecs[idx].c);
      $display("  got %h/%h mask %h, expected %h/%h mask %h", r.data, r.fflags, r.br_mask,
               vecs[idx].data, vecs[idx].flags, live[found].mask);
    end
    checked[port]++;
    if (port == 2) begin
      div_live = 1'b0;
    end
    live.delete(found);
  endtask

  initial begin
    string path;
    int unsigned seed;
    int unsigned ports;
    int unsigned total;
    logic bu_valid;
    logic bu_mis;
    int unsigned bu_ckpt;
    logic kill_all;  // the kill of the previous cycle, applied in this one
    logic kill_mis;
    int unsigned kill_ckpt;
    elm_wakeup_t fma_tag_q;
    elm_wakeup_t misc_tag_q;
    kill_all = 1'b0;
    kill_mis = 1'b0;
    kill_ckpt = 0;
    fma_tag_q = '0;
    misc_tag_q = '0;
    errors   = 0;
    killed   = 0;
    cyc      = 0;
    gnt_cyc  = -100;
    div_live = 1'b0;
    foreach (checked[i]) checked[i] = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL tb_elm_fpu: +vectors=FILE missing");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ports=%d", ports)) ports = 7;
    void'($urandom(seed));
    load_vectors(path, ports);
    total = vecs.size();
    $display("tb_elm_fpu: %0d vectors (P0 %0d, P1 %0d, divide/sqrt %0d)", total, todo[0].size(),
             todo[1].size(), todo[2].size());
    if (total == 0) begin
      $display("FAIL tb_elm_fpu: no vectors");
      $finish;
    end

    rst_n      = 1'b0;
    fma_req    = '0;
    misc_req   = '0;
    div_wb_gnt = 1'b0;
    br_update  = '0;
    flush      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while ((todo[0].size() + todo[1].size() + todo[2].size() + live.size()) != 0) begin
      @(negedge clk);
      cyc++;
      if (cyc > MaxCycles) begin
        $display("FAIL tb_elm_fpu: time-out with %0d uops left", live.size());
        $finish;
      end
      // Branch resolution and flush of this cycle
      bu_valid = ($urandom_range(99) < 10);
      bu_mis = ($urandom_range(99) < 35);
      bu_ckpt = $urandom_range(MaxCheckpoints - 1);
      br_update = '0;
      br_update.valid = bu_valid;
      br_update.mispredict = bu_mis;
      br_update.ckpt = elm_ckpt_t'(bu_ckpt);
      flush = ($urandom_range(999) < 2);

      // Requests
      fma_req  = '0;
      misc_req = '0;
      if (todo[0].size() != 0 && $urandom_range(99) < 92) begin
        live_t l;
        l.idx  = todo[0].pop_front();
        l.port = 0;
        l.due  = cyc + LatFma;
        l.mask = rand_mask();
        fma_req = make_req(l.idx, l.mask);
        live.push_back(l);
      end
      if (todo[2].size() != 0 && !div_busy && !div_live && $urandom_range(99) < 40) begin
        live_t l;
        l.idx  = todo[2].pop_front();
        l.port = 2;
        l.due  = 0;
        l.mask = rand_mask();
        misc_req = make_req(l.idx, l.mask);
        live.push_back(l);
        div_live = 1'b1;
      end else if (todo[1].size() != 0 && $urandom_range(99) < 92) begin
        live_t l;
        l.idx  = todo[1].pop_front();
        l.port = 1;
        l.due  = cyc + LatMisc;
        l.mask = rand_mask();
        misc_req = make_req(l.idx, l.mask);
        live.push_back(l);
      end

      // Kill of the previous cycle and clear of this one in the test's copy of the masks (the
      // request cycle included)
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (kill_all || (kill_mis && live[i].mask[kill_ckpt])) begin
          todo[live[i].port].push_back(live[i].idx);
          if (live[i].port == 2) div_live = 1'b0;
          live.delete(i);
          killed++;
        end else if (bu_valid && !bu_mis) begin
          live[i].mask[bu_ckpt] = 1'b0;
        end
      end

      #1;
      // Write-slot grant, withheld at random
      div_wb_gnt = div_wb_req.valid && ($urandom_range(99) < 45);
      if (div_wb_gnt) begin
        gnt_cyc = cyc;
        foreach (live[i]) begin
          if (live[i].port == 2) live[i].due = cyc + LatDivGnt;
        end
      end
      #1;
      // Next-cycle tags: a P0 or P1 response with an FP destination was announced
      if ((fma_rsp.valid && fma_rsp.pdst_fp) != fma_tag_q.valid && !(kill_all || kill_mis) ||
          (fma_rsp.valid && fma_rsp.pdst_fp && (!fma_tag_q.valid ||
          (fma_tag_q.pdst != fma_rsp.pdst)))) begin
        errors++;
        $display("ERROR cycle %0d: P0 response %0b/%h, tag of the cycle before %0b/%h", cyc,
                 fma_rsp.valid, fma_rsp.pdst, fma_tag_q.valid, fma_tag_q.pdst);
      end
      if ((misc_rsp.valid && misc_rsp.pdst_fp) != misc_tag_q.valid && !(kill_all || kill_mis) ||
          (misc_rsp.valid && misc_rsp.pdst_fp && (!misc_tag_q.valid ||
          (misc_tag_q.pdst != misc_rsp.pdst)))) begin
        errors++;
        $display("ERROR cycle %0d: P1 response %0b/%h, tag of the cycle before %0b/%h", cyc,
                 misc_rsp.valid, misc_rsp.pdst, misc_tag_q.valid, misc_tag_q.pdst);
      end
      fma_tag_q  = fma_tag;
      misc_tag_q = misc_tag;
      kill_all   = flush;
      kill_mis   = bu_valid && bu_mis;
      kill_ckpt  = bu_ckpt;
      if (fma_rsp.valid) check_rsp(0, fma_rsp);
      if (misc_rsp.valid) check_rsp(1, misc_rsp);
      if (div_rsp.valid) check_rsp(2, div_rsp);
      foreach (live[i]) begin
        if (live[i].due == cyc) begin
          errors++;
          $display("ERROR cycle %0d: no response for vector %0d (port %0d)", cyc, live[i].idx,
                   live[i].port);
        end
      end
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (live[i].due == cyc) begin
          if (live[i].port == 2) div_live = 1'b0;
          live.delete(i);
        end
      end
      if (errors > 20) begin
        $display("FAIL tb_elm_fpu: too many errors");
        $finish;
      end
    end
    repeat (8) @(negedge clk);
    if (div_busy) begin
      errors++;
      $display("ERROR: divide/sqrt unit busy at the end");
    end
    $display("tb_elm_fpu: checked P0 %0d, P1 %0d, divide/sqrt %0d; %0d kills re-issued; %0d cycles",
             checked[0], checked[1], checked[2], killed, cyc);
    if (errors == 0 && (checked[0] + checked[1] + checked[2]) == total) begin
      $display("PASS tb_elm_fpu");
    end else begin
      $display("FAIL tb_elm_fpu: %0d errors", errors);
    end
    $finish;
  end

endmodule
