// tb_elm_dcache_coh: memory scoreboard of elm_dcache under snoops (parameter CfgSel: 0
// Application, 1 Management). Agents: loads on every pipe (contract timing, replay on nack),
// committed stores, walker reads (DcaRead) and LRs on the atomic ports, a BIU model (refill
// data taken from memory when the read is accepted, write-back data written to memory when
// the write is accepted, random latency, B responses held while a snoop is outstanding), and
// the L2 snoop agent: invalidate, clean and clean-and-invalidate aimed at lines in every
// state (under refill, with a refill beat already forwarded to a load, being evicted, in the
// write-back buffer sent or not, LR-reserved, with a store pending in the merge buffer,
// dirty, clean, absent); after an invalidating snoop the agent may write new data to the
// whole line in memory (a second core's full-line write).
// Reference model (written from the coherence contract, not from the design): per row the
// set of values the architectural memory may hold (more than one only while the order of a
// pending store and a snoop is open). Checks: every load hit, every refill-served load and
// every atomic read returns a legal value; snoop CD data and CR dirty against the model; no
// snoop waits more than SnoopLimit cycles (it would if it waited on a held B); the final image
// after a clean-and-invalidate of every line. Cover points, one per line state at the snoop
// (printed as COVER lines), must all be hit. Ends with "PASS tb_elm_dcache_coh" or "FAIL ...".
module tb_elm_dcache_coh #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned NMshr = Cfg.DcacheMshrs;
  localparam int unsigned NWb = Cfg.WbBufEntries;
  localparam int unsigned SimCycles = 40000;
  localparam int unsigned SnoopLimit = 400;  // hold bound 128 plus beats and controller
  localparam int unsigned NumTags = (CfgSel == 0) ? 12 : 4;
  localparam int unsigned NumSets = 4;
  localparam int unsigned NumLines = NumTags * NumSets;
  localparam int unsigned NumRows = NumLines * 4;
  localparam logic [PaddrW-1:0] Base = 56'h0000_0000_8000_0000;

  typedef logic [PaddrW-1:0] addr_t;
  typedef logic [RowBytes*8-1:0] row_t;
  typedef logic [LineBytes*8-1:0] line_t;
  typedef row_t rowq_t[$];

  function automatic int unsigned set_of(input int unsigned s);
    case (s)
      0: return 2;
      1: return 3;
      2: return 40;
      default: return 61;
    endcase
  endfunction

  function automatic addr_t line_addr(input int unsigned li);
    int unsigned t = li / NumSets;
    int unsigned s = set_of(li % NumSets);
    return Base + addr_t'(t) * 4096 + addr_t'(s) * 64;
  endfunction

  function automatic int line_idx(input addr_t a);
    int s;
    s = -1;
    for (int i = 0; i < NumSets; i++) if (int'(a[11:6]) == int'(set_of(i))) s = i;
    if (s < 0 || a[PaddrW-1:16] != Base[PaddrW-1:16] || int'(a[15:12]) >= int'(NumTags)) begin
      return -1;
    end
    return int'(a[15:12]) * NumSets + s;
  endfunction

  function automatic int line_of_no(input logic [PaddrW-1:LineOffW] ln);
    return line_idx({ln, 6'd0});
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
    if (errors < 30) $display("ERROR tb_elm_dcache_coh @cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  function automatic row_t rnd128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------
  rowq_t  cand    [NumRows];  // values the architectural row may hold now
  rowq_t  old_v   [NumRows];  // values before the open snoop of the line (its window)
  row_t   mem_img [NumRows];  // the L2's memory
  bit     win     [NumLines];  // a snoop of the line is open
  int     n_pend  [NumLines];  // stores taken since the line last had none in the cache's buffers
  bit     pend_sn [NumLines];  // a snoop already saw the pending store (its order is open)
  int     pend_row[NumLines];  // row of the single pending store
  rowq_t  pend_pre[NumLines];  // its row's values before it
  elm_dc_st_req_t pend_st[NumLines];

  function automatic bit in_q(input rowq_t q, input row_t v);
    foreach (q[i]) if (q[i] == v) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void add_q(ref rowq_t q, input row_t v);
    if (!in_q(q, v)) q.push_back(v);
  endfunction

  function automatic row_t apply_store(input row_t v, input elm_dc_st_req_t s);
    row_t o = v;
    for (int b = 0; b < RowBytes; b++) if (s.be[b]) o[b*8+:8] = s.data[b*8+:8];
    return o;
  endfunction

  function automatic bit legal(input int r, input row_t v);
    return in_q(cand[r], v) || (win[r/4] && in_q(old_v[r], v));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    bit          kill;
    addr_t       addr;
    int unsigned retries;
    bit          pcv;  // carries the stream PC
  } ld_t;

  addr_t       strm[NP];  // next address of each pipe's stream
  bit          stream_only;  // last phase: only stream loads (the prefetcher gets MSHRs)
  int unsigned n_pf;

  typedef struct {
    int unsigned mshr;
    int unsigned bank;
    int          row;
    rowq_t       ok;  // legal values (snapshot at miss_ok, grown by snoop windows)
    longint      cyc;
  } wait_t;

  ld_t   m0[NP];
  ld_t   m1[NP];
  ld_t   m2[NP];
  ld_t   replay_q[$];
  wait_t wait_q[$];
  bit    loads_on;
  bit    stores_on;
  bit    atom_on;
  int    fwd_line[MaxMshrs];  // line whose refill beat was forwarded to a load, by MSHR
  int unsigned n_hit, n_miss, n_nack, n_st, n_wb, n_rf, n_dca;

  // ---------------------------------------------------------------------------------------------
  // BIU model
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit          busy;
    int          li;
    int unsigned crit;
    int unsigned sent;
    longint      next_cyc;
    row_t        data[4];
  } rf_ent_t;
  typedef struct {
    bit     busy;
    longint due;
  } wb_ent_t;
  rf_ent_t rf_ent[MaxMshrs];
  wb_ent_t wb_ent[16];
  bit      wb_early[16];  // the presented write-back was put in memory at a snoop's answer
  bit      hold_b;  // hold B responses while a snoop is outstanding
  int unsigned n_b_held;

  // ---------------------------------------------------------------------------------------------
  // Snoop agent and cover points
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    SnIdle,
    SnAc,
    SnCr,
    SnCd
  } sn_state_e;
  typedef enum int {
    CovAbsent,
    CovClean,
    CovDirty,
    CovRefillUnsent,
    CovRefillWait,
    CovRefillFull,
    CovRefillFwd,
    CovVictimRead,
    CovWbUnsent,
    CovWbSent,
    CovReserved,
    CovStorePending,
    CovBHeld,
    CovNum
  } cov_e;
  string cov_name[CovNum] = '{
      "absent",
      "clean",
      "dirty",
      "refill_unsent",
      "refill_waits_beats",
      "refill_all_beats",
      "refill_forwarded_to_load",
      "victim_being_read",
      "writeback_unsent",
      "writeback_sent",
      "lr_reserved",
      "store_in_merge_buffer",
      "b_response_held"
  };
  int unsigned   cov[CovNum];
  sn_state_e     sn_state;
  elm_snoop_op_e sn_op;
  int            sn_li;
  bit            sn_write;  // the agent writes new data after this snoop
  bit            sn_pend;  // one store to the line was pending at the AC
  elm_snoop_cr_t sn_cr;
  int unsigned   sn_beats;
  line_t         sn_data;
  longint        sn_cyc;
  bit            sn_applied;
  int unsigned   n_snoops;

  function automatic bit inv_op(input elm_snoop_op_e op);
    return (op == SnoopInv) || (op == SnoopCleanInv);
  endfunction

  // Line state at the cycle the controller applies the snoop (read from the design only to
  // count cover points; the checks use the model)
  function automatic void cover_apply();
    cov_e c;
    int   mshr_e;
    c = CovAbsent;
    mshr_e = -1;
    for (int e = 0; e < NMshr; e++) begin
      if (u_dut.u_mshr.valid_q[e] && line_of_no(u_dut.u_mshr.line_q[e]) == sn_li) mshr_e = e;
    end
    if (u_dut.u_wbbuf.snp_hit_o) begin
      cov[(|(u_dut.u_wbbuf.snp_oh&u_dut.u_wbbuf.sent_q))?CovWbSent : CovWbUnsent]++;
    end else if (mshr_e >= 0) begin
      if (!u_dut.u_mshr.sent_q[mshr_e]) cov[CovRefillUnsent]++;
      else if (&u_dut.u_mshr.beat_q[mshr_e]) cov[CovRefillFull]++;
      if (fwd_line[mshr_e] == sn_li) cov[CovRefillFwd]++;
    end else if (u_dut.u_mshr.flb_valid_q && line_of_no(u_dut.u_mshr.flb_line_q) == sn_li) begin
      // All beats in: the line has moved from its MSHR into the fill line buffer
      cov[CovRefillFull]++;
      if (fwd_line[int'(u_dut.u_mshr.flb_id_q)] == sn_li) cov[CovRefillFwd]++;
    end else if (u_dut.u_ctrl.lk_hit) begin
      cov[u_dut.u_ctrl.lk_dirty?CovDirty : CovClean]++;
    end else begin
      cov[CovAbsent]++;
    end
    if (u_dut.u_atomic.resv_valid_q && line_of_no(u_dut.u_atomic.resv_line_q) == sn_li) begin
      cov[CovReserved]++;
    end
    if (sn_pend) cov[CovStorePending]++;
  endfunction

  // End of a snoop (CR without data, or the last CD beat): checks and the model update
  function automatic void snoop_end();
    int li = sn_li;
    row_t n;
    rowq_t nq;
    n_snoops++;
    if (!sn_applied) fail($sformatf("snoop of line %0d answered before it was applied", li));
    if (sn_cr.data_follows != (sn_cr.dirty && sn_op != SnoopInv)) begin
      fail($sformatf(
           "snoop op %0d line %0d: data_follows %0b dirty %0b",
           sn_op,
           li,
           sn_cr.data_follows,
           sn_cr.dirty
           ));
    end
    if (!sn_cr.hit && sn_cr.dirty) fail($sformatf("snoop line %0d: dirty without hit", li));
    for (int k = 0; k < 4; k++) begin
      int r = li * 4 + k;
      bit differs = !in_q(cand[r], mem_img[r]) ||
          (sn_pend && pend_row[li] == r && !in_q(pend_pre[li], mem_img[r]));
      if (sn_cr.data_follows) begin
        n = sn_data[k*128+:128];
        if (!(in_q(cand[r], n) || (sn_pend && pend_row[li] == r && in_q(pend_pre[li], n)))) begin
          fail($sformatf("snoop line %0d row %0d: CD %h is no legal value", li, k, n));
        end
        mem_img[r] = n;
      end else if (differs && !sn_pend && cand[r].size() == 1 && sn_op != SnoopInv) begin
        // The cache held the only up-to-date copy and said it was not dirty
        fail($sformatf(
             "snoop op %0d line %0d row %0d: not dirty, memory %h, model %h",
             sn_op,
             li,
             k,
             mem_img[r],
             cand[r][0]
             ));
      end
    end
    // A write-back of the line already presented to the bus reaches the L2 before the snoop's
    // answer (it cannot be withdrawn): memory takes it now, ahead of the other agent's write
    if (wb_valid && !wb_ready && line_idx(wb_req.addr) == li && !wb_early[wb_req.tag]) begin
      for (int k = 0; k < 4; k++) mem_img[li*4+k] = wb_req.wdata[k*128+:128];
      wb_early[wb_req.tag] = 1'b1;
    end
    if (inv_op(sn_op)) begin
      // The line left the cache: the architectural value is memory's (after an invalidate the
      // dirty data is gone), then the other agent's write; a store pending at the AC was
      // performed before the snoop (overwritten) or after it (applied on top).
      for (int k = 0; k < 4; k++) begin
        int r = li * 4 + k;
        bit pr = sn_pend && (pend_row[li] == r);
        if (sn_write) mem_img[r] = rnd128();
        nq.delete();
        if (sn_op == SnoopCleanInv && !sn_write) begin
          // The data went to memory with the CD (the pending store included or still to be
          // performed on the refilled line: the same bytes either way)
          add_q(nq, pr ? apply_store(mem_img[r], pend_st[li]) : mem_img[r]);
        end else begin
          add_q(nq, mem_img[r]);
          if (pr) add_q(nq, apply_store(mem_img[r], pend_st[li]));
        end
        cand[r] = nq;
      end
    end
    win[li] = 1'b0;
    if (sn_pend) pend_sn[li] = 1'b1;
    // Refill-served loads still waiting on the line may now see the new values
    foreach (wait_q[i]) begin
      if (wait_q[i].row / 4 == li)
        foreach (cand[wait_q[i].row][j]) add_q(wait_q[i].ok, cand[wait_q[i].row][j]);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Atomic ports: walker reads (port 1) and LRs (port 0), checked like loads
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit          busy;
    elm_dca_req_t req;
    rowq_t       ok;
  } dca_t;
  dca_t dca_ent[DcaNumPorts];

  function automatic logic [63:0] dw_of(input row_t v, input addr_t a);
    return a[3] ? v[127:64] : v[63:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------------------------
  addr_t st_addr;
  int    st_row;
  bit    st_acc;
  bit    rf_pres;  // a refill request presented and not taken
  longint rf_start;  // cycle its presentation started
  longint sn_ac_cyc = 64'h7fff_ffff_ffff_ffff;  // cycle the snoop's AC was taken
  rowq_t st_prev;  // the row's values before the store taken in this cycle

  always @(posedge clk) begin
    int r;
    int li;
    int k;
    int pick[$];
    int cands[$];
    elm_dc_ld_rsp_t rs;
    wait_t w;
    ld_t nl;
    elm_dc_st_req_t ns;
    elm_dca_req_t dq;
    row_t v;
    bit ok;
    if (rst_n) begin
      cyc <= cyc + 1;
      if (u_dut.pf_issue_o) n_pf++;
      if (err_ev.valid)
        fail($sformatf("error event src %0d without an injected fault", err_ev.src));
      // ---- stores still pending per line (in the merge buffer, the RMW pipeline or a fill) ----
      for (int l = 0; l < NumLines; l++) begin
        if (!line_pending(l)) begin
          n_pend[l] = 0;
          pend_sn[l] = 1'b0;
        end
      end
      // ---- store taken in this cycle ----
      st_acc = st_valid && st_ready;
      if (st_acc) begin
        li = line_idx(st_req.paddr);
        st_prev = cand[st_row];
        n_pend[li]++;
        pend_row[li] = st_row;
        pend_pre[li] = cand[st_row];
        pend_st[li] = st_req;
        foreach (cand[st_row][i]) cand[st_row][i] = apply_store(cand[st_row][i], st_req);
        n_st++;
      end
      // ---- load responses in M2 ----
      for (int p = 0; p < NP; p++) begin
        rs = ld_rsp[p];
        if (!m2[p].valid || m2[p].kill) begin
          if (rs.hit || rs.miss_ok || rs.nack)
            fail($sformatf("pipe %0d: response without load", p));
        end else begin
          r = line_idx(m2[p].addr) * 4 + int'(m2[p].addr[5:4]);
          if (32'(rs.hit) + 32'(rs.miss_ok) + 32'(rs.nack) != 1) begin
            fail($sformatf("pipe %0d: hit %0b miss_ok %0b nack %0b", p, rs.hit, rs.miss_ok, rs.nack
                 ));
          end else if (rs.hit) begin
            n_hit++;
            if (!(legal(r, rs.data) || (st_acc && st_row == r && in_q(st_prev, rs.data)))) begin
              fail($sformatf(
                   "pipe %0d addr %h: hit data %h, model %h (%0d values)",
                   p,
                   m2[p].addr,
                   rs.data,
                   cand[r][0],
                   cand[r].size()
                   ));
            end else if (!win[r/4] && !(st_acc && st_row == r) && cand[r].size() > 1) begin
              // The load observed the order of the pending store and the snoop
              cand[r].delete();
              cand[r].push_back(rs.data);
            end
          end else if (rs.miss_ok) begin
            n_miss++;
            w.mshr = int'(rs.mshr_id);
            w.bank = int'(m2[p].addr[5:4]);
            w.row = r;
            w.ok = cand[r];
            if (win[r/4]) foreach (old_v[r][i]) add_q(w.ok, old_v[r][i]);
            if (st_acc && st_row == r) foreach (st_prev[i]) add_q(w.ok, st_prev[i]);
            w.cyc = cyc;
            wait_q.push_back(w);
          end else begin
            n_nack++;
            nl = m2[p];
            nl.retries++;
            nl.pcv = 1'b0;  // replays come from the load queue without the PC
            if (nl.retries > 600) fail($sformatf("load %h starved by nacks", nl.addr));
            else replay_q.push_back(nl);
          end
        end
      end
      // ---- refill broadcast: waiting loads complete ----
      if (refill.valid) begin
        for (int i = wait_q.size() - 1; i >= 0; i--) begin
          if (wait_q[i].mshr == int'(refill.mshr_id) && wait_q[i].bank == int'(refill.beat)) begin
            if (refill.err) fail("refill bus error without an injected one");
            else if (!in_q(wait_q[i].ok, refill.data) && !legal(wait_q[i].row, refill.data)) begin
              fail($sformatf(
                   "refill-served load row %0d: %h, model %h",
                   wait_q[i].row,
                   refill.data,
                   wait_q[i].ok[0]
                   ));
            end
            fwd_line[refill.mshr_id] = wait_q[i].row / 4;
            wait_q.delete(i);
          end
        end
      end
      foreach (wait_q[i]) begin
        if (cyc - wait_q[i].cyc == 3000)
          fail($sformatf("load of row %0d never completed", wait_q[i].row));
      end
      // ---- atomic port responses ----
      for (int p = 0; p < DcaNumPorts; p++) begin
        if (dca_rsp[p].valid) begin
          n_dca++;
          r = line_idx(dca_ent[p].req.paddr) * 4 + int'(dca_ent[p].req.paddr[5:4]);
          if (!dca_ent[p].busy) begin
            fail($sformatf("atomic port %0d: response without request", p));
          end else begin
            ok = 1'b0;
            foreach (dca_ent[p].ok[i])
            if (dw_of(dca_ent[p].ok[i], dca_ent[p].req.paddr) == dca_rsp[p].rdata) ok = 1'b1;
            foreach (cand[r][i])
            if (dw_of(cand[r][i], dca_ent[p].req.paddr) == dca_rsp[p].rdata) ok = 1'b1;
            if (!ok || dca_rsp[p].bus_err || dca_rsp[p].ecc_err || dca_rsp[p].fail) begin
              fail($sformatf(
                   "atomic port %0d op %0d addr %h: rdata %h, model %h",
                   p,
                   dca_ent[p].req.op,
                   dca_ent[p].req.paddr,
                   dca_rsp[p].rdata,
                   dw_of(
                       cand[r][0], dca_ent[p].req.paddr
                   )
                   ));
            end
          end
          dca_ent[p].busy = 1'b0;
        end
      end
      // ---- BIU: refill requests (data from memory now) and beats ----
      if (rf_valid && !rf_pres) rf_start = cyc;
      if (rf_valid && rf_ready) begin
        li = line_idx(rf_req.addr);
        k = int'(rf_req.tag);
        // A read presented before the snoop was taken cannot be withdrawn; a later one waits
        if (li >= 0 && win[li] && sn_state != SnIdle && sn_li == li && rf_start > sn_ac_cyc) begin
          fail($sformatf("refill of line %0d presented with its snoop open", li));
        end
        rf_ent[k].busy = 1'b1;
        rf_ent[k].li = li;
        rf_ent[k].crit = int'(rf_req.addr[5:4]);
        rf_ent[k].sent = 0;
        rf_ent[k].next_cyc = cyc + longint'($urandom_range(30, 3));
        // Prefetches may reach lines outside the test's map: no load reads them
        for (int i = 0; i < 4; i++) rf_ent[k].data[i] = (li >= 0) ? mem_img[li*4+i] : '0;
        fwd_line[k] = -1;
        n_rf++;
      end
      if (wb_valid && wb_ready) begin
        li = line_idx(wb_req.addr);
        if (!wb_early[wb_req.tag]) begin
          for (int i = 0; i < 4; i++) mem_img[li*4+i] = wb_req.wdata[i*128+:128];
        end
        wb_early[wb_req.tag] = 1'b0;
        wb_ent[wb_req.tag].busy = 1'b1;
        wb_ent[wb_req.tag].due = cyc + longint'($urandom_range(40, 3));
        n_wb++;
      end
      rf_rsp <= '0;
      pick.delete();
      for (int m = 0; m < NMshr; m++)
      if (rf_ent[m].busy && rf_ent[m].next_cyc <= cyc) pick.push_back(m);
      if (pick.size() != 0) begin
        k = pick[$urandom_range(pick.size()-1, 0)];
        rf_rsp.valid <= 1'b1;
        rf_rsp.tag <= 4'(k);
        rf_rsp.beat <= 2'((rf_ent[k].crit + rf_ent[k].sent) % 4);
        rf_rsp.last <= (rf_ent[k].sent == 3);
        rf_rsp.data <= rf_ent[k].data[(rf_ent[k].crit+rf_ent[k].sent)%4];
        rf_rsp.err <= BusOkay;
        rf_ent[k].sent++;
        rf_ent[k].next_cyc = cyc + longint'($urandom_range(4, 1));
        if (rf_ent[k].sent == 4) rf_ent[k].busy = 1'b0;
      end
      wb_rsp <= '0;
      for (int t = 0; t < 16; t++) begin
        if (wb_ent[t].busy && wb_ent[t].due <= cyc) begin
          if (hold_b && sn_state != SnIdle) begin
            n_b_held++;
          end else begin
            wb_ent[t].busy = 1'b0;
            wb_rsp.valid <= 1'b1;
            wb_rsp.tag <= 4'(t);
            wb_rsp.last <= 1'b1;
          end
          break;
        end
      end
      rf_ready <= ($urandom_range(99, 0) < 75);
      // Write-back back-pressure in bursts (entries wait unsent behind the presented one)
      wb_ready <= ((cyc % 1500) < 1300) && ($urandom_range(99, 0) < 75);
      rf_pres = rf_valid && !rf_ready;
      // ---- snoop channel ----
      if (sn_state != SnIdle && !sn_applied && u_dut.u_ctrl.go_snp) begin
        sn_applied = 1'b1;
        cover_apply();
      end
      if (sn_state != SnIdle && !sn_applied && u_dut.sn_valid &&
          u_dut.u_ctrl.u_opsel.snp_mshr_wait) begin
        cov[CovRefillWait]++;
      end
      if (sn_state != SnIdle && !sn_applied && int'(u_dut.u_ctrl.u_line.state_q) >= 1 &&
          int'(u_dut.u_ctrl.u_line.state_q) <= 3 &&
          !u_dut.u_ctrl.rd_snoop_q && !u_dut.u_ctrl.rd_amo_q &&
          line_of_no(
              u_dut.u_ctrl.rd_line_q
          ) == sn_li) begin
        cov[CovVictimRead]++;
      end
      if (sn_state != SnIdle && hold_b && (|{wb_ent[0].busy, wb_ent[1].busy, wb_ent[2].busy,
                                             wb_ent[3].busy})) begin
        cov[CovBHeld]++;
      end
      case (sn_state)
        SnAc: begin
          if (sn_req.ac_valid && sn_rsp.ac_ready) begin
            sn_ac_cyc = cyc;
            sn_req.ac_valid <= 1'b0;
            sn_state = SnCr;
          end
        end
        SnCr: begin
          if (sn_rsp.cr_valid && sn_req.cr_ready) begin
            sn_cr = sn_rsp.cr;
            sn_beats = 0;
            if (sn_cr.data_follows) begin
              sn_state = SnCd;
            end else begin
              snoop_end();
              sn_state = SnIdle;
            end
          end
        end
        SnCd: begin
          if (sn_rsp.cd_valid && sn_req.cd_ready) begin
            sn_data[sn_beats*128+:128] = sn_rsp.cd.data;
            sn_beats++;
            if (sn_beats == 4) begin
              snoop_end();
              sn_state = SnIdle;
            end
          end
        end
        default: ;
      endcase
      if (sn_state != SnIdle && cyc - sn_cyc > longint'(SnoopLimit)) begin
        fail($sformatf("snoop op %0d line %0d not answered in %0d cycles", sn_op, sn_li, SnoopLimit
             ));
        sn_cyc = cyc;
      end
      sn_req.cr_ready <= ($urandom_range(99, 0) < 75);
      sn_req.cd_ready <= ($urandom_range(99, 0) < 75);
      // New snoop, aimed at a line in a chosen state (or the final flush's)
      if (sn_state == SnIdle && force_sn) begin
        force_sn = 1'b0;
        sn_li = force_li;
        sn_op = SnoopCleanInv;
        sn_write = 1'b0;
        sn_pend = 1'b0;
        sn_applied = 1'b0;
        sn_cyc = cyc;
        win[force_li] = 1'b1;
        for (int k2 = 0; k2 < 4; k2++) old_v[force_li*4+k2] = cand[force_li*4+k2];
        sn_req.ac_valid <= 1'b1;
        sn_req.ac.op <= SnoopCleanInv;
        sn_ac_cyc = 64'h7fff_ffff_ffff_ffff;
        sn_req.ac.line_addr <= (AxiAddrW - 6)'(line_addr(force_li) >> 6);
        sn_state = SnAc;
      end else if (sn_state == SnIdle && loads_on && $urandom_range(99, 0) < 6) begin
        cands.delete();
        k = $urandom_range(7, 0);
        for (int e = 0; e < NMshr; e++) begin
          if (k < 3 && u_dut.u_mshr.valid_q[e]) cands.push_back(line_of_no(u_dut.u_mshr.line_q[e]));
        end
        for (int e = 0; e < NWb; e++) begin
          if (k == 3 && u_dut.u_wbbuf.valid_q[e])
            cands.push_back(line_of_no(u_dut.u_wbbuf.line_q[e]));
        end
        if (k == 4 && int'(u_dut.u_ctrl.u_line.state_q) != 0 && !u_dut.u_ctrl.rd_snoop_q) begin
          cands.push_back(line_of_no(u_dut.u_ctrl.rd_line_q));
        end
        if (k == 5 && u_dut.u_atomic.resv_valid_q) begin
          cands.push_back(line_of_no(u_dut.u_atomic.resv_line_q));
        end
        if (k == 6) begin
          for (int l = 0; l < NumLines; l++) if (n_pend[l] == 1 && !pend_sn[l]) cands.push_back(l);
        end
        li = (cands.size() != 0) ? cands[$urandom_range(cands.size()-1, 0)] :
            $urandom_range(NumLines - 1, 0);
        // The model follows one pending store per line at most; none may be on the port
        if (li >= 0 && (n_pend[li] == 0 || (n_pend[li] == 1 && !pend_sn[li])) &&
            !(st_valid && line_idx(
                st_addr
            ) == li) && !dca_line(
                li
            )) begin
          sn_li = li;
          sn_op = elm_snoop_op_e'($urandom_range(2, 0));
          sn_write = inv_op(sn_op) && ($urandom_range(1, 0) == 1);
          sn_pend = (n_pend[li] == 1);
          sn_applied = 1'b0;
          sn_cyc = cyc;
          win[li] = 1'b1;
          for (int k2 = 0; k2 < 4; k2++) begin
            old_v[li*4+k2] = cand[li*4+k2];
            if (sn_pend && pend_row[li] == li * 4 + k2) begin
              foreach (pend_pre[li][i]) add_q(old_v[li*4+k2], pend_pre[li][i]);
            end
          end
          sn_req.ac_valid <= 1'b1;
          sn_req.ac.op <= sn_op;
          sn_req.ac.line_addr <= (AxiAddrW - 6)'(line_addr(li) >> 6);
          sn_state = SnAc;
          sn_ac_cyc = 64'h7fff_ffff_ffff_ffff;
        end
      end
      // ---- stores ----
      if (!st_valid || st_ready) begin
        st_valid <= 1'b0;
        if (stores_on && $urandom_range(99, 0) < 35) begin
          li = $urandom_range(NumLines - 1, 0);
          if (!(sn_state != SnIdle && sn_li == li) && !dca_line(li)) begin
            st_addr = line_addr(li) + addr_t'($urandom_range(3, 0)) * 16;
            st_row = li * 4 + int'(st_addr[5:4]);
            ns.paddr = st_addr;
            ns.data = rnd128();
            ns.be = 16'($urandom());
            if (ns.be == '0) ns.be = 16'h1;
            st_req <= ns;
            st_valid <= 1'b1;
          end
        end
      end
      // ---- atomic ports ----
      resv_clear <= ($urandom_range(99, 0) < 1);
      for (int p = 0; p < DcaNumPorts; p++) begin
        if (dca_valid[p] && dca_ready[p]) begin
          dca_valid[p] <= 1'b0;
        end else if (!dca_valid[p] && !dca_ent[p].busy && atom_on && $urandom_range(
                99, 0
            ) < 3) begin
          li = $urandom_range(NumLines - 1, 0);
          if (!(sn_state != SnIdle && sn_li == li) && !(st_valid && line_idx(st_addr) == li)) begin
            dq = '0;
            dq.op = (p == 0) ? DcaLr : DcaRead;
            dq.size = 2'd3;
            dq.paddr = line_addr(li) + addr_t'($urandom_range(7, 0)) * 8;
            r = li * 4 + int'(dq.paddr[5:4]);
            dca_ent[p].busy = 1'b1;
            dca_ent[p].req = dq;
            dca_ent[p].ok = cand[r];
            if (n_pend[li] != 0 && pend_row[li] == r) begin
              foreach (pend_pre[li][i]) add_q(dca_ent[p].ok, pend_pre[li][i]);
            end
            dca_req[p] <= dq;
            dca_valid[p] <= 1'b1;
          end
        end
      end
      // ---- loads ----
      for (int p = 0; p < NP; p++) begin
        m2[p] = m1[p];
        m1[p] = m0[p];
        m0[p].valid = 1'b0;
        if (loads_on && $urandom_range(99, 0) < 60) begin
          if (replay_q.size() != 0 && $urandom_range(1, 0) == 1) begin
            m0[p] = replay_q.pop_front();
          end else begin
            m0[p].valid = 1'b1;
            m0[p].retries = 0;
            m0[p].addr = line_addr($urandom_range(NumLines - 1, 0)) +
                addr_t'($urandom_range(63, 0));
            m0[p].pcv = 1'b0;
            // A quarter of the loads walk rows of two adjacent lines with one PC (a stream the
            // prefetcher learns; its targets lie beyond the test's lines)
            if (stream_only || $urandom_range(3, 0) == 0) begin
              m0[p].addr = strm[p];
              m0[p].pcv = 1'b1;
              strm[p] = strm[p] + 16;
              if (strm[p][6:0] == 7'd0) begin
                strm[p] = line_addr(4 * $urandom_range(NumTags - 1, 0));
              end
            end
          end
          m0[p].kill = ($urandom_range(99, 0) < 3);
        end
        ld_req[p].valid <= m0[p].valid;
        ld_req[p].vidx <= m0[p].addr[PageOffW-1:0];
        ld_tag[p].valid <= m2[p].valid && !m2[p].kill;
        ld_tag[p].paddr <= m2[p].addr;
        ld_tag[p].cacheable <= 1'b1;
        ld_tag[p].ldq_idx <= 6'($urandom_range(31, 0));
        ld_tag[p].pc_valid <= m2[p].pcv;
        ld_tag[p].pc <= 12'h40 + 12'(p);
      end
    end
  end

  // A store to the line is still in the merge buffer, the RMW pipeline or a fill: read from
  // the design only to choose snoops the model can follow (a design that performed a store
  // later than it shows here would fail the value checks)
  function automatic bit line_pending(input int li);
    for (int e = 0; e < $size(u_dut.u_merge.state_q); e++) begin
      if (int'(u_dut.u_merge.state_q[e]) != 0 && line_idx(
              {u_dut.u_merge.row_q[e], 4'b0000}
          ) == li) begin
        return 1'b1;
      end
    end
    return u_dut.u_ctrl.fill_st_pend_o && (line_of_no(u_dut.u_ctrl.fill_line_q) == li);
  endfunction

  // The line of an atomic operation in flight (stores and snoops keep off it)
  function automatic bit dca_line(input int li);
    for (int p = 0; p < DcaNumPorts; p++) begin
      if ((dca_ent[p].busy || dca_valid[p]) && line_idx(dca_ent[p].req.paddr) == li) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  function automatic bit quiet();
    if (st_valid || !st_idle || rf_valid || wb_valid || wait_q.size() != 0) return 1'b0;
    if (sn_state != SnIdle || dca_valid != '0) return 1'b0;
    for (int p = 0; p < NP; p++) if (m0[p].valid || m1[p].valid || m2[p].valid) return 1'b0;
    for (int p = 0; p < DcaNumPorts; p++) if (dca_ent[p].busy) return 1'b0;
    for (int m = 0; m < NMshr; m++) if (rf_ent[m].busy) return 1'b0;
    for (int t = 0; t < 16; t++) if (wb_ent[t].busy) return 1'b0;
    return 1'b1;
  endfunction

  bit force_sn;
  int force_li;

  task automatic snoop_now(input int li);
    force_li = li;
    force_sn = 1'b1;
    @(posedge clk);
    while (force_sn || sn_state != SnIdle) @(posedge clk);
  endtask

  initial begin
    int unsigned n;
    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    loads_on = 1'b0;
    stores_on = 1'b0;
    atom_on = 1'b0;
    hold_b = 1'b1;
    force_sn = 1'b0;
    n_b_held = 0;
    sn_state = SnIdle;
    for (int c = 0; c < CovNum; c++) cov[c] = 0;
    for (int r = 0; r < NumRows; r++) begin
      mem_img[r] = rnd128();
      cand[r].push_back(mem_img[r]);
    end
    for (int l = 0; l < NumLines; l++) begin
      win[l] = 1'b0;
      n_pend[l] = 0;
      pend_sn[l] = 1'b0;
    end
    for (int m = 0; m < MaxMshrs; m++) begin
      rf_ent[m].busy = 1'b0;
      fwd_line[m] = -1;
    end
    for (int t = 0; t < 16; t++) begin
      wb_ent[t].busy = 1'b0;
      wb_early[t] = 1'b0;
    end
    for (int p = 0; p < DcaNumPorts; p++) dca_ent[p].busy = 1'b0;
    n_pf = 0;
    for (int p = 0; p < NP; p++) begin
      strm[p] = line_addr(4 * p);
      m0[p].valid = 1'b0;
      m1[p].valid = 1'b0;
      m2[p].valid = 1'b0;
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
    dca_valid = '0;
    dca_req = '0;
    resv_clear = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    loads_on = 1'b1;
    stores_on = 1'b1;
    atom_on = 1'b1;
    stream_only = 1'b0;
    while (cyc < longint'(SimCycles)) begin
      @(posedge clk);
      if (cyc % 10000 == 5000) hold_b = !hold_b;
    end
    stores_on = 1'b0;
    atom_on = 1'b0;
    stream_only = 1'b1;
    repeat (3000) @(posedge clk);
    loads_on = 1'b0;
    stores_on = 1'b0;
    atom_on = 1'b0;
    replay_q.delete();
    n = 0;
    while (n < 8 && cyc < longint'(SimCycles) + 5000) begin
      @(posedge clk);
      n = quiet() ? n + 1 : 0;
    end
    if (n < 8) fail("the cache does not become quiescent");
    for (int l = 0; l < NumLines; l++) snoop_now(l);
    for (int r = 0; r < NumRows; r++) begin
      if (!in_q(cand[r], mem_img[r])) begin
        fail($sformatf("final image row %0d: %h, model %h", r, mem_img[r], cand[r][0]));
      end
    end
    $display("INFO loads: %0d hits, %0d miss_ok, %0d nacks; %0d stores, %0d atomic reads", n_hit,
             n_miss, n_nack, n_st, n_dca);
    $display("INFO %0d refills, %0d write-backs, %0d snoops, B held %0d cycles", n_rf, n_wb,
             n_snoops, n_b_held);
    $display("COVER prefetch_issued %0d", n_pf);
    if (n_pf == 0) fail("cover point prefetch_issued not hit");
    for (int c = 0; c < CovNum; c++) begin
      $display("COVER %s %0d", cov_name[c], cov[c]);
      if (cov[c] == 0) fail($sformatf("cover point %s not hit", cov_name[c]));
    end
    if (errors == 0) begin
      $display("PASS tb_elm_dcache_coh");
      $finish;
    end else begin
      $display("FAIL tb_elm_dcache_coh: %0d errors, first shown above", errors);
      $fatal(1);
    end
  end

  initial begin
    #(2 * (SimCycles + 60000));
    $display("FAIL tb_elm_dcache_coh: watchdog expired at cycle %0d", cyc);
    $fatal(1);
  end

endmodule
