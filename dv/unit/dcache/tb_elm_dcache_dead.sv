// tb_elm_dcache_dead: loads not wanted at M2 (parameter CfgSel: 0 Application, 1 Management).
// The LSU sends a load's M0 request without the kill of its cycle and drops it at M2 with
// ld_tag_i.valid low. Such a dead load may read the arrays and nothing else: no response, no
// MSHR, no prefetcher training, no error event, no repair. Traffic: live and dead loads on
// every pipe; live loads to the S lines (the only lines a refill may name), dead loads to the
// D lines (sharing the S lines' sets and banks), to the S lines (on refills in flight and on
// lines in the cache) and along a page with one PC and a line stride (the only trained PC);
// committed stores to the S lines; a BIU model (random latency) and snoops of every op on D
// lines, clean and clean-and-invalidate on S lines. Checks: no response to a dead load and
// one to each live one; live hits and refill beats return the model's row (architectural
// memory, written from the accepted stores); no refill of a D line or of the stride page; no
// prefetch while only dead loads carry a PC; snoops of D lines find them absent; no error
// event; final image (after a clean-and-invalidate of every line) equal to the model. Then,
// directed: a single-bit error injected into a fill of an S line is not reported, scrubbed or
// answered for dead loads of its row and is reported with the corrected row for the next live
// load; live loads along a fresh page with the PC issue prefetches (the check above is not
// vacuous). Ends with "PASS tb_elm_dcache_dead" or "FAIL tb_elm_dcache_dead: reason".
module tb_elm_dcache_dead #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned NumTags = 12;  // S and D lines each: 12 tags x 4 sets
  localparam int unsigned NumSets = 4;
  localparam int unsigned NumLines = NumTags * NumSets;
  localparam int unsigned RandCycles = 12000;
  localparam int unsigned WaitLimit = 3000;
  localparam logic [PaddrW-1:0] Base = 56'h0000_0000_8000_0000;
  localparam logic [PaddrW-1:0] DBase = Base + 56'h0001_0000;  // D lines
  localparam logic [PaddrW-1:0] PfDead = Base + 56'h0002_0000;  // stride page (dead)
  localparam logic [PaddrW-1:0] PfLive = Base + 56'h0003_0000;  // stride page (live)
  localparam logic [LdPcW-1:0] StridePc = 12'h2a4;

  typedef logic [PaddrW-1:0] addr_t;
  typedef logic [RowBytes*8-1:0] row_t;

  function automatic int unsigned set_of(input int unsigned s);
    case (s)
      0: return 0;
      1: return 5;
      2: return 37;
      default: return 63;
    endcase
  endfunction

  // S line li: tag li / NumSets, set set_of(li % NumSets); D lines the same at DBase
  function automatic addr_t s_addr(input int unsigned li);
    int unsigned t = li / NumSets;
    return Base + addr_t'(t) * 4096 + addr_t'(set_of(li % NumSets)) * 64;
  endfunction

  function automatic int s_line(input addr_t a);
    int s = -1;
    for (int i = 0; i < NumSets; i++) if (int'(a[11:6]) == int'(set_of(i))) s = i;
    if (s < 0 || a[PaddrW-1:16] != Base[PaddrW-1:16] || int'(a[15:12]) >= int'(NumTags)) begin
      return -1;
    end
    return int'(a[15:12]) * NumSets + s;
  endfunction

  function automatic row_t rnd128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  elm_dc_ld_req_t [NP-1:0]  ld_req;
  elm_dc_ld_tag_t [NP-1:0]  ld_tag;
  elm_dc_ld_rsp_t [NP-1:0]  ld_rsp;
  elm_dc_refill_t           refill;
  logic                     st_valid;
  elm_dc_st_req_t           st_req;
  logic                     st_ready;
  logic                     st_idle;
  logic                     rf_valid;
  elm_biu_req_t             rf_req;
  logic                     rf_ready;
  elm_biu_rsp_t             rf_rsp;
  logic                     wb_valid;
  elm_biu_req_t             wb_req;
  logic                     wb_ready;
  elm_biu_rsp_t             wb_rsp;
  elm_snoop_req_t           sn_req;
  elm_snoop_rsp_t           sn_rsp;
  logic                     ic_inv_valid;
  logic [PaddrW-1:LineOffW] ic_inv_line;
  elm_inj_t                 inj_data;
  logic [1:0]               inj_done;
  logic                     pf_issue;
  elm_err_event_t           err_ev;

  elm_dcache #(
      .Cfg        (Cfg),
      .snoop_req_t(elm_snoop_req_t),
      .snoop_rsp_t(elm_snoop_rsp_t)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ld_req_i           (ld_req),
      .ld_tag_i           (ld_tag),
      .ld_rsp_o           (ld_rsp),
      .refill_o           (refill),
      // No next-page translation: the streams stay in their page
      .ld_vpage_i         ('0),
      .pf_xlat_valid_o    (),
      .pf_xlat_vaddr_o    (),
      .pf_xlat_ready_i    (1'b0),
      .pf_xlat_rsp_valid_i(1'b0),
      .pf_xlat_rsp_ok_i   (1'b0),
      .pf_xlat_rsp_page_i ('0),
      .pf_xlat_flush_i    (1'b0),
      .st_valid_i         (st_valid),
      .st_req_i           (st_req),
      .st_ready_o         (st_ready),
      .st_idle_o          (st_idle),
      .refill_req_valid_o (rf_valid),
      .refill_req_o       (rf_req),
      .refill_req_ready_i (rf_ready),
      .refill_rsp_i       (rf_rsp),
      .wb_req_valid_o     (wb_valid),
      .wb_req_o           (wb_req),
      .wb_req_ready_i     (wb_ready),
      .wb_rsp_i           (wb_rsp),
      .dca_req_valid_i    ('0),
      .dca_req_i          ('0),
      .dca_req_ready_o    (),
      .dca_rsp_o          (),
      .resv_clear_i       (1'b0),
      .snoop_req_i        (sn_req),
      .snoop_rsp_o        (sn_rsp),
      .ic_inv_valid_o     (ic_inv_valid),
      .ic_inv_line_o      (ic_inv_line),
      .ic_inv_ready_i     (1'b1),
      .lsu_snoop_valid_o  (),
      .lsu_snoop_line_o   (),
      .inj_tag_i          ('0),
      .inj_data_i         (inj_data),
      .inj_done_o         (inj_done),
      .pf_issue_o         (pf_issue),
      .bus_err_irq_o      (),
      .err_o              (err_ev),
      .err_all_o          ()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned errors;
  longint      cyc;

  function automatic void fail(input string msg);
    if (errors < 40) $display("ERROR tb_elm_dcache_dead @cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model: memory behind the cache (by row address), architectural memory of the S lines
  // ---------------------------------------------------------------------------------------------
  row_t mem[addr_t];
  row_t arch[NumLines*4];

  function automatic row_t mem_row(input addr_t ra);
    if (!mem.exists(ra)) mem[ra] = rnd128();
    return mem[ra];
  endfunction

  // Row value a live load expects: the S lines' architectural value, else memory
  function automatic row_t exp_row(input addr_t a);
    int li = s_line(a);
    addr_t ra = {a[PaddrW-1:4], 4'h0};
    return (li >= 0) ? arch[li*4+int'(a[5:4])] : mem_row(ra);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    bit          live;
    addr_t       addr;
    bit          pc_valid;
  } ld_t;

  typedef struct {
    int unsigned mshr;
    int unsigned bank;
    row_t        exp;
    row_t        alt;
    bit          has_alt;
    longint      cyc;
  } wait_t;

  ld_t   m0[NP];
  ld_t   m1[NP];
  ld_t   m2[NP];
  wait_t wait_q[$];
  bit    traffic_on;
  bit    dead_phase;  // only dead loads carry a PC: no prefetch may issue
  int unsigned n_live, n_dead, n_hit, n_miss, n_nack, n_dead_s, n_dead_pf, n_st, n_pf;
  int unsigned n_sn_d, n_sn_s, n_cd;
  int unsigned pf_k;  // next line of the dead stride page

  // Directed loads (the sequence task sets them for the next M0)
  bit    dir_valid[NP];
  bit    dir_live[NP];
  addr_t dir_addr[NP];
  bit    dir_pc[NP];
  // Results of the directed part
  int unsigned n_err_single;
  bit          dir_single_seen;

  function automatic ld_t new_load();
    ld_t l;
    int  r;
    l.valid = 1'b1;
    l.live = ($urandom_range(1, 0) == 1);
    l.pc_valid = 1'b0;
    if (l.live) begin
      l.addr = s_addr($urandom_range(NumLines - 1, 0)) + addr_t'($urandom_range(7, 0) * 8);
    end else begin
      r = $urandom_range(99, 0);
      if (r < 45) begin
        l.addr = DBase + s_addr($urandom_range(NumLines - 1, 0)) - Base +
            addr_t'($urandom_range(7, 0) * 8);
        l.pc_valid = ($urandom_range(1, 0) == 1);
      end else if (r < 75) begin
        l.addr = s_addr($urandom_range(NumLines - 1, 0)) + addr_t'($urandom_range(7, 0) * 8);
        l.pc_valid = ($urandom_range(1, 0) == 1);
      end else begin
        l.addr = PfDead + addr_t'(pf_k) * 64;
        l.pc_valid = 1'b1;
        pf_k = (pf_k + 1) % 64;
      end
    end
    return l;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // BIU responders
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit          busy;
    addr_t       line;
    int unsigned crit;
    int unsigned sent;
    longint      next_cyc;
    row_t        data[4];
  } rf_ent_t;

  rf_ent_t rf_ent[MaxMshrs];
  bit      wb_busy[16];
  longint  wb_due[16];

  // ---------------------------------------------------------------------------------------------
  // Snoops (one at a time)
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    SnIdle,
    SnAc,
    SnCr,
    SnCd
  } sn_state_e;

  sn_state_e     sn_state;
  elm_snoop_op_e sn_op;
  addr_t         sn_line;
  bit            sn_d;  // a D line
  int unsigned   sn_beats;
  longint        sn_cyc;
  // Directed snoop asked by the sequence
  bit            sn_dir;
  elm_snoop_op_e sn_dir_op;
  addr_t         sn_dir_line;
  bit            sn_dir_d;
  // Injection asked by the sequence (armed in the next cycle, disarmed at its write)
  bit            inj_req;
  elm_inj_t      inj_val;

  task automatic snoop_start(input elm_snoop_op_e op, input addr_t line, input bit d);
    sn_op = op;
    sn_line = line;
    sn_d = d;
    sn_req.ac_valid <= 1'b1;
    sn_req.ac.op <= op;
    sn_req.ac.line_addr <= line[PaddrW-1:LineOffW];
    sn_cyc = cyc;
    sn_state = SnAc;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cycle: checks of this cycle's outputs, then the inputs of the next
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    int unsigned nk;
    int          li;
    int          k;
    int          pick[$];
    addr_t       a;
    addr_t       ra;
    bit          st_acc;
    int          st_r;
    row_t        st_new;
    wait_t       w;
    elm_dc_st_req_t ns;
    int unsigned b0;
    int unsigned len;
    if (rst_n) begin
      cyc <= cyc + 1;
      // ---- error events: only the directed single error may report ----
      if (err_ev.valid) begin
        if (err_ev.src == ErrSrcDcData && err_ev.sev == SevCorrected) n_err_single++;
        else fail($sformatf("error event src %0d sev %0d", err_ev.src, err_ev.sev));
      end
      if (pf_issue) begin
        n_pf++;
        if (dead_phase) fail("prefetch issued while only dead loads carry a PC");
      end
      // ---- store of this cycle (applied after the loads' checks) ----
      st_acc = st_valid && st_ready;
      st_r = st_acc ? s_line(st_req.paddr) * 4 + int'(st_req.paddr[5:4]) : -1;
      if (st_acc) begin
        st_new = arch[st_r];
        for (int i = 0; i < RowBytes; i++) if (st_req.be[i]) st_new[8*i+:8] = st_req.data[8*i+:8];
      end
      // ---- load responses (M2) ----
      for (int p = 0; p < NP; p++) begin
        nk = 32'(ld_rsp[p].hit) + 32'(ld_rsp[p].miss_ok) + 32'(ld_rsp[p].nack);
        if ($isunknown({ld_rsp[p].hit, ld_rsp[p].miss_ok, ld_rsp[p].nack})) begin
          fail($sformatf("pipe %0d: X in the load response", p));
        end
        if (!m2[p].valid || !m2[p].live) begin
          if (nk != 0) begin
            fail($sformatf(
                 "pipe %0d addr %h: response without a live load: %0b %0b %0b",
                 p,
                 m2[p].addr,
                 ld_rsp[p].hit,
                 ld_rsp[p].miss_ok,
                 ld_rsp[p].nack
                 ));
          end
          if (ld_rsp[p].ecc_single || ld_rsp[p].ecc_double) begin
            fail($sformatf("pipe %0d: ECC flag without a live load", p));
          end
        end else if (nk != 1) begin
          fail($sformatf(
               "pipe %0d addr %h: hit %0b miss_ok %0b nack %0b",
               p,
               m2[p].addr,
               ld_rsp[p].hit,
               ld_rsp[p].miss_ok,
               ld_rsp[p].nack
               ));
        end else if (ld_rsp[p].hit) begin
          n_hit++;
          if (ld_rsp[p].ecc_single) dir_single_seen = 1'b1;
          if (ld_rsp[p].ecc_double) fail($sformatf("pipe %0d: ecc_double without a fault", p));
          if (ld_rsp[p].data != exp_row(
                  m2[p].addr
              ) && !(st_acc && st_r == s_line(
                  m2[p].addr
              ) * 4 + int'(m2[p].addr[5:4]) && ld_rsp[p].data == st_new)) begin
            fail($sformatf(
                 "pipe %0d addr %h: hit data %h, model %h",
                 p,
                 m2[p].addr,
                 ld_rsp[p].data,
                 exp_row(
                     m2[p].addr
                 )
                 ));
          end
        end else if (ld_rsp[p].miss_ok) begin
          n_miss++;
          w.mshr = int'(ld_rsp[p].mshr_id);
          w.bank = int'(m2[p].addr[5:4]);
          w.exp = exp_row(m2[p].addr);
          w.has_alt = st_acc && st_r == s_line(m2[p].addr) * 4 + int'(m2[p].addr[5:4]);
          w.alt = st_new;
          w.cyc = cyc;
          wait_q.push_back(w);
        end else begin
          n_nack++;
        end
      end
      if (st_acc) begin
        arch[st_r] = st_new;
        n_st++;
      end
      // ---- refill beats complete the waiting loads ----
      if (refill.valid) begin
        for (int i = wait_q.size() - 1; i >= 0; i--) begin
          if (wait_q[i].mshr == int'(refill.mshr_id) && wait_q[i].bank == int'(refill.beat)) begin
            if (refill.err) fail("refill beat with a bus error (none is injected)");
            if (refill.data != wait_q[i].exp &&
                !(wait_q[i].has_alt && refill.data == wait_q[i].alt)) begin
              fail($sformatf(
                   "refill MSHR %0d beat %0d: %h, model %h",
                   refill.mshr_id,
                   refill.beat,
                   refill.data,
                   wait_q[i].exp
                   ));
            end
            wait_q.delete(i);
          end
        end
      end
      foreach (wait_q[i]) begin
        if (cyc - wait_q[i].cyc > longint'(WaitLimit)) begin
          fail($sformatf(
               "miss_ok load on MSHR %0d bank %0d never completed", wait_q[i].mshr, wait_q[i].bank
               ));
          wait_q.delete(i);
          break;
        end
      end
      // ---- refill requests: never a D line, never the dead stride page ----
      if (rf_valid && rf_ready) begin
        a = {rf_req.addr[PaddrW-1:6], 6'd0};
        k = int'(rf_req.tag);
        if (rf_req.op != BiuRdLine || k >= int'(Cfg.DcacheMshrs) || rf_ent[k].busy) begin
          fail($sformatf("refill request op %0d tag %0d", rf_req.op, rf_req.tag));
        end else begin
          if (a[PaddrW-1:16] == DBase[PaddrW-1:16]) begin
            fail($sformatf("refill of D line %h (only dead loads name it)", a));
          end
          if (a[PaddrW-1:12] == PfDead[PaddrW-1:12]) begin
            fail($sformatf("refill of line %h of the dead stride page", a));
          end
          rf_ent[k].busy = 1'b1;
          rf_ent[k].line = a;
          rf_ent[k].crit = int'(rf_req.addr[5:4]);
          rf_ent[k].sent = 0;
          rf_ent[k].next_cyc = cyc + longint'($urandom_range(30, 2));
          li = s_line(a);
          for (int i = 0; i < 4; i++) begin
            rf_ent[k].data[i] = mem_row(a + addr_t'(i * 16));
          end
        end
      end
      // ---- write-backs: memory takes the line when the request is accepted ----
      if (wb_valid && wb_ready) begin
        k = int'(wb_req.tag);
        a = {wb_req.addr[PaddrW-1:6], 6'd0};
        if (wb_req.op != BiuWrLine || k >= 16 || wb_busy[k] || s_line(a) < 0) begin
          fail($sformatf("write-back op %0d tag %0d addr %h", wb_req.op, wb_req.tag, a));
        end else begin
          for (int i = 0; i < 4; i++) mem[a+addr_t'(i*16)] = wb_req.wdata[i*128+:128];
          wb_busy[k] = 1'b1;
          wb_due[k] = cyc + longint'($urandom_range(40, 3));
        end
      end
      rf_rsp <= '0;
      pick.delete();
      for (int m = 0; m < int'(Cfg.DcacheMshrs); m++) begin
        if (rf_ent[m].busy && rf_ent[m].next_cyc <= cyc) pick.push_back(m);
      end
      if (pick.size() != 0) begin
        k = pick[$urandom_range(pick.size()-1, 0)];
        rf_rsp.valid <= 1'b1;
        rf_rsp.tag <= 4'(k);
        rf_rsp.beat <= 2'((rf_ent[k].crit + rf_ent[k].sent) % 4);
        rf_rsp.last <= (rf_ent[k].sent == 3);
        rf_rsp.data <= rf_ent[k].data[(rf_ent[k].crit+rf_ent[k].sent)%4];
        rf_rsp.err <= BusOkay;
        rf_ent[k].sent++;
        rf_ent[k].next_cyc = cyc + longint'($urandom_range(3, 1));
        if (rf_ent[k].sent == 4) rf_ent[k].busy = 1'b0;
      end
      wb_rsp <= '0;
      for (int t = 0; t < 16; t++) begin
        if (wb_busy[t] && wb_due[t] <= cyc) begin
          wb_busy[t] = 1'b0;
          wb_rsp.valid <= 1'b1;
          wb_rsp.tag <= 4'(t);
          wb_rsp.last <= 1'b1;
          wb_rsp.err <= BusOkay;
          break;
        end
      end
      rf_ready <= ($urandom_range(99, 0) < 70);
      wb_ready <= ($urandom_range(99, 0) < 70);
      // ---- snoops ----
      case (sn_state)
        SnAc: begin
          if (sn_rsp.ac_ready) begin
            sn_req.ac_valid <= 1'b0;
            sn_state = SnCr;
          end
        end
        SnCr: begin
          if (sn_rsp.cr_valid && sn_req.cr_ready) begin
            if (sn_d && sn_rsp.cr.hit) fail($sformatf("snoop of D line %h hit", sn_line));
            if (sn_rsp.cr.data_follows) begin
              sn_beats = 0;
              sn_state = SnCd;
            end else begin
              sn_state = SnIdle;
            end
          end
        end
        SnCd: begin
          if (sn_rsp.cd_valid && sn_req.cd_ready) begin
            mem[sn_line+addr_t'(sn_beats*16)] = sn_rsp.cd.data;
            sn_beats++;
            if (sn_beats == 4) begin
              n_cd++;
              sn_state = SnIdle;
            end
          end
        end
        default: ;
      endcase
      if (sn_state != SnIdle && cyc - sn_cyc > 2000) begin
        fail($sformatf("snoop of line %h not answered", sn_line));
        sn_state = SnIdle;
        sn_req.ac_valid <= 1'b0;
      end
      if (sn_state == SnIdle && sn_dir) begin
        sn_dir = 1'b0;
        snoop_start(sn_dir_op, sn_dir_line, sn_dir_d);
      end else if (sn_state == SnIdle && traffic_on && $urandom_range(99, 0) < 3) begin
        if ($urandom_range(1, 0) == 1) begin
          n_sn_d++;
          snoop_start(elm_snoop_op_e'($urandom_range(2, 0)), DBase + s_addr(
                      $urandom_range(NumLines - 1, 0)) - Base, 1'b1);
        end else begin
          n_sn_s++;
          snoop_start(($urandom_range(1, 0) == 1) ? SnoopClean : SnoopCleanInv, s_addr(
                      $urandom_range(NumLines - 1, 0)), 1'b0);
        end
      end
      sn_req.cr_ready <= ($urandom_range(99, 0) < 75);
      sn_req.cd_ready <= ($urandom_range(99, 0) < 75);
      // ---- injection register: armed on request, disarmed at its write ----
      if (inj_req) begin
        inj_req = 1'b0;
        inj_data <= inj_val;
      end else if (inj_done[1]) begin
        inj_data.arm <= 1'b0;
      end
      // ---- stores (S lines), held until ready ----
      if (!st_valid || st_ready) begin
        st_valid <= 1'b0;
        if (traffic_on && $urandom_range(99, 0) < 20) begin
          b0 = $urandom_range(15, 0);
          len = $urandom_range((16 - b0 < 8) ? 16 - b0 : 8, 1);
          ns.paddr = s_addr($urandom_range(NumLines - 1, 0)) + addr_t'($urandom_range(3, 0) * 16);
          ns.data = rnd128();
          ns.be = 16'(((1 << len) - 1) << b0);
          st_req <= ns;
          st_valid <= 1'b1;
        end
      end
      // ---- loads: M2 tag from M1, M1 from M0, new M0 ----
      for (int p = 0; p < NP; p++) begin
        m2[p] = m1[p];
        m1[p] = m0[p];
        m0[p].valid = 1'b0;
        if (dir_valid[p]) begin
          m0[p].valid = 1'b1;
          m0[p].live = dir_live[p];
          m0[p].addr = dir_addr[p];
          m0[p].pc_valid = dir_pc[p];
          dir_valid[p] = 1'b0;
        end else if (traffic_on && $urandom_range(99, 0) < 60) begin
          m0[p] = new_load();
        end
        if (m0[p].valid) begin
          if (m0[p].live) n_live++;
          else n_dead++;
          if (!m0[p].live && s_line(m0[p].addr) >= 0) n_dead_s++;
          if (!m0[p].live && m0[p].addr[PaddrW-1:12] == PfDead[PaddrW-1:12]) n_dead_pf++;
        end
        // M0: valid without any kill; M2: the tag's valid says whether the load is wanted
        ld_req[p].valid <= m0[p].valid;
        ld_req[p].vidx <= m0[p].addr[PageOffW-1:0];
        ld_tag[p].valid <= m2[p].valid && m2[p].live;
        ld_tag[p].paddr <= m2[p].addr;
        ld_tag[p].cacheable <= 1'b1;
        ld_tag[p].ldq_idx <= 6'($urandom_range(31, 0));
        ld_tag[p].pc_valid <= m2[p].pc_valid;
        ld_tag[p].pc <= StridePc;
      end
      // Dead loads carry random PCs, the stride page's loads the trained one
      for (int p = 0; p < NP; p++) begin
        if (m2[p].valid && m2[p].addr[PaddrW-1:12] != PfDead[PaddrW-1:12] &&
            m2[p].addr[PaddrW-1:12] != PfLive[PaddrW-1:12]) begin
          ld_tag[p].pc <= LdPcW'($urandom());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  function automatic bit cache_quiet();
    if (st_valid || !st_idle || rf_valid || wb_valid || wait_q.size() != 0) return 1'b0;
    if (sn_state != SnIdle) return 1'b0;
    for (int p = 0; p < NP; p++) if (m0[p].valid || m1[p].valid || m2[p].valid) return 1'b0;
    for (int m = 0; m < MaxMshrs; m++) if (rf_ent[m].busy) return 1'b0;
    for (int t = 0; t < 16; t++) if (wb_busy[t]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic quiesce();
    longint t0 = cyc;
    int unsigned n = 0;
    traffic_on = 1'b0;
    while (cyc - t0 < 4000) begin
      @(posedge clk);
      n = cache_quiet() ? n + 1 : 0;
      if (n >= 8) return;
    end
    fail("the cache does not become quiescent");
  endtask

  task automatic snoop_wait(input elm_snoop_op_e op, input addr_t line, input bit d);
    while (sn_state != SnIdle) @(posedge clk);
    @(negedge clk);
    sn_dir_op = op;
    sn_dir_line = line;
    sn_dir_d = d;
    sn_dir = 1'b1;
    while (sn_dir || sn_state != SnIdle) @(posedge clk);
  endtask

  // One directed load on pipe 0 in the next M0
  task automatic dir_load(input bit live, input addr_t a, input bit pc);
    @(negedge clk);
    dir_valid[0] = 1'b1;
    dir_live[0] = live;
    dir_addr[0] = a;
    dir_pc[0] = pc;
    @(posedge clk);
  endtask

  initial begin
    addr_t       xl;
    int unsigned n_err0;
    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    traffic_on = 1'b0;
    dead_phase = 1'b1;
    pf_k = 0;
    sn_state = SnIdle;
    n_live = 0;
    n_dead = 0;
    n_hit = 0;
    n_miss = 0;
    n_nack = 0;
    n_dead_s = 0;
    n_dead_pf = 0;
    n_st = 0;
    n_pf = 0;
    n_sn_d = 0;
    n_sn_s = 0;
    n_cd = 0;
    n_err_single = 0;
    dir_single_seen = 1'b0;
    for (int i = 0; i < int'(NumLines); i++) begin
      for (int r = 0; r < 4; r++) arch[i*4+r] = mem_row(s_addr(i) + addr_t'(r * 16));
    end
    for (int m = 0; m < MaxMshrs; m++) rf_ent[m].busy = 1'b0;
    for (int t = 0; t < 16; t++) wb_busy[t] = 1'b0;
    for (int p = 0; p < NP; p++) begin
      m0[p].valid = 1'b0;
      m1[p].valid = 1'b0;
      m2[p].valid = 1'b0;
      dir_valid[p] = 1'b0;
    end
    ld_req = '0;
    ld_tag = '0;
    st_valid = 1'b0;
    st_req = '0;
    rf_ready = 1'b0;
    wb_ready = 1'b0;
    rf_rsp = '0;
    wb_rsp = '0;
    sn_req = '0;
    inj_data = '0;
    inj_req = 1'b0;
    sn_dir = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    // Random phase: live and dead loads, stores, snoops, misses
    traffic_on = 1'b1;
    repeat (RandCycles) @(posedge clk);
    quiesce();
    if (n_err_single != 0) fail("corrected data error records without an injected fault");
    // Every line clean-and-invalidated: the final image must equal the model
    for (int i = 0; i < int'(NumLines); i++) snoop_wait(SnoopCleanInv, s_addr(i), 1'b0);
    for (int i = 0; i < int'(NumLines); i++) begin
      for (int r = 0; r < 4; r++) begin
        if (mem_row(s_addr(i) + addr_t'(r * 16)) != arch[i*4+r]) begin
          fail($sformatf(
               "final image %h: %h, model %h",
               s_addr(
                   i
               ) + addr_t'(r * 16),
               mem_row(
                   s_addr(i) + addr_t'(r * 16)
               ),
               arch[i*4+r]
               ));
        end
      end
    end
    // Directed: a single-bit error in row 0 of S line 0 (absent now), injected at its fill
    xl = s_addr(0);
    @(negedge clk);
    inj_val = '{arm: 1'b1, dbl: 1'b0, any_idx: 1'b0, idx: 16'(xl[11:6]), bitpos: 8'd9};
    inj_req = 1'b1;
    repeat (2) @(posedge clk);
    // One live load refills the line (answered by the refill beat, not by the array)
    dir_load(1'b1, xl + 56'd8, 1'b0);
    for (int i = 0; i < 400 && inj_data.arm; i++) @(posedge clk);
    if (inj_data.arm) fail("the injection of the fill was not taken");
    repeat (4) @(posedge clk);
    if (n_err_single != 0) fail("an error record before any load read the injected row");
    n_err0 = n_err_single;
    dir_single_seen = 1'b0;
    for (int i = 0; i < 24; i++) begin
      dir_load(1'b0, xl + addr_t'($urandom_range(1, 0) * 8), 1'b1);
      repeat ($urandom_range(3, 0)) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (n_err_single != n_err0) fail("a dead load reported the single error");
    if (dir_single_seen) fail("a dead load was answered with the corrected row");
    dir_load(1'b1, xl, 1'b0);
    repeat (20) @(posedge clk);
    if (!dir_single_seen) fail("the live load did not find the single error (scrubbed?)");
    if (n_err_single != n_err0 + 1) begin
      fail($sformatf("%0d corrected records for the live load, expected 1", n_err_single - n_err0));
    end
    // Control: live loads along a fresh page with the trained PC issue prefetches
    dead_phase = 1'b0;
    for (int i = 0; i < 24; i++) begin
      dir_load(1'b1, PfLive + addr_t'(i * 64), 1'b1);
      repeat (2) @(posedge clk);
    end
    quiesce();
    $display("INFO live loads %0d: %0d hits, %0d miss_ok, %0d nacks", n_live, n_hit, n_miss,
             n_nack);
    $display("INFO dead loads %0d: %0d to S lines, %0d on the stride page", n_dead, n_dead_s,
             n_dead_pf);
    $display("INFO stores %0d; snoops: %0d of D lines, %0d of S lines, %0d with data", n_st,
             n_sn_d, n_sn_s, n_cd);
    $display("INFO prefetches of the live control stream %0d", n_pf);
    if (n_hit == 0 || n_miss == 0 || n_nack == 0 || n_dead_s == 0 || n_dead_pf == 0 ||
        n_st == 0 || n_sn_d == 0 || n_cd == 0 || n_pf == 0) begin
      fail("a scenario of the test did not occur (see the INFO counts)");
    end
    if (errors == 0) begin
      $display("PASS tb_elm_dcache_dead");
      $finish;
    end else begin
      $display("FAIL tb_elm_dcache_dead: %0d errors, first shown above", errors);
      $fatal(1);
    end
  end


  initial begin
    #(2 * (RandCycles + 80000));
    $display("FAIL tb_elm_dcache_dead: watchdog expired at cycle %0d", cyc);
    $fatal(1);
  end

endmodule
