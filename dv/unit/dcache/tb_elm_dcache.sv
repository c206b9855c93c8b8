// tb_elm_dcache: unit testbench of elm_dcache (parameter CfgSel: 0 Application, 1 Management).
// Address range: 4 sets x 16 tags of main memory (64 lines, 256 rows), so evictions and write-backs
// are frequent. Drivers: loads on every pipe with the contract's timing (ld_req_i in M0 with vidx,
// pipe 1's flagged oldest at random; ld_tag_i two cycles later with paddr and cacheable = 1,
// response checked in that cycle; a few loads are killed in M2; nacked loads are replayed);
// committed stores of 1 to 8 bytes anywhere in a row (valid/ready); BIU responders for refills
// (random latency, beats critical row first, random order among MSHRs, some with a bus error on
// every beat) and write-backs (random latency); an L2-side snoop driver; the I-cache invalidation
// port. Reference model written here: the memory image (updated by each write-back response and by
// snoop CD data) and the architectural memory (updated by each accepted store). Checks: every hit
// returns the architectural row (a store taken in the same cycle may or may not be seen); every
// miss_ok load is completed by the refill_o beat of its bank with the architectural row, or with
// err when its refill had one; refill_o repeats the BIU beats with the MSHR of the request; one
// BiuRdLine per line at a time; no refill of a line whose write-back is not yet answered;
// write-back and CD rows are values the row has had; a line refilled with an error is not filled;
// snoop CR and CD against the model (exact while the cache is quiescent); one ic_inv per
// invalidating snoop before its CR; st_idle_o after draining; a line refilled without an error is
// requested again only after lsu_snoop_valid_o named it; a pipe-0 load loses its bank to pipe 1's
// oldest load in another set (nack); final image equal to the model after a clean-and-invalidate of
// every line. Ends with "PASS tb_elm_dcache" or "FAIL tb_elm_dcache: reason" (watchdog).
module tb_elm_dcache #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned NMshr = Cfg.DcacheMshrs;
  localparam int unsigned NWb = Cfg.WbBufEntries;
  localparam int unsigned SimCycles = 20000;
  localparam int unsigned SegCycles = 2500;  // traffic between two quiescent snoop phases
  localparam int unsigned DrainLimit = 4000;  // cycles allowed to reach quiescence
  localparam int unsigned MaxRetries = 400;  // nacks of one load before it counts as starved
  localparam int unsigned WaitLimit = 3000;  // cycles a miss_ok load may wait for its beat
  localparam int unsigned NumTags = 16;
  localparam int unsigned NumSets = 4;
  localparam int unsigned NumLines = NumTags * NumSets;
  localparam int unsigned NumRows = NumLines * 4;
  localparam logic [PaddrW-1:0] Base = 56'h0000_0000_8000_0000;

  typedef logic [PaddrW-1:0] addr_t;
  typedef logic [RowBytes*8-1:0] row_t;
  typedef logic [LineBytes*8-1:0] line_t;

  // Sets of the test (index bits [11:6])
  function automatic int unsigned set_of(input int unsigned s);
    case (s)
      0: return 0;
      1: return 1;
      2: return 37;
      default: return 63;
    endcase
  endfunction

  // Line number li (0..NumLines-1) to address and back
  function automatic addr_t line_addr(input int unsigned li);
    int unsigned t = li / NumSets;
    int unsigned s = set_of(li % NumSets);
    return Base + addr_t'(t) * 4096 + addr_t'(s) * 64;
  endfunction

  function automatic logic [PaddrW-1:LineOffW] line_no(input int unsigned li);
    addr_t a = line_addr(li);
    return a[PaddrW-1:LineOffW];
  endfunction

  function automatic int line_idx(input addr_t a);
    int s;
    s = -1;
    for (int i = 0; i < NumSets; i++) if (int'(a[11:6]) == int'(set_of(i))) s = i;
    if (s < 0 || a[PaddrW-1:16] != Base[PaddrW-1:16]) return -1;
    return int'(a[15:12]) * NumSets + s;
  endfunction

  function automatic int row_idx(input addr_t a);
    int li = line_idx(a);
    return (li < 0) ? -1 : li * 4 + int'(a[5:4]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clock, DUT
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  elm_dc_ld_req_t [NP-1:0] ld_req;
  elm_dc_ld_tag_t [NP-1:0] ld_tag;
  elm_dc_ld_rsp_t [NP-1:0] ld_rsp;
  elm_dc_refill_t          refill;
  logic                    st_valid;
  elm_dc_st_req_t          st_req;
  logic                    st_ready;
  logic                    st_idle;
  logic                    rf_valid;
  elm_biu_req_t            rf_req;
  logic                    rf_ready;
  elm_biu_rsp_t            rf_rsp;
  logic                    wb_valid;
  elm_biu_req_t            wb_req;
  logic                    wb_ready;
  elm_biu_rsp_t            wb_rsp;
  elm_snoop_req_t          sn_req;
  elm_snoop_rsp_t          sn_rsp;
  logic                    ic_inv_valid;
  logic [PaddrW-1:LineOffW] ic_inv_line;
  logic                    ic_inv_ready;
  logic                    lsu_sn_valid;
  logic [PaddrW-1:LineOffW] lsu_sn_line;
  elm_err_event_t          err_ev;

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
      .dca_req_valid_i   ('0),
      .dca_req_i         ('0),
      .dca_req_ready_o   (),
      .dca_rsp_o         (),
      .resv_clear_i      (1'b0),
      .snoop_req_i       (sn_req),
      .snoop_rsp_o       (sn_rsp),
      .ic_inv_valid_o    (ic_inv_valid),
      .ic_inv_line_o     (ic_inv_line),
      .ic_inv_ready_i    (ic_inv_ready),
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
    if (errors < 40) $display("ERROR tb_elm_dcache @cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  function automatic row_t rnd128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------
  row_t   mem_img [NumRows];  // memory behind the cache (L2)
  row_t   arch    [NumRows];  // architectural memory
  row_t   hist    [NumRows][$];  // every value a row has had
  longint last_st [NumLines];  // cycle of the last store taken to the line
  longint last_idle;  // last cycle st_idle_o was seen high
  bit     no_fill [NumLines];  // refilled with a bus error, not refilled since
  // Refilled without an error and not reported to the LSU since (lsu_snoop_valid_o): a line
  // leaves the cache only by an eviction or an invalidation, and each must be reported, so a
  // second refill request of such a line is an error (the LSU's load-order marks need it)
  bit     unreported[NumLines];
  bit     known_absent[NumLines];  // certainly not in the cache (quiescent knowledge)
  bit     known_clean [NumLines];  // certainly present and clean (within one quiet phase)
  longint blk_store[NumLines];  // no stores to the line before this cycle (error refill)

  // +trace_row=HEX (an address): prints every event of that row, for reproductions
  int trace_r;

  function automatic void trace(input int r, input string msg);
    if (r == trace_r) $display("TRACE @cycle %0d row %0d: %s", cyc, r, msg);
  endfunction

  function automatic void set_row(input int r, input row_t v);
    trace(r, $sformatf("model value %h", v));
    arch[r] = v;
    if (hist[r][$] != v) hist[r].push_back(v);
  endfunction

  // The model's line differs from memory: only a dirty cache line can hold it
  function automatic bit model_dirty(input int li);
    for (int r = 0; r < 4; r++) if (mem_img[li*4+r] != arch[li*4+r]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit in_hist(input int r, input row_t v);
    for (int i = 0; i < hist[r].size(); i++) if (hist[r][i] == v) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Load pipes
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    bit          kill;      // ld_tag valid low in M2
    addr_t       addr;
    int unsigned retries;
    bit          oldest;    // ld_req_i.oldest (pipe 1 only)
    bit          lost;      // pipe 0: pipe 1's oldest load took the bank in another set
  } ld_t;

  typedef struct {
    int unsigned mshr;
    int unsigned bank;
    int          row;
    row_t        exp;
    row_t        alt;       // value with the store taken in the load's M2 cycle
    bit          has_alt;
    longint      cyc;
  } wait_t;

  ld_t   m0    [NP];  // request in the current cycle
  ld_t   m1    [NP];
  ld_t   m2    [NP];  // tag in the current cycle
  ld_t   replay_q[$];
  wait_t wait_q[$];
  bit    loads_on;
  bit    stores_on;
  int    mshr_line[MaxMshrs];  // line of each MSHR as named by miss_ok or the refill, -1 none
  int unsigned n_hit, n_miss, n_nack, n_merge, n_refill_err, n_miss_after_err, n_wb, n_hazard;
  int unsigned n_clash_old;  // pipe-0 loads that lost their bank to pipe 1's oldest load
  int unsigned n_st, n_cd_dirty, n_cr_absent, n_cr_clean_hit, n_snoops;

  // ---------------------------------------------------------------------------------------------
  // BIU responders
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit          busy;
    int          li;
    int unsigned crit;
    bit          err;
    int unsigned sent;
    longint      next_cyc;
    row_t        data[4];
  } rf_ent_t;

  typedef struct {
    logic [1:0]  beat;
    row_t        data;
    logic        err;
    longint      cyc;
  } rf_exp_t;

  typedef struct {
    bit          busy;
    int          li;
    line_t       data;
    longint      due;
  } wb_ent_t;

  rf_ent_t rf_ent [MaxMshrs];  // by tag (MSHR); entries from NMshr on stay unused
  rf_exp_t rf_exp [MaxMshrs][$];
  wb_ent_t wb_ent [16];  // by tag (write-back entry)
  int unsigned rf_err_pct;

  function automatic bit wb_pending(input int li);
    for (int t = 0; t < 16; t++) if (wb_ent[t].busy && wb_ent[t].li == li) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Snoop driver
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    SnIdle,
    SnAc,
    SnCr,
    SnCd
  } sn_state_e;

  typedef struct {
    elm_snoop_op_e op;
    int            li;
  } sn_cmd_t;

  sn_cmd_t     sn_q[$];
  sn_state_e   sn_state;
  sn_cmd_t     sn_cur;
  elm_snoop_cr_t sn_cr;
  int unsigned sn_beats;
  line_t       sn_data;
  int unsigned sn_ic_seen;
  int unsigned sn_lsu_seen;
  bit          quiet;  // cache quiescent: snoop results are exact
  longint      sn_cyc;
  longint      sn_cr_cyc;

  function automatic bit inv_op(input elm_snoop_op_e op);
    return (op == SnoopInv) || (op == SnoopCleanInv);
  endfunction

  // Checks a complete snoop answer (CR, and CD when data follows) against the model
  function automatic void snoop_done();
    int li = sn_cur.li;
    bit mem_ok;
    n_snoops++;
    if (!sn_cr.hit && (sn_cr.dirty || sn_cr.data_follows)) begin
      fail($sformatf("snoop line %0d: CR dirty/data_follows without hit", li));
    end
    if (sn_cr.data_follows != (sn_cr.dirty && sn_cur.op != SnoopInv)) begin
      fail($sformatf(
           "snoop op %0d line %0d: data_follows %0b with dirty %0b",
           sn_cur.op,
           li,
           sn_cr.data_follows,
           sn_cr.dirty
           ));
    end
    if (inv_op(sn_cur.op) && sn_ic_seen != 1) begin
      fail($sformatf(
           "snoop op %0d line %0d: %0d I-cache invalidations before CR", sn_cur.op, li, sn_ic_seen
           ));
    end
    if (!inv_op(sn_cur.op) && sn_ic_seen != 0) begin
      fail($sformatf("clean snoop line %0d sent an I-cache invalidation", li));
    end
    if (!sn_cr.hit) n_cr_absent++;
    for (int r = 0; r < 4; r++) begin
      trace(li * 4 + r, $sformatf(
            "snoop op %0d (AC at %0d, CR at %0d) hit %0b dirty %0b %0b %h",
            sn_cur.op,
            sn_cyc,
            sn_cr_cyc,
            sn_cr.hit,
            sn_cr.dirty,
            sn_cr.data_follows,
            sn_data[r*128+:128]
            ));
    end
    if (sn_cr.data_follows) begin
      n_cd_dirty++;
      for (int r = 0; r < 4; r++) begin
        if (quiet && sn_data[r*128+:128] != arch[li*4+r]) begin
          fail($sformatf(
               "snoop line %0d row %0d: CD %h, model %h", li, r, sn_data[r*128+:128], arch[li*4+r]
               ));
        end else if (!in_hist(li * 4 + r, sn_data[r*128+:128])) begin
          fail($sformatf(
               "snoop line %0d row %0d: CD %h was never the row's value", li, r, sn_data[r*128+:128]
               ));
        end
        mem_img[li*4+r] = sn_data[r*128+:128];
      end
    end
    if (quiet) begin
      mem_ok = 1'b1;
      for (int r = 0; r < 4; r++) if (mem_img[li*4+r] != arch[li*4+r]) mem_ok = 1'b0;
      if (!sn_cr.dirty && !mem_ok) begin
        fail($sformatf(
             "snoop op %0d line %0d: not dirty but memory differs from the model", sn_cur.op, li));
      end
      if (known_absent[li] && sn_cr.hit) begin
        fail($sformatf("snoop line %0d: hit on a line that is not in the cache", li));
      end
      if (known_clean[li] && (!sn_cr.hit || sn_cr.dirty)) begin
        fail($sformatf(
             "snoop line %0d: hit %0b dirty %0b on a line known clean", li, sn_cr.hit, sn_cr.dirty
             ));
      end
      if (inv_op(sn_cur.op) && sn_cr.hit && sn_lsu_seen == 0) begin
        fail($sformatf("invalidating snoop line %0d hit without lsu_snoop_valid_o", li));
      end
      if (sn_cr.hit && !sn_cr.dirty) n_cr_clean_hit++;
      // Invalidate discards dirty data: the architectural line is memory's again
      if (sn_cur.op == SnoopInv && sn_cr.dirty) begin
        for (int r = 0; r < 4; r++) set_row(li * 4 + r, mem_img[li*4+r]);
      end
      known_absent[li] = inv_op(sn_cur.op);
      known_clean[li] = !inv_op(sn_cur.op) && sn_cr.hit;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------------------------
  addr_t  st_addr;  // store on the port
  int     st_row;
  bit     st_acc;
  row_t   st_new;  // row value after the store of this cycle
  bit     prev_st_acc;
  int     rf_busy_cnt;

  function automatic row_t apply_store(input row_t v, input elm_dc_st_req_t s);
    row_t o = v;
    for (int b = 0; b < RowBytes; b++) if (s.be[b]) o[b*8+:8] = s.data[b*8+:8];
    return o;
  endfunction

  always @(posedge clk) begin
    int r;
    int li;
    int tg;
    int k;
    int pick[$];
    bit ok;
    int unsigned nk;
    elm_dc_ld_rsp_t rs;
    wait_t  w;
    rf_exp_t fe;
    ld_t    nl;
    elm_dc_st_req_t ns;
    int unsigned b0;
    int unsigned len;
    if (rst_n) begin
      cyc <= cyc + 1;
      if (st_idle) last_idle = cyc;
      if (err_ev.valid) begin
        fail($sformatf(
             "error event src %0d sev %0d addr %h without an injected fault",
             err_ev.src,
             err_ev.sev,
             err_ev.addr
             ));
      end
      // ---- store of this cycle (applied after the loads' checks) ----
      st_acc = st_valid && st_ready;
      if (st_acc) begin
        st_new = apply_store(arch[st_row], st_req);
        trace(st_row, $sformatf("store be %h data %h", st_req.be, st_req.data));
      end
      if (prev_st_acc && st_idle) fail("st_idle_o high in the cycle after a store was taken");
      prev_st_acc = st_acc;
      // ---- load responses (M2) ----
      for (int p = 0; p < NP; p++) begin
        rs = ld_rsp[p];
        nk = 32'(rs.hit) + 32'(rs.miss_ok) + 32'(rs.nack);
        if ($isunknown({rs.hit, rs.miss_ok, rs.nack})) begin
          fail($sformatf("pipe %0d: X in the load response", p));
        end
        if (!m2[p].valid || m2[p].kill) begin
          if (nk != 0) fail($sformatf("pipe %0d: response without a load in M2", p));
          if (m2[p].valid && m2[p].kill) begin
            li = line_idx(m2[p].addr);
            known_absent[li] = 1'b0;
          end
        end else begin
          r = row_idx(m2[p].addr);
          li = r / 4;
          known_absent[li] = 1'b0;
          if (nk != 1) begin
            fail($sformatf(
                 "pipe %0d addr %h: hit %0b miss_ok %0b nack %0b",
                 p,
                 m2[p].addr,
                 rs.hit,
                 rs.miss_ok,
                 rs.nack
                 ));
          end else if (m2[p].lost && !rs.nack) begin
            fail($sformatf(
                 "pipe %0d addr %h: served although pipe 1's oldest load took its bank",
                 p,
                 m2[p].addr
                 ));
          end else if (rs.ecc_single || rs.ecc_double) begin
            fail($sformatf("pipe %0d addr %h: ECC flag without an injected fault", p, m2[p].addr));
          end else if (rs.hit) begin
            n_hit++;
            trace(r, $sformatf("pipe %0d hit %h", p, rs.data));
            if (no_fill[li]) begin
              fail($sformatf(
                   "pipe %0d addr %h: hit on a line whose refill had a bus error", p, m2[p].addr));
            end
            if (rs.data != arch[r] && !(st_acc && st_row == r && rs.data == st_new)) begin
              fail($sformatf(
                   "pipe %0d addr %h: hit data %h, model %h", p, m2[p].addr, rs.data, arch[r]));
            end
          end else if (rs.miss_ok) begin
            n_miss++;
            trace(r, $sformatf("pipe %0d miss_ok MSHR %0d", p, rs.mshr_id));
            if (no_fill[li]) n_miss_after_err++;
            if (int'(rs.mshr_id) >= int'(NMshr)) begin
              fail($sformatf("pipe %0d: mshr_id %0d out of range", p, rs.mshr_id));
            end else begin
              if (mshr_line[rs.mshr_id] >= 0 && mshr_line[rs.mshr_id] != li) begin
                fail($sformatf(
                     "pipe %0d addr %h: miss_ok names MSHR %0d of line %0d",
                     p,
                     m2[p].addr,
                     rs.mshr_id,
                     mshr_line[rs.mshr_id]
                     ));
              end
              if (mshr_line[rs.mshr_id] == li) n_merge++;
              if (wb_pending(li) || (wb_valid && line_idx(wb_req.addr) == li)) n_hazard++;
              mshr_line[rs.mshr_id] = li;
              w.mshr = int'(rs.mshr_id);
              w.bank = int'(m2[p].addr[5:4]);
              w.row = r;
              w.exp = arch[r];
              w.has_alt = st_acc && st_row == r;
              w.alt = st_new;
              w.cyc = cyc;
              wait_q.push_back(w);
            end
          end else begin
            n_nack++;
            nl = m2[p];
            nl.retries++;
            if (nl.retries > MaxRetries) begin
              fail($sformatf("load %h nacked %0d times", nl.addr, nl.retries));
            end else begin
              replay_q.push_back(nl);
            end
          end
        end
      end
      // ---- refill broadcast ----
      if (refill.valid) begin
        if (int'(refill.mshr_id) >= int'(NMshr) || rf_exp[refill.mshr_id].size() == 0) begin
          fail($sformatf("refill_o beat for MSHR %0d with no BIU beat behind it", refill.mshr_id));
        end else begin
          fe = rf_exp[refill.mshr_id].pop_front();
          if (refill.beat != fe.beat || refill.data != fe.data || refill.err != fe.err) begin
            fail($sformatf(
                 "refill_o MSHR %0d beat %0d err %0b data %h, BIU gave %0d %0b %h",
                 refill.mshr_id,
                 refill.beat,
                 refill.err,
                 refill.data,
                 fe.beat,
                 fe.err,
                 fe.data
                 ));
          end
          for (int i = wait_q.size() - 1; i >= 0; i--) begin
            if (wait_q[i].mshr == int'(refill.mshr_id) && wait_q[i].bank == int'(refill.beat) &&
                wait_q[i].cyc < cyc) begin
              w = wait_q[i];
              if (refill.err != fe.err) begin
                fail("waiting load: refill err flag differs from the BIU beat");
              end else if (!refill.err && refill.data != w.exp &&
                           !(w.has_alt && refill.data == w.alt)) begin
                fail($sformatf(
                     "load of row %0d completed by refill MSHR %0d with %h, model %h",
                     w.row,
                     w.mshr,
                     refill.data,
                     w.exp
                     ));
              end
              wait_q.delete(i);
            end
          end
          if (rf_exp[refill.mshr_id].size() == 0 && !rf_ent[refill.mshr_id].busy) begin
            mshr_line[refill.mshr_id] = -1;
          end
        end
      end
      for (int m = 0; m < NMshr; m++) begin
        if (rf_exp[m].size() != 0 && cyc - rf_exp[m][0].cyc > 4) begin
          fail($sformatf("BIU beat of MSHR %0d not broadcast on refill_o", m));
          void'(rf_exp[m].pop_front());
        end
      end
      for (int i = 0; i < wait_q.size(); i++) begin
        if (cyc - wait_q[i].cyc == longint'(WaitLimit)) begin
          fail($sformatf(
               "miss_ok load of row %0d (MSHR %0d) never completed", wait_q[i].row, wait_q[i].mshr
               ));
        end
      end
      // ---- now the store of this cycle ----
      if (st_acc) begin
        n_st++;
        set_row(st_row, st_new);
        last_st[st_row/4] = cyc;
        known_absent[st_row/4] = 1'b0;
        known_clean[st_row/4] = 1'b0;
      end
      // ---- evictions and invalidations reported to the LSU ----
      if (lsu_sn_valid && line_idx({lsu_sn_line, {LineOffW{1'b0}}}) >= 0) begin
        unreported[line_idx({lsu_sn_line, {LineOffW{1'b0}}})] = 1'b0;
      end
      // ---- refill requests ----
      if (rf_valid && rf_ready) begin
        li = line_idx(rf_req.addr);
        tg = int'(rf_req.tag);
        if (li >= 0 && unreported[li]) begin
          fail($sformatf(
               "refill of line %0d again, its eviction or invalidation never reached the LSU", li));
        end
        if (rf_req.op != BiuRdLine || li < 0 || rf_req.addr[3:0] != 4'd0) begin
          fail($sformatf("refill request op %0d addr %h", rf_req.op, rf_req.addr));
        end else if (tg >= int'(NMshr) || rf_ent[tg].busy) begin
          fail($sformatf("refill request tag %0d not a free MSHR", rf_req.tag));
        end else begin
          for (int m = 0; m < NMshr; m++) begin
            if (rf_ent[m].busy && rf_ent[m].li == li) begin
              fail($sformatf("second BiuRdLine for line %0d (MSHR %0d and %0d)", li, m, rf_req.tag
                   ));
            end
          end
          if (wb_pending(li) || (wb_valid && line_idx(wb_req.addr) == li)) begin
            fail($sformatf("refill of line %0d before its write-back was answered", li));
          end
          if (mshr_line[tg] >= 0 && mshr_line[tg] != li) begin
            fail($sformatf(
                 "refill tag %0d for line %0d, miss_ok named it for line %0d",
                 rf_req.tag,
                 li,
                 mshr_line[tg]
                 ));
          end
          mshr_line[tg] = li;
          rf_ent[tg].busy = 1'b1;
          rf_ent[tg].li = li;
          rf_ent[tg].crit = int'(rf_req.addr[5:4]);
          rf_ent[tg].sent = 0;
          rf_ent[tg].next_cyc = cyc + longint'($urandom_range(30, 2));
          // A bus error only where no store to the line can be waiting (stores waiting on a
          // failed refill are dropped by design and reported)
          rf_ent[tg].err = ($urandom_range(99, 0) < rf_err_pct) &&
              (last_st[li] < last_idle) && !(st_valid && line_idx(st_addr) == li);
          unreported[li] = !rf_ent[tg].err;
          if (rf_ent[tg].err) begin
            blk_store[li] = longint'(64'h7fff_ffff_ffff_ffff);
            n_refill_err++;
          end else begin
            no_fill[li] = 1'b0;
          end
          known_absent[li] = 1'b0;
          for (int i = 0; i < 4; i++) rf_ent[tg].data[i] = mem_img[li*4+i];
          for (int i = 0; i < 4; i++) begin
            trace(li * 4 + i, $sformatf(
                  "refill MSHR %0d err %0b data %h", tg, rf_ent[tg].err, mem_img[li*4+i]));
          end
        end
      end
      // ---- write-back requests ----
      if (wb_valid && wb_ready) begin
        li = line_idx(wb_req.addr);
        if (wb_req.op != BiuWrLine || li < 0 || wb_req.addr[5:0] != 6'd0) begin
          fail($sformatf("write-back request op %0d addr %h", wb_req.op, wb_req.addr));
        end else if (int'(wb_req.tag) >= int'(NWb) || wb_ent[wb_req.tag].busy) begin
          fail($sformatf("write-back tag %0d not a free entry", wb_req.tag));
        end else begin
          n_wb++;
          if (wb_pending(li)) fail($sformatf("second write-back of line %0d in flight", li));
          for (int m = 0; m < NMshr; m++) begin
            if (rf_ent[m].busy && rf_ent[m].li == li) begin
              fail($sformatf("write-back of line %0d while it is being refilled", li));
            end
          end
          for (int i = 0; i < 4; i++) begin
            if (!in_hist(li * 4 + i, wb_req.wdata[i*128+:128])) begin
              fail($sformatf(
                   "write-back line %0d row %0d: %h was never the row's value",
                   li,
                   i,
                   wb_req.wdata[i*128+:128]
                   ));
            end
          end
          for (int i = 0; i < 4; i++) begin
            trace(li * 4 + i, $sformatf(
                  "write-back tag %0d data %h", wb_req.tag, wb_req.wdata[i*128+:128]));
          end
          wb_ent[wb_req.tag] = '{1'b1, li, wb_req.wdata, cyc + longint'($urandom_range(60, 3))};
          known_absent[li] = 1'b0;
          known_clean[li] = 1'b0;
        end
      end
      // ---- responders: drive the next cycle ----
      rf_rsp <= '0;
      pick.delete();
      for (int m = 0; m < NMshr; m++) begin
        if (rf_ent[m].busy && rf_ent[m].next_cyc <= cyc) pick.push_back(m);
      end
      if (pick.size() != 0) begin
        k = pick[$urandom_range(pick.size() - 1, 0)];
        fe.beat = 2'((rf_ent[k].crit + rf_ent[k].sent) % 4);
        fe.data = rf_ent[k].data[fe.beat];
        fe.err = rf_ent[k].err;
        fe.cyc = cyc + 1;
        rf_exp[k].push_back(fe);
        rf_rsp.valid <= 1'b1;
        rf_rsp.tag <= 4'(k);
        rf_rsp.beat <= fe.beat;
        rf_rsp.last <= (rf_ent[k].sent == 3);
        rf_rsp.data <= fe.data;
        rf_rsp.err <= rf_ent[k].err ? BusSlvErr : BusOkay;
        if (rf_ent[k].err) no_fill[rf_ent[k].li] = 1'b1;
        rf_ent[k].sent++;
        rf_ent[k].next_cyc = cyc + longint'($urandom_range(3, 1));
        if (rf_ent[k].sent == 4) begin
          rf_ent[k].busy = 1'b0;
          if (rf_ent[k].err) blk_store[rf_ent[k].li] = cyc + 16;
        end
      end
      wb_rsp <= '0;
      for (int t = 0; t < 16; t++) begin
        if (wb_ent[t].busy && wb_ent[t].due <= cyc) begin
          for (int i = 0; i < 4; i++) mem_img[wb_ent[t].li*4+i] = wb_ent[t].data[i*128+:128];
          wb_ent[t].busy = 1'b0;
          wb_rsp.valid <= 1'b1;
          wb_rsp.tag <= 4'(t);
          wb_rsp.last <= 1'b1;
          wb_rsp.err <= BusOkay;
          break;
        end
      end
      rf_ready <= ($urandom_range(99, 0) < 70);
      wb_ready <= ($urandom_range(99, 0) < 70);
      ic_inv_ready <= ($urandom_range(99, 0) < 70);
      // ---- snoop channel ----
      if (sn_rsp.cr_valid && sn_state != SnCr) fail("CR without an outstanding AC");
      if (sn_rsp.cd_valid && sn_state != SnCd) fail("CD beat without a CR with data_follows");
      if (ic_inv_valid && ic_inv_ready) begin
        if ((sn_state != SnCr && sn_state != SnAc) || ic_inv_line != line_no(sn_cur.li)) begin
          fail($sformatf("I-cache invalidation of line %h outside its snoop", ic_inv_line));
        end
        sn_ic_seen++;
      end
      if (lsu_sn_valid && sn_state != SnIdle && lsu_sn_line == line_no(sn_cur.li)) begin
        sn_lsu_seen++;
      end
      case (sn_state)
        SnIdle: begin
          if (sn_q.size() != 0) begin
            sn_cur = sn_q.pop_front();
            sn_req.ac_valid <= 1'b1;
            sn_req.ac.op <= sn_cur.op;
            sn_req.ac.line_addr <= line_no(sn_cur.li);
            sn_ic_seen = 0;
            sn_lsu_seen = 0;
            sn_cyc = cyc;
            sn_state = SnAc;
          end
        end
        SnAc: begin
          if (sn_req.ac_valid && sn_rsp.ac_ready) begin
            sn_req.ac_valid <= 1'b0;
            sn_state = SnCr;
          end
        end
        SnCr: begin
          if (sn_rsp.cr_valid && sn_req.cr_ready) begin
            sn_cr = sn_rsp.cr;
            sn_cr_cyc = cyc;
            sn_beats = 0;
            if (sn_cr.data_follows) begin
              sn_state = SnCd;
            end else begin
              snoop_done();
              sn_state = SnIdle;
            end
          end
        end
        default: begin
          if (sn_rsp.cd_valid && sn_req.cd_ready) begin
            sn_data[sn_beats*128+:128] = sn_rsp.cd.data;
            if (sn_rsp.cd.last != (sn_beats == 3)) fail("CD last not on the fourth beat");
            sn_beats++;
            if (sn_beats == 4) begin
              snoop_done();
              sn_state = SnIdle;
            end
          end
        end
      endcase
      if (sn_state != SnIdle && cyc - sn_cyc > 2000) begin
        fail($sformatf("snoop op %0d line %0d not answered", sn_cur.op, sn_cur.li));
        sn_state = SnIdle;
        sn_req.ac_valid <= 1'b0;
      end
      sn_req.cr_ready <= ($urandom_range(99, 0) < 75);
      sn_req.cd_ready <= ($urandom_range(99, 0) < 75);
      // ---- stores: hold until ready, then maybe a new one ----
      if (!st_valid || st_ready) begin
        st_valid <= 1'b0;
        if (stores_on && $urandom_range(99, 0) < 30) begin
          li = $urandom_range(NumLines - 1, 0);
          if (blk_store[li] < cyc) begin
            st_addr = line_addr(li) + addr_t'($urandom_range(3, 0)) * 16;
            st_row = row_idx(st_addr);
            b0 = $urandom_range(15, 0);
            len = $urandom_range((16 - b0 < 8) ? 16 - b0 : 8, 1);
            ns.paddr = st_addr;
            ns.data = rnd128();
            ns.be = 16'(((1 << len) - 1) << b0);
            st_req <= ns;
            st_valid <= 1'b1;
          end
        end
      end
      // ---- loads: M2 tag from M1, M1 from M0, new M0 ----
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
          end
          m0[p].kill = ($urandom_range(99, 0) < 4);
          m0[p].oldest = (NP > 1) && (p == NP - 1) && ($urandom_range(99, 0) < 30);
          m0[p].lost = 1'b0;
        end
        ld_req[p].valid <= m0[p].valid;
        ld_req[p].vidx <= m0[p].addr[PageOffW-1:0];
        ld_req[p].oldest <= m0[p].valid && m0[p].oldest;
        ld_tag[p].valid <= m2[p].valid && !m2[p].kill;
        ld_tag[p].paddr <= m2[p].addr;
        ld_tag[p].cacheable <= 1'b1;
        ld_tag[p].ldq_idx <= 6'($urandom_range(31, 0));
      end
      // Bank arbitration rule: pipe 1's oldest load wins a bank clash (same bank, another set)
      // over pipe 0's load, which must then be nacked.
      if (NP > 1 && m0[0].valid && m0[NP-1].valid && m0[NP-1].oldest &&
          (m0[0].addr[5:4] == m0[NP-1].addr[5:4]) &&
          (m0[0].addr[11:6] != m0[NP-1].addr[11:6])) begin
        m0[0].lost = 1'b1;
        n_clash_old++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  function automatic bit cache_quiet();
    if (st_valid || !st_idle || rf_valid || wb_valid || wait_q.size() != 0) return 1'b0;
    for (int p = 0; p < NP; p++) if (m0[p].valid || m1[p].valid || m2[p].valid) return 1'b0;
    for (int m = 0; m < NMshr; m++) if (rf_ent[m].busy || rf_exp[m].size() != 0) return 1'b0;
    for (int t = 0; t < 16; t++) if (wb_ent[t].busy) return 1'b0;
    return 1'b1;
  endfunction

  task automatic quiesce(output bit ok);
    longint t0 = cyc;
    int unsigned n = 0;
    loads_on = 1'b0;
    stores_on = 1'b0;
    ok = 1'b0;
    while (cyc - t0 < longint'(DrainLimit)) begin
      @(posedge clk);
      n = cache_quiet() ? n + 1 : 0;
      if (n >= 8) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) fail("the cache does not become quiescent (stores, refills or write-backs stuck)");
  endtask

  task automatic run_snoops();
    while (sn_q.size() != 0 || sn_state != SnIdle) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Quiescent snoop phase: random ops on random lines, half of them dirty in the model
  task automatic snoop_phase();
    bit ok;
    int li;
    sn_cmd_t c;
    quiesce(ok);
    if (!ok) return;
    quiet = 1'b1;
    for (int i = 0; i < 24; i++) begin
      li = $urandom_range(NumLines - 1, 0);
      if ($urandom_range(1, 0) == 1) begin
        for (int j = 0; j < NumLines; j++) begin
          if (model_dirty((li + j) % NumLines)) begin
            li = (li + j) % NumLines;
            break;
          end
        end
      end
      c.li = li;
      c.op = elm_snoop_op_e'($urandom_range(2, 0));
      sn_q.push_back(c);
      // Repeat on the same line now and then: the second answer follows from the first
      if ($urandom_range(2, 0) == 0) begin
        c.op = elm_snoop_op_e'($urandom_range(2, 0));
        sn_q.push_back(c);
      end
      run_snoops();
    end
    quiet = 1'b0;
    for (int j = 0; j < NumLines; j++) known_clean[j] = 1'b0;
  endtask

  initial begin
    bit ok;
    sn_cmd_t c;
    longint seg_start;
    addr_t trace_a;
    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    trace_r = -1;
    if ($value$plusargs("trace_row=%h", trace_a)) trace_r = row_idx(trace_a);
    loads_on = 1'b0;
    stores_on = 1'b0;
    quiet = 1'b0;
    rf_err_pct = 5;
    last_idle = -1;
    prev_st_acc = 1'b0;
    sn_state = SnIdle;
    n_hit = 0;
    n_clash_old = 0;
    n_miss = 0;
    n_nack = 0;
    n_merge = 0;
    n_refill_err = 0;
    n_miss_after_err = 0;
    n_wb = 0;
    n_hazard = 0;
    n_st = 0;
    n_cd_dirty = 0;
    n_cr_absent = 0;
    n_cr_clean_hit = 0;
    n_snoops = 0;
    for (int r = 0; r < NumRows; r++) begin
      mem_img[r] = rnd128();
      arch[r] = mem_img[r];
      hist[r].push_back(mem_img[r]);
    end
    for (int l = 0; l < NumLines; l++) begin
      last_st[l] = -2;
      no_fill[l] = 1'b0;
      unreported[l] = 1'b0;
      known_absent[l] = 1'b1;  // the tags reset to Invalid
      known_clean[l] = 1'b0;
      blk_store[l] = 0;
    end
    for (int m = 0; m < NMshr; m++) begin
      mshr_line[m] = -1;
      rf_ent[m].busy = 1'b0;
    end
    for (int t = 0; t < 16; t++) wb_ent[t].busy = 1'b0;
    for (int p = 0; p < NP; p++) begin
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
    ic_inv_ready = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    // Traffic segments, each followed by a quiescent snoop phase; busy-time clean snoops
    while (cyc < longint'(SimCycles)) begin
      loads_on = 1'b1;
      stores_on = 1'b1;
      seg_start = cyc;
      while (cyc - seg_start < longint'(SegCycles)) begin
        @(posedge clk);
        if (sn_state == SnIdle && sn_q.size() == 0 && $urandom_range(99, 0) < 2) begin
          c.li = $urandom_range(NumLines - 1, 0);
          c.op = ($urandom_range(1, 0) == 1) ? SnoopClean : SnoopCleanInv;
          sn_q.push_back(c);
        end
      end
      run_snoops();
      snoop_phase();
      // Replayed loads resume with the next segment
    end
    // Drain: clean-and-invalidate every line, then every line must be absent
    replay_q.delete();
    quiesce(ok);
    quiet = 1'b1;
    for (int l = 0; l < NumLines; l++) begin
      c.li = l;
      c.op = SnoopCleanInv;
      sn_q.push_back(c);
    end
    run_snoops();
    for (int l = 0; l < NumLines; l++) begin
      c.li = l;
      c.op = SnoopInv;
      sn_q.push_back(c);
    end
    run_snoops();
    for (int r = 0; r < NumRows; r++) begin
      if (mem_img[r] != arch[r]) begin
        fail($sformatf(
             "final image row %0d (addr %h): %h, model %h",
             r,
             line_addr(
                 r / 4
             ) + addr_t'(int'(r % 4)) * 16,
             mem_img[r],
             arch[r]
             ));
      end
    end
    $display("INFO loads: %0d hits, %0d miss_ok (%0d merged), %0d nacks; %0d stores", n_hit,
             n_miss, n_merge, n_nack, n_st);
    $display("INFO refills with bus error %0d, misses after them %0d; write-backs %0d",
             n_refill_err, n_miss_after_err, n_wb);
    $display("INFO misses on a line whose write-back was not yet answered: %0d", n_hazard);
    $display("INFO pipe-0 loads that lost their bank to pipe 1's oldest load: %0d", n_clash_old);
    $display("INFO snoops %0d: CD with data %0d, absent %0d, clean hits %0d", n_snoops, n_cd_dirty,
             n_cr_absent, n_cr_clean_hit);
    // The checks must have had something to check
    if (n_hit == 0 || n_miss == 0 || n_nack == 0 || n_merge == 0 || n_wb == 0 ||
        n_refill_err == 0 || n_miss_after_err == 0 || n_hazard == 0 || n_cd_dirty == 0 ||
        n_cr_absent == 0 || n_cr_clean_hit == 0 || n_st == 0 || (NP > 1 && n_clash_old == 0))
        begin
      fail("a scenario of the test did not occur (see the INFO counts)");
    end
    if (errors == 0) begin
      $display("PASS tb_elm_dcache");
      $finish;
    end else begin
      $display("FAIL tb_elm_dcache: %0d errors, first shown above", errors);
      $fatal(1);
    end
  end

  initial begin
    #(2 * (SimCycles + 12 * DrainLimit + 20000));
    $display("FAIL tb_elm_dcache: watchdog expired at cycle %0d", cyc);
    $fatal(1);
  end

endmodule
