// tb_elm_dcache_ecc: directed test of the D-cache error handling of the architecture's error
// table (parameter CfgSel: 0 Application, 1 Management). Faults are injected by forcing the
// write data of the next array write of a chosen line (as the safety unit's injection CSRs
// will: one or two bits of the next write), into a data bank at the fill write or into the
// tag entry written by the fill. Cases, each on its own line: single-bit data error (load gets
// the corrected row, corrected record, the row is scrubbed); double-bit error in a clean line
// (load replayed, line invalidated and refilled, the load gets the right data, corrected
// record); double-bit error in a dirty line (load answered with ecc_double for the precise
// cause 19, uncorrected record); the same line evicted, snooped by a clean and used by an
// atomic (uncorrected records; the snoop and the write-back carry the line as read; the
// atomic answers ecc_err); an atomic on a clean line with a double error (refill, right
// data); tag parity errors in clean and dirty lines (corrected and uncorrected records, the
// line dropped and refilled); two errors in one cycle on two load pipes (both on err_all_o).
// Ends with "PASS tb_elm_dcache_ecc" or "FAIL tb_elm_dcache_ecc: reason".
module tb_elm_dcache_ecc #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;
  import elm_isa_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned Ways = Cfg.DcacheWays;
  localparam int unsigned RowW = 144;
  localparam logic [PaddrW-1:0] Base = 56'h0000_0000_8000_0000;

  typedef logic [PaddrW-1:0] addr_t;
  typedef logic [RowBytes*8-1:0] row_t;
  typedef logic [LineBytes*8-1:0] line_t;

  // Line n: set 5 + n, tag n (distinct sets keep the cases apart); evictors share a set
  function automatic addr_t line_addr(input int unsigned n, input int unsigned tag);
    int unsigned s = n + 5;
    return Base + addr_t'(tag) * 4096 + addr_t'(s) * 64;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  elm_dc_ld_req_t [NP-1:0]          ld_req;
  elm_dc_ld_tag_t [NP-1:0]          ld_tag;
  elm_dc_ld_rsp_t [NP-1:0]          ld_rsp;
  elm_dc_refill_t                   refill;
  logic                             st_valid;
  elm_dc_st_req_t                   st_req;
  logic                             st_ready;
  logic                             st_idle;
  logic                             rf_valid;
  elm_biu_req_t                     rf_req;
  logic                             rf_ready;
  elm_biu_rsp_t                     rf_rsp;
  logic                             wb_valid;
  elm_biu_req_t                     wb_req;
  logic                             wb_ready;
  elm_biu_rsp_t                     wb_rsp;
  logic           [DcaNumPorts-1:0] dca_valid;
  elm_dca_req_t   [DcaNumPorts-1:0] dca_req;
  logic           [DcaNumPorts-1:0] dca_ready;
  elm_dca_rsp_t   [DcaNumPorts-1:0] dca_rsp;
  elm_snoop_req_t                   sn_req;
  elm_snoop_rsp_t                   sn_rsp;
  logic                             ic_inv_valid;
  logic           [PaddrW-1:LineOffW] ic_inv_line;
  logic                             lsu_sn_valid;
  logic           [PaddrW-1:LineOffW] lsu_sn_line;
  elm_err_event_t                   err_ev;
  logic                             bus_irq;
  elm_err_event_t [NP:0]            err_all;

  elm_dcache #(
      .Cfg        (Cfg),
      .snoop_req_t(elm_snoop_req_t),
      .snoop_rsp_t(elm_snoop_rsp_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ld_req_i          (ld_req),
      .ld_tag_i          (ld_tag),
      .ld_rsp_o          (ld_rsp),
      .refill_o          (refill),
      // The next-page translation of the prefetcher is not exercised here (top level)
      .ld_vpage_i        ('0),
      .pf_xlat_valid_o   (),
      .pf_xlat_vaddr_o   (),
      .pf_xlat_ready_i   (1'b0),
      .pf_xlat_rsp_valid_i(1'b0),
      .pf_xlat_rsp_ok_i  (1'b0),
      .pf_xlat_rsp_page_i('0),
      .pf_xlat_flush_i   (1'b0),
      .st_valid_i        (st_valid),
      .st_req_i          (st_req),
      .st_ready_o        (st_ready),
      .st_idle_o         (st_idle),
      .refill_req_valid_o(rf_valid),
      .refill_req_o      (rf_req),
      .refill_req_ready_i(rf_ready),
      .refill_rsp_i      (rf_rsp),
      .wb_req_valid_o    (wb_valid),
      .wb_req_o          (wb_req),
      .wb_req_ready_i    (wb_ready),
      .wb_rsp_i          (wb_rsp),
      .dca_req_valid_i   (dca_valid),
      .dca_req_i         (dca_req),
      .dca_req_ready_o   (dca_ready),
      .dca_rsp_o         (dca_rsp),
      .resv_clear_i      (1'b0),
      .snoop_req_i       (sn_req),
      .snoop_rsp_o       (sn_rsp),
      .ic_inv_valid_o    (ic_inv_valid),
      .ic_inv_line_o     (ic_inv_line),
      .ic_inv_ready_i    (1'b1),
      .lsu_snoop_valid_o (lsu_sn_valid),
      .lsu_snoop_line_o  (lsu_sn_line),
      .inj_tag_i         ('0),
      .inj_data_i        ('0),
      .inj_done_o        (),
      .pf_issue_o        (),
      .bus_err_irq_o     (bus_irq),
      .err_o             (err_ev),
      .err_all_o         (err_all)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned errors;
  longint      cyc;

  function automatic void fail(input string msg);
    if (errors < 30) $display("ERROR tb_elm_dcache_ecc @cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Memory (L2) with a BIU model: refills from memory, write-backs into memory
  // ---------------------------------------------------------------------------------------------
  line_t mem[addr_t];
  line_t last_wb_data;
  addr_t err_line = '1;  // refills of this line answer SLVERR
  int unsigned n_irq;
  addr_t last_wb_addr;
  int unsigned n_rf;
  int unsigned n_wb;

  function automatic line_t mem_line(input addr_t a);
    addr_t la = {a[PaddrW-1:6], 6'd0};
    line_t v;
    if (!mem.exists(la)) begin
      for (int k = 0; k < 16; k++) v[32*k+:32] = $urandom();
      mem[la] = v;
    end
    return mem[la];
  endfunction

  typedef struct {
    int unsigned tag;
    int unsigned crit;
    int unsigned sent;
    longint      due;
    line_t       data;
    bit          err;
  } rf_t;
  rf_t rf_q[$];
  int unsigned wb_tag_q[$];

  always @(posedge clk) begin
    rf_t e;
    if (rst_n) begin
      cyc <= cyc + 1;
      if (rf_valid && rf_ready) begin
        e.tag  = int'(rf_req.tag);
        e.crit = int'(rf_req.addr[5:4]);
        e.sent = 0;
        e.due  = cyc + 4;
        e.data = mem_line(rf_req.addr);
        e.err  = (rf_req.addr[PaddrW-1:6] == err_line[PaddrW-1:6]);
        rf_q.push_back(e);
        n_rf++;
      end
      if (wb_valid && wb_ready) begin
        mem[wb_req.addr] = wb_req.wdata;
        last_wb_data = wb_req.wdata;
        last_wb_addr = wb_req.addr;
        wb_tag_q.push_back(int'(wb_req.tag));
        n_wb++;
      end
      rf_rsp <= '0;
      if (rf_q.size() != 0 && rf_q[0].due <= cyc) begin
        rf_rsp.valid <= 1'b1;
        rf_rsp.tag <= 4'(rf_q[0].tag);
        rf_rsp.beat <= 2'(rf_q[0].crit + rf_q[0].sent);
        rf_rsp.last <= (rf_q[0].sent == 3);
        rf_rsp.data <= rf_q[0].data[128*((rf_q[0].crit+rf_q[0].sent)%4)+:128];
        rf_rsp.err <= rf_q[0].err ? BusSlvErr : BusOkay;
        rf_q[0].sent++;
        if (rf_q[0].sent == 4) void'(rf_q.pop_front());
      end
      wb_rsp <= '0;
      if (wb_tag_q.size() != 0) begin
        wb_rsp.valid <= 1'b1;
        wb_rsp.tag <= 4'(wb_tag_q.pop_front());
        wb_rsp.last <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error events seen
  // ---------------------------------------------------------------------------------------------
  elm_err_event_t ev_q[$];
  int unsigned    n_two;  // cycles with two events on err_all_o

  always @(posedge clk) begin
    int unsigned n;
    if (rst_n) begin
      n = 0;
      for (int i = 0; i <= NP; i++) begin
        if (err_all[i].valid) begin
          ev_q.push_back(err_all[i]);
          n++;
        end
      end
      if (n >= 2) n_two++;
      if (bus_irq) n_irq++;
      if (err_ev.valid && n == 0) fail("err_o event missing from err_all_o");
    end
  end

  // Expect one event of the source and severity for the line (and no other) since the last call
  task automatic expect_ev(input string what, input elm_err_src_e src, input elm_err_sev_e sev,
                           input addr_t line);
    bit found;
    repeat (4) @(posedge clk);
    found = 1'b0;
    foreach (ev_q[i]) begin
      if (ev_q[i].src == src && ev_q[i].sev == sev &&
          ev_q[i].addr[PaddrW-1:6] == line[PaddrW-1:6]) begin
        found = 1'b1;
      end else begin
        fail($sformatf(
             "%s: unexpected event src %0d sev %0d addr %h",
             what,
             ev_q[i].src,
             ev_q[i].sev,
             ev_q[i].addr
             ));
      end
    end
    if (!found) fail($sformatf("%s: no event src %0d sev %0d for line %h", what, src, sev, line));
    ev_q.delete();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Fault injection: flip bits of the next fill write of a line (data bank or tag entry)
  // ---------------------------------------------------------------------------------------------
  addr_t          inj_line;
  int             inj_bank;  // -1: the tag entry
  logic [RowW-1:0] inj_mask;
  bit             inj_armed;

  logic [3:0][RowW-1:0] fw_data;
  logic [PaddrW-PageOffW+2:0] fw_entry;

  always @(negedge clk) begin
    if (inj_armed && int'(u_dut.u_ctrl.u_line.state_q) == 4 &&
        u_dut.u_ctrl.fill_line_q == inj_line[PaddrW-1:6]) begin
      inj_armed = 1'b0;
      if (inj_bank >= 0) begin
        fw_data = u_dut.u_pipe.d_wdata;
        fw_data[inj_bank] = fw_data[inj_bank] ^ inj_mask;
        force u_dut.u_pipe.d_wdata = fw_data;
      end else begin
        fw_entry = u_dut.u_pipe.u_tags.wr_entry;
        fw_entry[3] = !fw_entry[3];
        force u_dut.u_pipe.u_tags.wr_entry = fw_entry;
      end
      @(negedge clk);
      release u_dut.u_pipe.d_wdata;
      release u_dut.u_pipe.u_tags.wr_entry;
    end
  end

  task automatic arm(input addr_t line, input int bank, input logic [RowW-1:0] mask);
    inj_line  = line;
    inj_bank  = bank;
    inj_mask  = mask;
    inj_armed = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------------------------
  // One load on pipe p, replayed on nack; returns the row and the response flags
  task automatic load(input int p, input addr_t a, output row_t data, output bit single,
                      output bit dbl, output int unsigned nacks);
    bit done;
    nacks = 0;
    done  = 1'b0;
    while (!done) begin
      @(negedge clk);
      ld_req[p].valid = 1'b1;
      ld_req[p].vidx  = a[PageOffW-1:0];
      @(negedge clk);
      ld_req[p].valid = 1'b0;
      @(negedge clk);
      ld_tag[p].valid     = 1'b1;
      ld_tag[p].paddr     = a;
      ld_tag[p].cacheable = 1'b1;
      ld_tag[p].ldq_idx   = '0;
      @(posedge clk);
      single = ld_rsp[p].ecc_single;
      dbl    = ld_rsp[p].ecc_double;
      if (ld_rsp[p].hit) begin
        data = ld_rsp[p].data;
        done = 1'b1;
      end else if (ld_rsp[p].miss_ok) begin
        automatic logic [2:0] id = ld_rsp[p].mshr_id;
        do @(posedge clk); while (!(refill.valid && refill.mshr_id == id && refill.beat == a[5:4]));
        data = refill.data;
        done = 1'b1;
      end else begin
        nacks++;
        if (nacks > 50) begin
          fail($sformatf("load %h nacked 50 times", a));
          done = 1'b1;
        end
      end
      @(negedge clk);
      ld_tag[p].valid = 1'b0;
      repeat (2) @(negedge clk);
    end
  endtask

  task automatic store(input addr_t a, input row_t data, input logic [15:0] be);
    line_t l;
    @(negedge clk);
    st_req.paddr = a;
    st_req.data  = data;
    st_req.be    = be;
    st_valid     = 1'b1;
    do @(posedge clk); while (!st_ready);
    @(negedge clk);
    st_valid = 1'b0;
  endtask

  task automatic wait_idle();
    repeat (4) @(posedge clk);
    while (!st_idle || rf_q.size() != 0 || rf_valid || wb_valid) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  function automatic row_t row_of(input line_t l, input addr_t a);
    return l[128*a[5:4]+:128];
  endfunction

  task automatic snoop(input elm_snoop_op_e op, input addr_t a, output elm_snoop_cr_t cr,
                       output line_t cd);
    @(negedge clk);
    sn_req.ac_valid     = 1'b1;
    sn_req.ac.op        = op;
    sn_req.ac.line_addr = (AxiAddrW - 6)'(a >> 6);
    sn_req.cr_ready     = 1'b1;
    sn_req.cd_ready     = 1'b1;
    do @(posedge clk); while (!sn_rsp.ac_ready);
    @(negedge clk);
    sn_req.ac_valid = 1'b0;
    do @(posedge clk); while (!sn_rsp.cr_valid);
    cr = sn_rsp.cr;
    if (cr.data_follows) begin
      for (int b = 0; b < 4; b++) begin
        do @(posedge clk); while (!sn_rsp.cd_valid);
        cd[128*b+:128] = sn_rsp.cd.data;
      end
    end
  endtask

  task automatic atomic(input elm_dca_req_t q, output elm_dca_rsp_t r);
    @(negedge clk);
    dca_req[0]   = q;
    dca_valid[0] = 1'b1;
    do @(posedge clk); while (!dca_ready[0]);
    @(negedge clk);
    dca_valid[0] = 1'b0;
    do @(posedge clk); while (!dca_rsp[0].valid);
    r = dca_rsp[0];
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------------
  localparam logic [RowW-1:0] OneBit = 144'h1 << 17;
  localparam logic [RowW-1:0] TwoBits = (144'h1 << 3) | (144'h1 << 40);
  localparam logic [RowW-1:0] TwoBitsHi = (144'h1 << 75) | (144'h1 << 99);

  initial begin
    row_t          d;
    row_t          d2;
    bit            s1;
    bit            db;
    bit            s1b;
    bit            dbb;
    int unsigned   nk;
    int unsigned   nkb;
    int unsigned   rf0;
    addr_t         a;
    addr_t         b;
    elm_snoop_cr_t cr;
    line_t         cd;
    elm_dca_req_t  q;
    elm_dca_rsp_t  r;
    row_t          sd;
    errors   = 0;
    cyc      = 0;
    n_two    = 0;
    rst_n    = 1'b0;
    ld_req   = '0;
    ld_tag   = '0;
    st_valid = 1'b0;
    st_req   = '0;
    rf_rsp   = '0;
    wb_rsp   = '0;
    sn_req   = '0;
    dca_valid = '0;
    dca_req  = '0;
    inj_armed = 1'b0;
    rf_ready = 1'b1;
    wb_ready = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // 1. Single-bit error in a clean line: corrected data, corrected record, scrubbed
    a = line_addr(0, 1) + 16;
    arm(a, 1, OneBit);
    load(0, a, d, s1, db, nk);  // the refill itself is served from the line buffer
    wait_idle();
    ev_q.delete();
    load(0, a, d, s1, db, nk);
    if (d != row_of(mem_line(a), a) || !s1 || db) begin
      fail($sformatf(
           "single: data %h single %0b double %0b, memory %h", d, s1, db, row_of(mem_line(a), a)));
    end
    expect_ev("single", ErrSrcDcData, SevCorrected, a);
    wait_idle();
    load(0, a, d, s1, db, nk);
    if (s1 || d != row_of(mem_line(a), a)) fail("single: the row was not scrubbed");

    // 2. Double-bit error in a clean line: replay, invalidate, refill, right data
    a = line_addr(1, 1) + 32;
    arm(a, 2, TwoBits);
    load(0, a, d, s1, db, nk);
    wait_idle();
    ev_q.delete();
    rf0 = n_rf;
    load(0, a, d, s1, db, nk);
    if (d != row_of(mem_line(a), a) || s1 || db || nk == 0 || n_rf == rf0) begin
      fail($sformatf(
           "double clean: data %h single %0b double %0b nacks %0d refills %0d",
           d,
           s1,
           db,
           nk,
           n_rf - rf0
           ));
    end
    expect_ev("double clean", ErrSrcDcData, SevCorrected, a);

    // 3. Double-bit error in a dirty line: ecc_double (cause 19 in the LSU), uncorrected record
    a = line_addr(2, 1);
    sd = {4{32'h5a5a_0001}};
    arm(a, 0, TwoBitsHi);
    store(a, sd, 16'h00ff);  // store miss: merged into the fill, the line is Dirty
    wait_idle();
    ev_q.delete();
    load(0, a, d, s1, db, nk);
    if (!db) fail("double dirty: no ecc_double on the load");
    expect_ev("double dirty", ErrSrcDcData, SevUncorrected, a);

    // 3a. A clean snoop reads the uncorrectable dirty line: uncorrected record, CD as read
    snoop(SnoopClean, a, cr, cd);
    if (!cr.hit || !cr.dirty || !cr.data_follows) begin
      fail($sformatf(
           "snoop of the bad line: hit %0b dirty %0b data %0b", cr.hit, cr.dirty, cr.data_follows));
    end
    expect_ev("snoop of an uncorrectable line", ErrSrcDcData, SevUncorrected, a);

    // 3b. An atomic on a dirty line with an uncorrectable error: ecc_err, nothing written
    b = line_addr(3, 1);
    sd = {4{32'h0bad_0bad}};
    arm(b, 1, TwoBits);
    store(b + 16, sd, 16'hffff);
    wait_idle();
    ev_q.delete();
    q = '0;
    q.op = DcaAmo;
    q.amo_op = F5AmoAdd;
    q.size = 2'd3;
    q.paddr = b + 16;
    q.wdata = 64'd1;
    atomic(q, r);
    if (!r.ecc_err) fail("atomic on an uncorrectable dirty line: no ecc_err");
    expect_ev("atomic on an uncorrectable dirty line", ErrSrcDcData, SevUncorrected, b);

    // 3c. An atomic on a clean line with a double error: refilled, right data
    b = line_addr(4, 1);
    arm(b, 3, TwoBits);
    load(0, b + 48, d, s1, db, nk);
    wait_idle();
    ev_q.delete();
    q.paddr = b + 48;
    q.wdata = 64'd5;
    atomic(q, r);
    if (r.ecc_err || r.bus_err || r.rdata != mem_line(b) [128*3+:64]) begin
      fail($sformatf(
           "atomic on a clean double-error line: ecc %0b rdata %h, memory %h",
           r.ecc_err,
           r.rdata,
           mem_line(
               b
           ) [128*3+:64]
           ));
    end
    expect_ev("atomic on a clean double-error line", ErrSrcDcData, SevCorrected, b);

    // 3d. Eviction of a dirty line with an uncorrectable error: uncorrected record, the
    // write-back carries the line as read
    a = line_addr(9, 1);
    arm(a, 2, TwoBits);
    store(a + 32, {4{32'h3c3c_3c3c}}, 16'hff00);
    wait_idle();
    ev_q.delete();
    for (int t = 2; t < 2 + Ways + 1; t++) load(0, line_addr(9, t), d, s1, db, nk);
    wait_idle();
    if (last_wb_addr != a)
      fail($sformatf("eviction: last write-back %h, line %h", last_wb_addr, a));
    expect_ev("eviction of an uncorrectable line", ErrSrcDcData, SevUncorrected, a);

    // 4. Tag parity error in a clean line: corrected record, dropped, refilled
    a = line_addr(5, 1) + 16;
    arm(a, -1, '0);
    load(0, a, d, s1, db, nk);
    wait_idle();
    ev_q.delete();
    rf0 = n_rf;
    load(0, a, d, s1, db, nk);
    if (d != row_of(mem_line(a), a) || nk == 0 || n_rf == rf0) begin
      fail($sformatf("tag parity clean: data %h nacks %0d refills %0d", d, nk, n_rf - rf0));
    end
    expect_ev("tag parity clean", ErrSrcDcTag, SevCorrected, a);

    // 5. Tag parity error in a dirty line: uncorrected record (the dirty data is lost)
    a = line_addr(6, 1);
    arm(a, -1, '0);
    store(a, {4{32'h7777_0000}}, 16'h000f);
    wait_idle();
    ev_q.delete();
    load(0, a, d, s1, db, nk);
    expect_ev("tag parity dirty", ErrSrcDcTag, SevUncorrected, a);

    // 6. Two errors in one cycle on two pipes: both events on err_all_o
    if (NP > 1) begin
      a = line_addr(7, 1);
      b = line_addr(8, 1) + 16;
      arm(a, 0, OneBit);
      load(0, a, d, s1, db, nk);
      wait_idle();
      arm(b, 1, OneBit);
      load(1, b, d, s1, db, nk);
      wait_idle();
      ev_q.delete();
      n_two = 0;
      fork
        load(0, a, d, s1, db, nk);
        load(1, b, d2, s1b, dbb, nkb);
      join
      if (n_two == 0) fail("two errors in one cycle did not both reach err_all_o");
      ev_q.delete();
    end

    // 7. A committed store whose refill fails twice: lost, uncorrected record, interrupt
    a = line_addr(10, 1);
    err_line = a;
    ev_q.delete();
    n_irq = 0;
    store(a + 8, {4{32'hdead_beef}}, 16'h0f00);
    wait_idle();
    err_line = '1;
    if (n_irq != 1) fail($sformatf("lost store: %0d bus-error interrupt pulses", n_irq));
    begin
      bit seen_retry;
      bit seen_lost;
      seen_retry = 1'b0;
      seen_lost  = 1'b0;
      foreach (ev_q[i]) begin
        if (ev_q[i].src == ErrSrcBusRead && ev_q[i].sev == SevCorrected) seen_retry = 1'b1;
        else if (ev_q[i].src == ErrSrcBusRead && ev_q[i].sev == SevUncorrected) seen_lost = 1'b1;
        else fail($sformatf("lost store: unexpected event src %0d", ev_q[i].src));
      end
      if (!seen_retry || !seen_lost) fail("lost store: retry or loss record missing");
      ev_q.delete();
    end
    load(0, a + 8, d, s1, db, nk);
    if (d != row_of(mem_line(a), a + 8)) fail("lost store: the line does not hold memory's data");

    repeat (20) @(posedge clk);
    if (n_irq != 1) fail("bus-error interrupt without a lost store");
    $display("tb_elm_dcache_ecc: %0d refills, %0d write-backs", n_rf, n_wb);
    if (errors == 0) $display("PASS tb_elm_dcache_ecc");
    else $display("FAIL tb_elm_dcache_ecc: %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("FAIL tb_elm_dcache_ecc: watchdog");
    $finish;
  end

endmodule
