// tb_elm_dcache_atomic: unit test of the D-cache atomic ports (parameter CfgSel: 0 Application,
// 1 Management). Load pipes idle. Address range: 2 sets x 12 tags (lines evict often).
// Drivers: both atomic ports (random DcaRead, DcaLr, DcaSc, DcaAmo of every funct5, DcaCas,
// words and dwords), committed stores to lines without an atomic in flight, resv_clear_i
// pulses, a BIU model (random latency and ready; refills critical row first; write-backs
// update memory when taken) with optional bus errors, and an L2 snoop agent that invalidates
// or cleans a line and, after an invalidation, writes new data to it in memory.
// Reference model written here from the port's definition: the architectural memory (stores
// in acceptance order, every atomic applied at its response) and the LR reservation (set by
// an LR response, cleared by an SC, resv_clear_i and every invalidation the cache reports on
// lsu_snoop; an invalidating snoop of the agent clears it too). Checks: every response's
// rdata, fail and bus_err; one response per request, in order per port; SC success exactly
// when the model holds the reservation; a snoop to a line reserved by a fresh LR is answered
// only after the SC or the hold bound (directed phase); final image after a clean of every
// line. Ends with "PASS tb_elm_dcache_atomic" or "FAIL tb_elm_dcache_atomic: reason".
module tb_elm_dcache_atomic #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;
  import elm_isa_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned NumTags = 12;
  localparam int unsigned NumSets = 2;
  localparam int unsigned NumLines = NumTags * NumSets;
  localparam int unsigned HoldBound = 128;  // ResvHoldCycles of elm_dcache_atomic
  localparam int unsigned Ops = 3000;
  localparam logic [PaddrW-1:0] Base = 56'h0000_0000_8000_0000;

  typedef logic [PaddrW-1:0] addr_t;
  typedef logic [LineBytes*8-1:0] line_t;

  function automatic addr_t line_addr(input int unsigned li);
    int unsigned t = li / NumSets;
    int unsigned s = (li % NumSets) * 21;
    return Base + addr_t'(t) * 4096 + addr_t'(s) * 64;
  endfunction

  function automatic int line_idx(input addr_t a);
    int s;
    s = (a[11:6] == 6'd0) ? 0 : ((a[11:6] == 6'd21) ? 1 : -1);
    if (s < 0 || a[PaddrW-1:16] != Base[PaddrW-1:16] || int'(a[15:12]) >= int'(NumTags)) begin
      return -1;
    end
    return int'(a[15:12]) * NumSets + s;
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
  logic                             resv_clear;
  elm_snoop_req_t                   sn_req;
  elm_snoop_rsp_t                   sn_rsp;
  logic                             ic_inv_valid;
  logic           [PaddrW-1:LineOffW] ic_inv_line;
  logic                             lsu_sn_valid;
  logic           [PaddrW-1:LineOffW] lsu_sn_line;
  elm_err_event_t                   err_ev;

  assign ld_req = '0;
  assign ld_tag = '0;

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
      .resv_clear_i      (resv_clear),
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
      .bus_err_irq_o     (),
      .err_o             (err_ev),
      .err_all_o         ()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned errors;
  longint      cyc;

  function automatic void fail(input string msg);
    if (errors < 30) $display("ERROR tb_elm_dcache_atomic @cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model: architectural memory (bytes of every line), memory behind the cache
  // ---------------------------------------------------------------------------------------------
  line_t arch   [NumLines];
  line_t mem_img[NumLines];
  bit    err_line[NumLines];  // the BIU answers refills of this line with SLVERR
  bit    resv_valid;
  int    resv_li;

  function automatic logic [63:0] rd64(input addr_t a);
    int li = line_idx(a);
    return arch[li][64*a[5:3]+:64];
  endfunction

  function automatic void wr_bytes(input addr_t a, input logic [63:0] v, input int unsigned n);
    int li = line_idx(a);
    for (int unsigned k = 0; k < n; k++) arch[li][8*(int'(a[5:0])+k)+:8] = v[8*k+:8];
  endfunction

  function automatic logic [63:0] sext_w(input logic [31:0] w);
    return {{32{w[31]}}, w};
  endfunction

  // Expected response and memory effect of one operation on the model (independent of the
  // design: the ISA's definitions of LR, SC and the AMOs)
  function automatic void model_op(input elm_dca_req_t q, output logic [63:0] rdata,
                                   output bit fail_o);
    logic [63:0] m;
    logic [63:0] o;
    logic [63:0] r;
    bit          w;
    bit          wr;
    w      = (q.size == 2'd2);
    m      = w ? sext_w(q.paddr[2] ? rd64(q.paddr)[63:32] : rd64(q.paddr)[31:0]) : rd64(q.paddr);
    o      = w ? sext_w(q.wdata[31:0]) : q.wdata;
    rdata  = m;
    fail_o = 1'b0;
    wr     = 1'b0;
    r      = o;
    case (q.op)
      DcaLr: begin
        resv_valid = 1'b1;
        resv_li    = line_idx(q.paddr);
      end
      DcaSc: begin
        rdata  = 64'd0;
        fail_o = !(resv_valid && resv_li == line_idx(q.paddr));
        wr     = !fail_o;
        resv_valid = 1'b0;
      end
      DcaAmo: begin
        wr = 1'b1;
        case (q.amo_op)
          F5AmoSwap: r = o;
          F5AmoAdd:  r = m + o;
          F5AmoXor:  r = m ^ o;
          F5AmoAnd:  r = m & o;
          F5AmoOr:   r = m | o;
          F5AmoMin:  r = ($signed(m) < $signed(o)) ? m : o;
          F5AmoMax:  r = ($signed(m) > $signed(o)) ? m : o;
          F5AmoMinu: r = (w ? (m[31:0] < o[31:0]) : (m < o)) ? m : o;
          F5AmoMaxu: r = (w ? (m[31:0] > o[31:0]) : (m > o)) ? m : o;
          default:   r = m;
        endcase
      end
      DcaCas: begin
        fail_o = w ? (m[31:0] != q.cmp[31:0]) : (m != q.cmp);
        wr     = !fail_o;
      end
      default: ;
    endcase
    if (wr) wr_bytes(q.paddr, r, w ? 4 : 8);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // BIU model
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    int          li;
    int unsigned crit;
    int unsigned tag;
    longint      due;
    bit          err;
    line_t       data;
  } rf_t;
  typedef struct {
    int unsigned tag;
    longint      due;
  } wbr_t;

  rf_t  rf_q[$];
  wbr_t wb_q[$];
  int unsigned rf_beat;
  int unsigned n_wb;
  int unsigned n_rf;

  // ---------------------------------------------------------------------------------------------
  // Snoop agent
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    AgIdle,
    AgCr,
    AgCd
  } ag_state_e;
  ag_state_e     ag_state;
  elm_snoop_op_e ag_op;
  int            ag_li;
  int unsigned   ag_beat;
  line_t         ag_cd;
  longint        ag_start;
  longint        ag_cr_cyc;
  bit            ag_dirty;
  int unsigned   n_snoop;
  bit            ac_taken;

  // ---------------------------------------------------------------------------------------------
  // Atomic port drivers
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    elm_dca_req_t req;
    longint       cyc;
  } pend_t;
  pend_t       pend[DcaNumPorts][$];
  bit          busy_line[NumLines];
  int unsigned n_rsp;
  int unsigned n_sc_ok;
  int unsigned n_sc_fail;
  int unsigned n_cas_fail;
  int unsigned n_bus_err;
  int unsigned n_mb_wait;
  bit          rand_on;
  bit          snoops_on;
  bit          stores_on;
  bit          sc_bias;  // issue LR/SC pairs on port 0

  function automatic elm_dca_req_t rnd_req(input int port);
    elm_dca_req_t q;
    int unsigned  k;
    int           li;
    logic [4:0]   f5[9] = '{F5AmoSwap, F5AmoAdd, F5AmoXor, F5AmoAnd, F5AmoOr, F5AmoMin,
                            F5AmoMax, F5AmoMinu, F5AmoMaxu};
    q        = '0;
    li       = $urandom_range(NumLines - 1);
    q.size   = ($urandom_range(1) == 0) ? 2'd2 : 2'd3;
    q.paddr  = line_addr(li) + addr_t'($urandom_range(15) * 4);
    if (q.size == 2'd3) q.paddr[2] = 1'b0;
    q.wdata = {$urandom(), $urandom()};
    if ($urandom_range(3) == 0) q.wdata = 64'hffff_ffff_8000_0000 + 64'($urandom_range(3));
    q.client = 2'($urandom_range(3));
    k        = $urandom_range(9);
    if (port == 1) begin
      q.op   = (k < 6) ? DcaRead : DcaCas;
      q.size = 2'd3;
      q.paddr[2] = 1'b0;
    end else if (sc_bias && resv_valid && k < 5) begin
      q.op = DcaSc;
      q.paddr = line_addr(resv_li) + addr_t'($urandom_range(7) * 8);
    end else begin
      q.op = (k < 2) ? DcaLr : ((k < 4) ? DcaSc : ((k < 8) ? DcaAmo : DcaCas));
    end
    q.amo_op = f5[$urandom_range(8)];
    if (q.op == DcaCas) begin
      // Half of the compares expect the current value
      q.cmp = rd64(q.paddr);
      if (q.size == 2'd2 && q.paddr[2]) q.cmp = {32'd0, q.cmp[63:32]};
      if ($urandom_range(1) == 0) q.cmp = q.cmp ^ 64'h1;
    end
    return q;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clocked model
  // ---------------------------------------------------------------------------------------------
  elm_dca_req_t cur[DcaNumPorts];
  bit           cur_v[DcaNumPorts];

  always @(posedge clk) begin
    logic [63:0] er;
    bit          ef;
    pend_t       pe;
    int          li;
    rf_t         rq;
    wbr_t        wq;
    if (rst_n) begin
      cyc <= cyc + 1;
      if (err_ev.valid)
        fail($sformatf("error event src %0d without an injected fault", err_ev.src));
      // ---- responses (checked against the model in response order) ----
      for (int p = 0; p < DcaNumPorts; p++) begin
        if (dca_rsp[p].valid) begin
          n_rsp++;
          if (pend[p].size() == 0) begin
            fail($sformatf("port %0d: response without a request", p));
          end else begin
            pe = pend[p].pop_front();
            li = line_idx(pe.req.paddr);
            busy_line[li] = 1'b0;
            if (dca_rsp[p].client != pe.req.client) fail($sformatf("port %0d: client tag", p));
            if (err_line[li]) begin
              if (!dca_rsp[p].bus_err) begin
                fail($sformatf("port %0d addr %h: no bus_err on a failing line", p, pe.req.paddr));
              end
              n_bus_err++;
              if (pe.req.op == DcaSc) resv_valid = 1'b0;
            end else if (dca_rsp[p].bus_err || dca_rsp[p].ecc_err) begin
              fail($sformatf(
                   "port %0d addr %h: bus_err %0b ecc_err %0b",
                   p,
                   pe.req.paddr,
                   dca_rsp[p].bus_err,
                   dca_rsp[p].ecc_err
                   ));
            end else begin
              model_op(pe.req, er, ef);
              if (pe.req.op == DcaSc) begin
                if (ef) n_sc_fail++;
                else n_sc_ok++;
              end
              if (pe.req.op == DcaCas && ef) n_cas_fail++;
              if (dca_rsp[p].fail != ef || (pe.req.op != DcaSc && dca_rsp[p].rdata != er)) begin
                fail($sformatf(
                     "port %0d op %0d f5 %b size %0d addr %h: rdata %h fail %0b, model %h %0b",
                     p,
                     pe.req.op,
                     pe.req.amo_op,
                     pe.req.size,
                     pe.req.paddr,
                     dca_rsp[p].rdata,
                     dca_rsp[p].fail,
                     er,
                     ef
                     ));
              end
            end
          end
        end
      end
      // ---- reservation losses reported by the cache (after the responses of the cycle: an
      // operation's outcome was decided in the cycle before its response) ----
      if (lsu_sn_valid && resv_valid && line_addr(resv_li) == {lsu_sn_line, 6'd0}) begin
        resv_valid = 1'b0;
      end
      if (resv_clear) resv_valid = 1'b0;
      // ---- requests ----
      for (int p = 0; p < DcaNumPorts; p++) begin
        if (dca_valid[p] && dca_ready[p]) begin
          pe.req = dca_req[p];
          pe.cyc = cyc;
          pend[p].push_back(pe);
          cur_v[p] = 1'b0;
        end
      end
      // ---- stores (applied at acceptance) ----
      if (st_valid && st_ready) begin
        li = line_idx(st_req.paddr);
        for (int k = 0; k < RowBytes; k++) begin
          if (st_req.be[k]) arch[li][8*(16*int'(st_req.paddr[5:4])+k)+:8] = st_req.data[8*k+:8];
        end
      end
      // ---- BIU: refill requests and beats ----
      if (rf_valid && rf_ready) begin
        rq.li   = line_idx(rf_req.addr);
        rq.crit = int'(rf_req.addr[5:4]);
        rq.tag  = int'(rf_req.tag);
        rq.due  = cyc + longint'($urandom_range(12, 2));
        rq.err  = err_line[rq.li];
        rq.data = mem_img[rq.li];
        rf_q.push_back(rq);
        n_rf++;
      end
      if (wb_valid && wb_ready) begin
        li = line_idx(wb_req.addr);
        mem_img[li] = wb_req.wdata;
        wq.tag = int'(wb_req.tag);
        wq.due = cyc + longint'($urandom_range(20, 2));
        wb_q.push_back(wq);
        n_wb++;
      end
      // ---- snoop agent: AC, CR and CD ----
      if (sn_req.ac_valid && sn_rsp.ac_ready) ac_taken = 1'b1;
      if (sn_rsp.cr_valid && sn_req.cr_ready) begin
        ag_cr_cyc = cyc;
        ag_dirty  = sn_rsp.cr.dirty;
        if (sn_rsp.cr.data_follows) begin
          ag_state = AgCd;
          ag_beat  = 0;
        end else begin
          ag_state = AgIdle;
        end
        if (ag_state == AgIdle) snoop_end();
      end
      if (sn_rsp.cd_valid && sn_req.cd_ready) begin
        ag_cd[128*ag_beat+:128] = sn_rsp.cd.data;
        ag_beat++;
        if (ag_beat == 4) begin
          mem_img[ag_li] = ag_cd;
          ag_state = AgIdle;
          snoop_end();
        end
      end
    end
  end

  // After the snoop: an invalidated line takes new data written by the second agent
  function automatic void snoop_end();
    n_snoop++;
    if (ag_op != SnoopClean) begin
      if (resv_valid && resv_li == ag_li) resv_valid = 1'b0;
      if (ag_op == SnoopInv) mem_img[ag_li] = arch[ag_li];
      for (int k = 0; k < 16; k++) mem_img[ag_li][32*k+:32] = $urandom();
      arch[ag_li] = mem_img[ag_li];
    end
    busy_line[ag_li] = 1'b0;
  endfunction

  // Drive the BIU responses and the ready signals (before the edge)
  always @(negedge clk) begin
    rf_rsp   = '0;
    wb_rsp   = '0;
    rf_ready = ($urandom_range(3) != 0);
    wb_ready = ($urandom_range(3) != 0);
    if (rf_q.size() != 0 && rf_q[0].due <= cyc) begin
      rf_rsp.valid = 1'b1;
      rf_rsp.tag   = 4'(rf_q[0].tag);
      rf_rsp.beat  = 2'(rf_q[0].crit + rf_beat);
      rf_rsp.data  = rf_q[0].data[128*(int'(rf_rsp.beat))+:128];
      rf_rsp.last  = (rf_beat == 3);
      rf_rsp.err   = rf_q[0].err ? BusSlvErr : BusOkay;
      rf_beat++;
      if (rf_beat == 4) begin
        rf_beat = 0;
        void'(rf_q.pop_front());
      end
    end
    if (wb_q.size() != 0 && wb_q[0].due <= cyc) begin
      wb_rsp.valid = 1'b1;
      wb_rsp.tag   = 4'(wb_q[0].tag);
      wb_rsp.last  = 1'b1;
      void'(wb_q.pop_front());
    end
    sn_req.cr_ready = ($urandom_range(2) != 0);
    sn_req.cd_ready = ($urandom_range(2) != 0);
    if (ac_taken) sn_req.ac_valid = 1'b0;
    ac_taken = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  task automatic issue(input int p, input elm_dca_req_t q);
    @(negedge clk);
    dca_req[p]   = q;
    dca_valid[p] = 1'b1;
    busy_line[line_idx(q.paddr)] = 1'b1;
    do @(posedge clk); while (!dca_ready[p]);
    @(negedge clk);
    dca_valid[p] = 1'b0;
  endtask

  task automatic wait_idle(input int p);
    int unsigned n = 0;
    while (pend[p].size() != 0 || dca_valid[p]) begin
      @(posedge clk);
      n++;
      if (n > 5000) begin
        fail($sformatf("port %0d: no response in 5000 cycles", p));
        return;
      end
    end
  endtask

  // Called at a falling edge
  task automatic snoop(input elm_snoop_op_e op, input int li);
    sn_req.ac.op        = op;
    sn_req.ac.line_addr = (AxiAddrW - 6)'(line_addr(li) >> 6);
    sn_req.ac_valid     = 1'b1;
    ag_op    = op;
    ag_li    = li;
    ag_state = AgCr;
    ag_start = cyc;
    busy_line[li] = 1'b1;
  endtask

  task automatic wait_snoop();
    int unsigned n = 0;
    while (ag_state != AgIdle) begin
      @(posedge clk);
      n++;
      if (n > 5000) begin
        fail("snoop not answered in 5000 cycles");
        return;
      end
    end
  endtask

  task automatic port_loop(input int p);
    elm_dca_req_t q;
    for (int i = 0; i < Ops; i++) begin
      do q = rnd_req(p); while (busy_line[line_idx(q.paddr)]);
      // CAS compare values are read from the model at issue; nothing else writes the line
      // while its operation is in flight
      busy_line[line_idx(q.paddr)] = 1'b1;
      issue(p, q);
      wait_idle(p);
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  task automatic store_loop();
    elm_dc_st_req_t st;
    int li;
    while (stores_on) begin
      @(negedge clk);
      if (ag_state == AgIdle && $urandom_range(3) == 0) begin
        li = $urandom_range(NumLines - 1);
        if (!busy_line[li]) begin
          busy_line[li] = 1'b1;
          st.paddr = line_addr(li) + addr_t'($urandom_range(3) * 16);
          st.data  = {$urandom(), $urandom(), $urandom(), $urandom()};
          st.be    = 16'($urandom());
          st_req   = st;
          st_valid = 1'b1;
          do @(posedge clk); while (!st_ready);
          @(negedge clk);
          st_valid = 1'b0;
          busy_line[li] = 1'b0;
        end
      end
    end
  endtask

  task automatic snoop_loop();
    int li;
    elm_snoop_op_e op;
    while (snoops_on) begin
      repeat ($urandom_range(40, 5)) @(negedge clk);
      li = $urandom_range(NumLines - 1);
      // Only with no store in the merge buffer: a store taken before an invalidation would be
      // performed after it, on the new data
      if (!busy_line[li] && !(resv_valid && resv_li == li) && st_idle && !st_valid) begin
        op = elm_snoop_op_e'($urandom_range(2));
        snoop(op, li);
        wait_snoop();
      end
    end
  endtask

  // Directed: LR then a snoop invalidation of the line: held for the bound unless the SC comes
  task automatic hold_test(input bit with_sc);
    elm_dca_req_t q;
    longint       t_lr;
    q        = '0;
    q.op     = DcaLr;
    q.size   = 2'd3;
    q.paddr  = line_addr(3) + 8;
    issue(0, q);
    wait_idle(0);
    t_lr = cyc;
    @(negedge clk);
    snoop(SnoopInv, 3);
    repeat (20) @(negedge clk);
    if (ag_state == AgIdle) fail("snoop to a freshly reserved line answered within 20 cycles");
    if (with_sc) begin
      q.op    = DcaSc;
      q.wdata = 64'h1234_5678_9abc_def0;
      issue(0, q);
      wait_idle(0);
      if (n_sc_ok == 0) fail("SC within the hold window failed");
      wait_snoop();
    end else begin
      wait_snoop();
      if (ag_cr_cyc - t_lr < longint'(HoldBound) - 4 ||
          ag_cr_cyc - t_lr > longint'(HoldBound) + 40) begin
        fail($sformatf("snoop held %0d cycles after the LR, bound %0d", ag_cr_cyc - t_lr, HoldBound
             ));
      end
      q.op = DcaSc;
      issue(0, q);
      wait_idle(0);
    end
  endtask

  // Directed: atomic on a line whose refill returns a bus error
  task automatic bus_err_test();
    elm_dca_req_t q;
    q        = '0;
    q.op     = DcaAmo;
    q.amo_op = F5AmoAdd;
    q.size   = 2'd3;
    q.paddr  = line_addr(5);
    q.wdata  = 64'd7;
    // Evict line 5 first: clean-invalidate it, then make its refills fail
    @(negedge clk);
    snoop(SnoopCleanInv, 5);
    wait_snoop();
    err_line[5] = 1'b1;
    issue(0, q);
    wait_idle(0);
    issue(1, q);
    wait_idle(1);
    err_line[5] = 1'b0;
    issue(0, q);
    wait_idle(0);
  endtask

  // Clean every line and compare memory with the model
  task automatic final_check();
    for (int li = 0; li < NumLines; li++) begin
      @(negedge clk);
      snoop(SnoopClean, li);
      wait_snoop();
    end
    repeat (60) @(negedge clk);
    for (int li = 0; li < NumLines; li++) begin
      if (mem_img[li] != arch[li]) begin
        fail($sformatf("line %0d: memory %h, model %h", li, mem_img[li], arch[li]));
      end
    end
  endtask

  initial begin
    errors   = 0;
    cyc      = 0;
    rst_n    = 1'b0;
    dca_valid = '0;
    dca_req  = '0;
    resv_clear = 1'b0;
    st_valid = 1'b0;
    st_req   = '0;
    sn_req   = '0;
    ag_state = AgIdle;
    rf_beat  = 0;
    resv_valid = 1'b0;
    for (int li = 0; li < NumLines; li++) begin
      for (int k = 0; k < 16; k++) mem_img[li][32*k+:32] = $urandom();
      arch[li]      = mem_img[li];
      err_line[li]  = 1'b0;
      busy_line[li] = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    // Directed phases
    hold_test(1'b1);
    hold_test(1'b0);
    bus_err_test();
    // Random phase: both ports, stores and snoops
    stores_on = 1'b1;
    snoops_on = 1'b1;
    sc_bias   = 1'b1;
    fork
      store_loop();
      snoop_loop();
      begin
        while (stores_on) begin
          repeat ($urandom_range(200, 20)) @(negedge clk);
          resv_clear = 1'b1;
          @(negedge clk);
          resv_clear = 1'b0;
        end
      end
    join_none
    fork
      port_loop(0);
      port_loop(1);
    join
    stores_on = 1'b0;
    snoops_on = 1'b0;
    repeat (100) @(negedge clk);
    wait_snoop();
    final_check();
    $display("tb_elm_dcache_atomic: %0d responses, SC %0d ok %0d failed, CAS %0d failed, %0d bus",
             n_rsp, n_sc_ok, n_sc_fail, n_cas_fail, n_bus_err);
    $display("tb_elm_dcache_atomic: %0d refills, %0d write-backs, %0d snoops", n_rf, n_wb, n_snoop);
    if (n_sc_ok < 20 || n_sc_fail < 20 || n_cas_fail < 20 || n_bus_err < 2) begin
      fail("too few SC successes, SC failures, CAS failures or bus errors");
    end
    if (errors == 0) $display("PASS tb_elm_dcache_atomic");
    else $display("FAIL tb_elm_dcache_atomic: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_elm_dcache_atomic: watchdog");
    $finish;
  end

endmodule
