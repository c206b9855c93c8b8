// tb_elm_mmu: unit testbench of elm_mmu with an ITLB and a DTLB (elm_tlb) as in the core
// (parameter CfgSel: 0 Application, 1 Management).
// Random phase: Sv39 page tables of three address spaces and a global subtree (ptgen);
// lookups on every port (fetch, load, store, at-head flags, replays, abandoned requests);
// privilege, MPRV/MPP, SUM, MXR, satp and ASID changes; PMP regions with a flush; SFENCE.VMA of
// four kinds with the page-table change each orders (some during an A/D compare-and-swap);
// parity injection in every array; a D-cache port responder with random delay, back-pressure
// and one page of bus errors. Checks: each answer against tb_elm_mmu_ref in its lookup cycle;
// A (D for a store) set in an answered leaf; D only where a store at the ROB head asked; a
// wait limit; the round-robin service order (tb_elm_mmu_arb_check); every error event of the
// L2 TLB and the walk cache on err_o (tb_elm_mmu_err_check); cover points of the MMU chapter.
// Directed phases (expected values from tb_elm_mmu_err_ref): tag-field injection into each
// array with its record bound; two bad DTLB entries found by both pipes in one cycle (two
// records); then, after every miss and walk ended, the error sources forced to report in the
// same cycle, 16 times. Ends with "PASS tb_elm_mmu" or "FAIL tb_elm_mmu: reason".
module tb_elm_mmu #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;
  import elm_isa_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned NPort = NP + 1;  // port 0: ITLB, 1..NP: DTLB
  localparam int unsigned SimCycles = 80000;
  localparam int unsigned WaitLimit = 3000;
  localparam int unsigned HeadAfter = 12;  // replays before a request counts as at the head
  localparam int unsigned SquashPerMille = 15;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------------------------
  elm_csr_ctrl_t  csr;
  logic           flush;
  elm_sfence_t    sfence;
  elm_pmp_state_t pmp;
  elm_tlb_req_t [0:0]    ireq;
  elm_tlb_rsp_t [0:0]    irsp;
  elm_tlb_req_t [NP-1:0] dreq;
  elm_tlb_rsp_t [NP-1:0] drsp;
  logic [NP-1:0]         dhead;
  logic           imiss_valid;
  elm_tlb_miss_t  imiss;
  logic           imiss_ready;
  elm_tlb_fill_t  ifill;
  logic           dmiss_valid;
  elm_tlb_miss_t  dmiss;
  logic           dmiss_ready;
  elm_tlb_fill_t  dfill;
  logic           dca_valid;
  elm_dca_req_t   dca_req;
  logic           dca_ready;
  elm_dca_rsp_t   dca_rsp;
  elm_err_event_t ierr;
  elm_err_event_t derr;
  elm_err_event_t merr;
  logic           inj_i;
  logic           inj_d;
  logic [3:0]     inj_m;       // arm pulse: 0 L2 TLB, 1 walk cache, 2 ITLB, 3 DTLB
  elm_inj_t [3:0] inj_m_q;     // armed injections of the arrays (one-shot)
  logic [3:0]     inj_m_done;
  logic           perf_im;
  logic           perf_dm;
  logic           perf_l2m;
  logic           perf_walk;

  elm_tlb #(
      .Cfg     (Cfg),
      .Entries (Cfg.ItlbEntries),
      .NumPorts(1),
      .IsInstr (1'b1)
  ) u_itlb (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .csr_ctrl_i  (csr),
      .flush_i     (flush),
      .sfence_i    (sfence),
      .req_i       (ireq),
      .at_head_i   (1'b1),
      .rsp_o       (irsp),
      .miss_valid_o(imiss_valid),
      .miss_o      (imiss),
      .miss_ready_i(imiss_ready),
      .fill_i      (ifill),
      .err_o       (ierr),
      .inj_i       (inj_m_q[2]),
      .inj_done_o  (inj_m_done[2])
  );

  elm_tlb #(
      .Cfg     (Cfg),
      .Entries (Cfg.DtlbEntries),
      .NumPorts(NP),
      .IsInstr (1'b0)
  ) u_dtlb (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .csr_ctrl_i  (csr),
      .flush_i     (flush),
      .sfence_i    (sfence),
      .req_i       (dreq),
      .at_head_i   (dhead),
      .rsp_o       (drsp),
      .miss_valid_o(dmiss_valid),
      .miss_o      (dmiss),
      .miss_ready_i(dmiss_ready),
      .fill_i      (dfill),
      .err_o       (derr),
      .inj_i       (inj_m_q[3]),
      .inj_done_o  (inj_m_done[3])
  );

  elm_mmu #(
      .Cfg(Cfg)
  ) u_mmu (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .csr_ctrl_i       (csr),
      .flush_i          (flush),
      .sfence_i         (sfence),
      .pmp_i            (pmp),
      .itlb_miss_valid_i(imiss_valid),
      .itlb_miss_i      (imiss),
      .itlb_miss_ready_o(imiss_ready),
      .itlb_fill_o      (ifill),
      .dtlb_miss_valid_i(dmiss_valid),
      .dtlb_miss_i      (dmiss),
      .dtlb_miss_ready_o(dmiss_ready),
      .dtlb_fill_o      (dfill),
      .dca_req_valid_o  (dca_valid),
      .dca_req_o        (dca_req),
      .dca_req_ready_i  (dca_ready),
      .dca_rsp_i        (dca_rsp),
      .err_o            (merr),
      .inj_l2tlb_i      (inj_m_q[0]),
      .inj_wc_i         (inj_m_q[1]),
      .inj_done_o       (inj_m_done[1:0]),
      .perf_itlb_miss_o (perf_im),
      .perf_dtlb_miss_o (perf_dm),
      .perf_l2tlb_miss_o(perf_l2m),
      .perf_walk_o      (perf_walk)
  );

  // Error events of the MMU's sources against its error port
  localparam int unsigned NumErrSrc = 2 + Cfg.NumWalkers;

  tb_elm_mmu_err_check #(
      .NumSrc(NumErrSrc),
      .MaxLat(NumErrSrc + 1)
  ) u_err_check (
      .clk_i (clk),
      .rst_ni(rst_n),
      .src_i ({u_mmu.wc_err, u_mmu.l2_err}),
      .out_i (merr)
  );

  // Service order of the slots (L2 TLB, walkers, fill stage) against its model
  tb_elm_mmu_arb_check #(
      .NumSrc(NPort),
      .NW    (Cfg.NumWalkers)
  ) u_arb_check (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .want_l2_i  (u_mmu.want_l2),
      .want_walk_i(u_mmu.want_walk),
      .want_fill_i(u_mmu.want_fill),
      .l2_ready_i (u_mmu.l2_req_ready),
      .wk_busy_i  (u_mmu.wk_busy),
      .gnt_l2_i   (u_mmu.gnt_l2),
      .gnt_walk_i (u_mmu.gnt_walk),
      .gnt_wkr_i  (u_mmu.gnt_wkr),
      .gnt_fill_i (u_mmu.gnt_fill)
  );

  // One-shot injections of the L2 TLB, the walk cache and the micro-TLBs, as the safety unit
  // arms them: a pulse of inj_m (inj_i, inj_d for the ITLB and DTLB) arms one (any entry; one
  // or two bits, alternately, the micro-TLBs flip one; the bit position steps through the
  // first 80), the array's done pulse disarms it. The positions are not drawn
  // from the random stream, which the stimulus uses alone.
  int unsigned n_inj_arm;
  bit          tag_mode;     // directed phase: one bit at tag_pos, never double
  int unsigned tag_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_m_q   <= '0;
      n_inj_arm <= 0;
    end else begin
      for (int k = 0; k < 4; k++) begin
        // the micro-TLBs' arm pulses come from inj_i and inj_d
        if (inj_m_done[k]) begin
          inj_m_q[k].arm <= 1'b0;
        end else if ((inj_m[k] || (k == 2 && inj_i) || (k == 3 && inj_d)) && !inj_m_q[k].arm) begin
          inj_m_q[k] <= '{
              arm: 1'b1,
              dbl: tag_mode ? 1'b0 : n_inj_arm[0],
              any_idx: 1'b1,
              idx: '0,
              bitpos: tag_mode ? 8'(tag_pos) : 8'((n_inj_arm * 37) % 80)
          };
          n_inj_arm <= n_inj_arm + 1;
        end
      end
    end
  end

  // A/D compare-and-swap in flight in some walker (for the SFENCE.VMA race)
  logic cas_busy;
  assign cas_busy = |u_mmu.wk_cas_busy;

  // ---------------------------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------------------------
  tb_elm_mmu_mem     mem;
  tb_elm_mmu_ref     ref_model;
  tb_elm_mmu_ptgen   ptgen;
  tb_elm_mmu_err_ref err_ref;

  // Architectural state driven into the DUT
  int unsigned     cur_as;
  int unsigned     asid_of[tb_elm_mmu_ptgen::NumAs];

  // Per-port request: active (driven every cycle until answered), its expected result
  bit              rq_active[NPort];
  bit              rq_driven[NPort];
  longint unsigned rq_va[NPort];
  int unsigned     rq_acc[NPort];
  bit              rq_head[NPort];
  int unsigned     rq_wait[NPort];
  tb_elm_mmu_result_t rq_exp[NPort];

  // Pages with an abandoned request whose miss may still be walked (squashed accesses)
  bit              squashed_page[longint unsigned];
  // Leaf PTE addresses that a store at the ROB head asked for (D may be set)
  bit              store_head_pte[longint unsigned];

  // Counters and cover points
  int unsigned n_checked;
  int unsigned n_page_fault;
  int unsigned n_access_fault;
  int unsigned n_super;
  int unsigned n_xlat;
  int unsigned n_ident;
  int unsigned n_cas;
  int unsigned n_cas_fail;
  int unsigned n_sfence[4];
  int unsigned n_sfence_cas;
  int unsigned n_squash_walk;
  int unsigned n_squash;
  int unsigned n_par_err;
  int unsigned n_multi_run;
  int unsigned n_l2_hit;
  int unsigned n_walk;
  int unsigned n_flush;
  int unsigned n_dual_dmiss;  // cycles with a DTLB miss outstanding on every address pipe
  int unsigned n_dual_dwalk;  // cycles with two walkers walking for data accesses
  int unsigned n_l2_b2b;      // L2 TLB lookups taken in consecutive cycles
  bit          l2_take_q;
  int unsigned errors;
  time         last_ctl_t;    // last privilege, status or address-space change

  task automatic fail(string msg);
    $display("FAIL tb_elm_mmu: %s (time %0t)", msg, $time);
    errors++;
    if (errors > 10) begin
      $finish;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // D-cache atomic port responder: one request at a time, random delay, random back-pressure;
  // the operation is performed on the memory image in the cycle of the response.
  // ---------------------------------------------------------------------------------------------
  bit           dca_busy;
  int unsigned  dca_delay;
  elm_dca_req_t dca_held;

  task automatic dca_step();
    dca_rsp = '0;
    if (dca_busy) begin
      if (dca_delay == 0) begin
        longint unsigned old;
        dca_rsp.valid = 1'b1;
        dca_rsp.client = dca_held.client;
        if (mem.is_bad(64'(dca_held.paddr))) begin
          dca_rsp.bus_err = 1'b1;
        end else begin
          old = mem.read64(64'(dca_held.paddr));
          dca_rsp.rdata = old;
          if (dca_held.op == DcaCas) begin
            n_cas++;
            if (old == dca_held.cmp) begin
              mem.write64(64'(dca_held.paddr), dca_held.wdata);
              if (dca_held.wdata[7] && !old[7] && !store_head_pte.exists(64'(dca_held.paddr))) begin
                fail($sformatf("D set in PTE %h without a store at the ROB head", dca_held.paddr));
                for (int w = 0; w < Cfg.NumWalkers; w++) begin
                  $display("  walker %0d busy %0d cas %0d vpn %h acc %0d allow %0d adu %0d", w,
                           u_mmu.wk_busy[w], u_mmu.wk_cas_busy[w], u_mmu.wk_cmd[w].vpn,
                           u_mmu.wk_cmd[w].access, u_mmu.wk_cmd[w].ad_allow,
                           u_mmu.wk_cmd[w].ad_update);
                end
                for (int w = 0; w < Cfg.NumWalkers; w++) begin
                  if (u_mmu.wk_cas_busy[w]) begin
                    tb_elm_mmu_result_t rw;
                    tb_elm_mmu_result_t rc;
                    longint unsigned wva;
                    wva = 64'(u_mmu.wk_cmd[w].vpn) << 12;
                    if (wva[38]) wva = wva | 64'hffff_ff80_0000_0000;
                    rw = ref_model.translate(wva, 2, int'(u_mmu.wk_cmd[w].eff_priv), 1'b0, 0,
                                             u_mmu.wk_cmd[w].sum, u_mmu.wk_cmd[w].mxr,
                                             int'(SatpModeSv39),
                                             64'(u_mmu.wk_cmd[w].root));
                    rc = expect_of_va(wva, 2);
                    $display("  walk context: kind %0d leaf %h; current context: kind %0d leaf %h",
                             rw.kind, rw.leaf_addr, rc.kind, rc.leaf_addr);
                    $display("  walk priv %0d sum %0d asid %h root %h", u_mmu.wk_cmd[w].eff_priv,
                             u_mmu.wk_cmd[w].sum, u_mmu.wk_cmd[w].asid, u_mmu.wk_cmd[w].root);
                    $display("  now priv %0d sum %0d mprv %0d asid %h; last control change %0t",
                             csr.priv, csr.sum, csr.mprv, csr.satp_asid, last_ctl_t);
                  end
                end
                for (int unsigned q = 0; q < NPort; q++) begin
                  $display("  port %0d active %0d va %h acc %0d head %0d leaf %h lv %0d", q,
                           rq_active[q], rq_va[q], rq_acc[q], rq_head[q], rq_exp[q].leaf_addr,
                           rq_exp[q].leaf_valid);
                end
              end
            end else begin
              dca_rsp.fail = 1'b1;
              n_cas_fail++;
            end
          end else if (dca_held.op != DcaRead) begin
            fail("walker used an operation other than DcaRead and DcaCas");
          end
        end
        dca_busy = 1'b0;
      end else begin
        dca_delay--;
      end
    end
    dca_ready = !dca_busy && ($urandom_range(99) < 70);
  endtask

  // Inputs of this cycle are driven: a request valid now with ready is taken at the next edge
  task automatic dca_accept();
    if (dca_valid && dca_ready) begin
      if (dca_busy) begin
        fail("second D-cache request before the response");
      end
      if ((dca_req.size != 2'd3) || (dca_req.paddr[2:0] != 3'b000)) begin
        fail("walker request not an aligned doubleword");
      end
      dca_busy = 1'b1;
      dca_held = dca_req;
      dca_delay = $urandom_range(6);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------------------------
  // A working set of recent addresses gives the TLBs reuse; the rest are fresh draws
  longint unsigned hot[24];

  function automatic longint unsigned rand_addr();
    bit ident;
    int unsigned k;
    ident = (csr.satp_mode != SatpModeSv39) || (csr.priv == PrivM);
    k = $urandom_range(23);
    if ((hot[k] == 0) || ($urandom_range(99) < 6)) begin
      hot[k] = ident ? ptgen.rand_pa() : ptgen.rand_va(cur_as);
    end
    return hot[k] ^ (64'($urandom_range(511)) << 3);
  endfunction

  function automatic tb_elm_mmu_result_t expect_of_va(longint unsigned va, int unsigned acc);
    return ref_model.translate(
        va,
        acc,
        int'(csr.priv),
        csr.mprv,
        int'(csr.mpp),
        csr.sum,
        csr.mxr,
        int'(csr.satp_mode),
        64'(csr.satp_ppn)
    );
  endfunction

  function automatic tb_elm_mmu_result_t expect_of(int unsigned p);
    return ref_model.translate(
        rq_va[p],
        rq_acc[p],
        int'(csr.priv),
        csr.mprv,
        int'(csr.mpp),
        csr.sum,
        csr.mxr,
        int'(csr.satp_mode),
        64'(csr.satp_ppn)
    );
  endfunction

  // Check the answer of port p (response of the lookup driven last cycle)
  task automatic check_answer(int unsigned p, elm_tlb_rsp_t r);
    tb_elm_mmu_result_t e;
    e = rq_exp[p];
    n_checked++;
    if (r.page_fault != (e.kind == 1) || r.access_fault != (e.kind == 2)) begin
      fail($sformatf(
           {
             "port %0d va %h acc %0d: page/access fault %0d/%0d, expected kind %0d",
             " (priv %0d mprv %0d mpp %0d sum %0d mxr %0d asid %h, leaf %h level %0d)"
           },
           p,
           rq_va[p],
           rq_acc[p],
           r.page_fault,
           r.access_fault,
           e.kind,
           int'(csr.priv),
           csr.mprv,
           int'(csr.mpp),
           csr.sum,
           csr.mxr,
           csr.satp_asid,
           e.leaf_pte,
           e.level
           ));
      return;
    end
    if (e.kind == 1) n_page_fault++;
    if (e.kind == 2) n_access_fault++;
    if (e.kind != 0) return;
    if (longint'(r.paddr) != e.pa) begin
      fail($sformatf("port %0d va %h: paddr %h, expected %h", p, rq_va[p], r.paddr, e.pa));
    end
    if ((r.pma.device != e.device) || (r.pma.cacheable != e.cacheable)) begin
      fail($sformatf(
           "port %0d va %h: PMA device/cacheable %0d/%0d, expected %0d/%0d",
           p,
           rq_va[p],
           r.pma.device,
           r.pma.cacheable,
           e.device,
           e.cacheable
           ));
    end
    if (e.leaf_valid) begin
      n_xlat++;
      if (e.level > 0) n_super++;
      if (!e.leaf_pte[6] || ((rq_acc[p] == 2) && !e.leaf_pte[7])) begin
        fail($sformatf(
             "port %0d va %h: answered with A or D clear in PTE %h", p, rq_va[p], e.leaf_pte));
      end
    end else begin
      n_ident++;
    end
  endtask

  task automatic lookup_step();
    for (int unsigned p = 0; p < NPort; p++) begin
      elm_tlb_rsp_t r;
      r = (p == 0) ? irsp[0] : drsp[p-1];
      if (rq_driven[p]) begin
        if (!r.valid) fail("no response to a lookup");
        if (r.hit) begin
          check_answer(p, r);
          rq_active[p] = 1'b0;
        end else begin
          rq_wait[p]++;
          if (rq_wait[p] > WaitLimit) begin
            fail($sformatf("port %0d va %h waits for %0d cycles", p, rq_va[p], rq_wait[p]));
            rq_active[p] = 1'b0;
          end else if ((rq_wait[p] > 3) && ($urandom_range(999) < SquashPerMille)) begin
            // squashed: the access goes away while its miss may be walked
            rq_active[p] = 1'b0;
            n_squash++;
            if (p != 0) squashed_page[rq_va[p]>>12] = 1'b1;
          end
          if (rq_wait[p] >= HeadAfter) rq_head[p] = 1'b1;
        end
      end
    end
    // New requests and replays
    for (int unsigned p = 0; p < NPort; p++) begin
      if (!rq_active[p] && ($urandom_range(99) < 60)) begin
        rq_active[p] = 1'b1;
        rq_va[p] = rand_addr();
        rq_acc[p] = (p == 0) ? 0 : (($urandom_range(99) < 55) ? 1 : 2);
        rq_head[p] = (p == 0) || ($urandom_range(99) < 25);
        rq_wait[p] = 0;
      end
      rq_driven[p] = rq_active[p] && ($urandom_range(99) < 90);
      if (rq_driven[p]) begin
        rq_exp[p] = expect_of(p);
        if ((p != 0) && (rq_acc[p] == 2) && rq_head[p] && rq_exp[p].leaf_valid) begin
          store_head_pte[rq_exp[p].leaf_addr] = 1'b1;
        end
        squashed_page.delete(rq_va[p] >> 12);
      end
      if (p == 0) begin
        ireq[0].valid = rq_driven[p];
        ireq[0].vaddr = rq_va[p];
        ireq[0].access = AccFetch;
      end else begin
        dreq[p-1].valid = rq_driven[p];
        dreq[p-1].vaddr = rq_va[p];
        dreq[p-1].access = (rq_acc[p] == 2) ? AccStore : AccLoad;
        dhead[p-1] = rq_head[p];
      end
    end
  endtask

  // A DTLB fill answering a miss whose access was abandoned: the walk completes and fills
  // (or not) without any access to wake or fault
  task automatic fill_step();
    if (dfill.valid && (dfill.kind != FillRetry) && squashed_page.exists(64'(dfill.page))) begin
      n_squash_walk++;
      squashed_page.delete(64'(dfill.page));
    end
    if (!u_mmu.u_l2tlb.rsp_valid_o) begin
      // nothing
    end else if (u_mmu.u_l2tlb.rsp_hit_o) begin
      n_l2_hit++;
    end
    if (perf_walk) n_walk++;
    if (ierr.valid || derr.valid || merr.valid) n_par_err++;
    concurrency_step();
  endtask

  // Concurrency (the requirements' two walkers, one DTLB miss per address pipe, an L2 TLB that
  // takes a lookup every cycle): the DTLB holds at most one miss per pipe, never two of one
  // page (misses are per page); cover points of the concurrent cases
  task automatic concurrency_step();
    int unsigned n_pend;
    int unsigned n_dwalk;
    bit          l2_take;
    n_pend = 0;
    for (int unsigned k = 0; k < NP; k++) begin
      if (u_dtlb.u_miss.ms_pend_q[k]) begin
        n_pend++;
        for (int unsigned j = 0; j < k; j++) begin
          if (u_dtlb.u_miss.ms_pend_q[j] &&
              (u_dtlb.u_miss.ms_q[j].page == u_dtlb.u_miss.ms_q[k].page) &&
              (u_dtlb.u_miss.ms_q[j].ident == u_dtlb.u_miss.ms_q[k].ident)) begin
            fail($sformatf("two DTLB misses of page %h outstanding", u_dtlb.u_miss.ms_q[k].page));
          end
        end
      end
    end
    if ((NP > 1) && (n_pend == NP)) n_dual_dmiss++;
    n_dwalk = 0;
    for (int unsigned w = 0; w < Cfg.NumWalkers; w++) begin
      if (u_mmu.wk_busy[w] && (u_mmu.wk_cmd[w].access != AccFetch)) n_dwalk++;
    end
    if (n_dwalk >= 2) n_dual_dwalk++;
    l2_take = u_mmu.u_l2tlb.req_valid_i && u_mmu.u_l2tlb.req_ready_o;
    if (l2_take && l2_take_q) n_l2_b2b++;
    l2_take_q = l2_take;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Architectural events: SFENCE.VMA with a page-table change, PMP change with a flush,
  // privilege and satp changes, parity injection
  // ---------------------------------------------------------------------------------------------
  task automatic set_as(int unsigned a);
    cur_as = a;
    csr.satp_asid = 16'(asid_of[a]);
    csr.satp_ppn = 44'(ptgen.root[a] >> 12);
  endtask

  task automatic rand_pmp();
    for (int i = 0; i < 16; i++) begin
      ref_model.pmp_cfg[i] = 8'h00;
      ref_model.pmp_addr[i] = 0;
    end
    // A few small regions in the test area (they split superpages), then everything RWX
    for (int i = 0; i < 4; i++) begin
      if ($urandom_range(99) < 60) begin
        int unsigned t;
        longint unsigned base;
        t = 9 + $urandom_range(10);  // 4 KB to 4 MB
        base = (64'h9000_0000 + (longint'($urandom_range(32'h3ff_ffff)))) >> 2;
        base = (base & ~((64'd1 << (t + 1)) - 1)) | ((64'd1 << t) - 1);
        ref_model.pmp_addr[i] = base;
        ref_model.pmp_cfg[i] = {($urandom_range(99) < 20), 2'b00, 2'b11, 3'($urandom_range(7))};
        if (ref_model.pmp_cfg[i][1:0] == 2'b10) ref_model.pmp_cfg[i][1] = 1'b0;
      end
    end
    if ($urandom_range(99) < 30) begin
      // TOR region from entry 4 to 5 over part of main memory
      ref_model.pmp_addr[4] = (64'h8800_0000 + (longint'($urandom_range(32'hfff)) << 12)) >> 2;
      ref_model.pmp_addr[5] = ref_model.pmp_addr[4] + (longint'($urandom_range(64)) << 10);
      ref_model.pmp_cfg[5] = {1'b0, 2'b00, 2'b01, 3'($urandom_range(7) | 1)};
    end
    if ($urandom_range(99) < 90) begin
      ref_model.pmp_addr[15] = 64'h3f_ffff_ffff_ffff;
      ref_model.pmp_cfg[15] = 8'h1f;  // NAPOT, RWX
    end
    for (int i = 0; i < MaxPmpRegions; i++) begin
      pmp[i].cfg = ref_model.pmp_cfg[i];
      pmp[i].addr = 54'(ref_model.pmp_addr[i]);
    end
  endtask

  task automatic rand_csr();
    int unsigned sel;
    sel = $urandom_range(99);
    csr.priv = (sel < 50) ? PrivS : ((sel < 95) ? PrivU : PrivM);
    csr.mprv = ($urandom_range(99) < 5);
    csr.mpp = ($urandom_range(1) == 0) ? PrivS : (($urandom_range(1) == 0) ? PrivU : PrivM);
    csr.sum = ($urandom_range(99) < 50);
    csr.mxr = ($urandom_range(99) < 30);
    csr.satp_mode = ($urandom_range(99) < 96) ? SatpModeSv39 : SatpModeBare;
  endtask

  task automatic event_step();
    int unsigned sel;
    flush = 1'b0;
    sfence = '0;
    inj_i = 1'b0;
    inj_d = 1'b0;
    inj_m = '0;
    sel = $urandom_range(999);
    // An SFENCE.VMA on purpose while an A/D update is in flight
    if (cas_busy && ($urandom_range(99) < 6)) begin
      sel = 0;
    end
    if ((sel == 0) && dca_busy && (dca_held.op == DcaCas)) begin
      // The PTE under compare-and-swap changes too: the update must fail and fill nothing
      mem.write64(64'(dca_held.paddr), mem.read64(64'(dca_held.paddr)) ^ 64'h2);
      sfence.valid = 1'b1;
      n_sfence[3]++;
      n_sfence_cas++;
    end else if (sel < 3) begin
      longint unsigned va;
      int unsigned a;
      bit g;
      int unsigned kind;
      void'(ptgen.change_leaf(va, a, g));
      // by address and ASID / by address / by ASID / everything, as the change allows
      kind = $urandom_range(3);
      if (g || (a == tb_elm_mmu_ptgen::NumAs)) kind = ($urandom_range(1) == 0) ? 1 : 3;
      sfence.valid = 1'b1;
      sfence.by_addr = (kind <= 1);
      sfence.by_asid = (kind == 0) || (kind == 2);
      sfence.vaddr = va;
      sfence.asid = (a < tb_elm_mmu_ptgen::NumAs) ? 16'(asid_of[a]) : 16'(asid_of[0]);
      if ($urandom_range(99) < 10) sfence.vaddr = va ^ 64'h0000_0000_0000_0ff8;
      n_sfence[kind]++;
      if (cas_busy) n_sfence_cas++;
    end else if (sel < 4) begin
      int unsigned a;
      // a non-leaf change: ordered by SFENCE.VMA of its ASID or of everything
      if (ptgen.change_pointer(a)) begin
        sfence.valid = 1'b1;
        sfence.by_asid = ($urandom_range(1) == 0);
        sfence.asid = 16'(asid_of[a]);
        n_sfence[sfence.by_asid?2 : 3]++;
        if (cas_busy) n_sfence_cas++;
      end
    end else if (sel < 5) begin
      rand_pmp();
      flush = 1'b1;
      n_flush++;
    end else if (sel < 13) begin
      rand_csr();
      last_ctl_t = $time;
    end else if (sel < 18) begin
      set_as($urandom_range(tb_elm_mmu_ptgen::NumAs - 1));
      last_ctl_t = $time;
    end else if (sel < 20) begin
      case ($urandom_range(
          3
      ))
        0: inj_i = 1'b1;
        1: inj_d = 1'b1;
        2: inj_m[0] = 1'b1;
        default: inj_m[1] = 1'b1;
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed error phases (after the random run)
  // ---------------------------------------------------------------------------------------------
  int unsigned tag_worst[4];  // worst latency of the tag-field rounds, per array
  int unsigned n_tag_rounds;
  int unsigned n_dual_ev;     // DTLB rounds with two bad entries found in one cycle
  localparam int unsigned DtlbMaskW = Cfg.DtlbEntries;

  // One cycle of the random stimulus without architectural events (lookups and walks only)
  task automatic quiet_cycle(bit drive);
    @(posedge clk);
    #1;
    fill_step();
    dca_step();
    flush = 1'b0;
    sfence = '0;
    inj_i = 1'b0;
    inj_d = 1'b0;
    inj_m = '0;
    if (drive) begin
      lookup_step();
    end else begin
      for (int unsigned p = 0; p < NPort; p++) begin
        rq_active[p] = 1'b0;
        rq_driven[p] = 1'b0;
      end
      ireq = '0;
      dreq = '0;
    end
    #1;
    dca_accept();
  endtask

  // S-mode under Sv39 and a PMP that allows everything, so that lookups walk and fill (the
  // random run may end in M-mode, Bare or behind a restrictive PMP); applied with a flush
  task automatic open_state();
    csr.priv = PrivS;
    csr.mprv = 1'b0;
    csr.satp_mode = SatpModeSv39;
    for (int i = 0; i < 16; i++) begin
      ref_model.pmp_cfg[i] = 8'h00;
      ref_model.pmp_addr[i] = 0;
    end
    ref_model.pmp_addr[15] = 64'h3f_ffff_ffff_ffff;
    ref_model.pmp_cfg[15] = 8'h1f;  // NAPOT, RWX
    for (int i = 0; i < MaxPmpRegions; i++) begin
      pmp[i].cfg = ref_model.pmp_cfg[i];
      pmp[i].addr = 54'(ref_model.pmp_addr[i]);
    end
  endtask

  // No miss outstanding in either micro-TLB, every request slot and walker idle, no D-cache
  // request in flight
  function automatic bit mmu_idle();
    return (u_itlb.u_miss.ms_pend_q == '0) && (u_dtlb.u_miss.ms_pend_q == '0) &&
        (u_mmu.st_q == '0) && (u_mmu.wk_busy == '0) && !dca_busy;
  endfunction

  // Record of array arr in this cycle (at the unit's error ports, classified by the rule)
  function automatic bit arr_record(int unsigned arr);
    case (arr)
      tb_elm_mmu_err_ref::ArrItlb: return ierr.valid;
      tb_elm_mmu_err_ref::ArrDtlb: return derr.valid;
      default: return merr.valid && (err_ref.mmu_arr(merr) == arr);
    endcase
  endfunction

  // Tag-field injection: empty the arrays (PMP flush), arm one injection of array arr at a tag
  // bit, run lookups until its done pulse, then stop every lookup: the record of the array must
  // come within the chapter's bound (from the write, the cycle before the done pulse; for the
  // L2 TLB from its last lookup or fill).
  task automatic tag_round(int unsigned arr, int unsigned k);
    int unsigned n;
    int unsigned lat;
    int unsigned start;
    int unsigned bnd;
    bit          done;
    bit          seen;
    // drain, then flush everything
    for (n = 0; n < 200; n++) quiet_cycle(1'b0);
    @(posedge clk);
    #1;
    dca_step();
    open_state();
    flush = 1'b1;
    #1;
    dca_accept();
    tag_mode = 1'b1;
    tag_pos = err_ref.tag_bit(arr, k);
    @(posedge clk);
    #1;
    dca_step();
    flush = 1'b0;
    case (arr)
      tb_elm_mmu_err_ref::ArrItlb: inj_i = 1'b1;
      tb_elm_mmu_err_ref::ArrDtlb: inj_d = 1'b1;
      default: inj_m[arr] = 1'b1;
    endcase
    #1;
    dca_accept();
    done = 1'b0;
    for (n = 0; (n < WaitLimit) && !done; n++) begin
      quiet_cycle(1'b1);
      done = inj_m_done[arr];
    end
    if (!done) begin
      fail($sformatf("tag injection into array %0d (bit %0d): no fill took it", arr, tag_pos));
      tag_mode = 1'b0;
      return;
    end
    // count from the write (the cycle before the done pulse)
    start = 1;
    bnd = err_ref.bound(arr);
    seen = 1'b0;
    lat = 0;
    for (n = 0; (n < bnd + 200) && !seen; n++) begin
      quiet_cycle(1'b0);
      lat++;
      if ((arr == tb_elm_mmu_err_ref::ArrL2) &&
          (u_mmu.u_l2tlb.lk_take || u_mmu.u_l2tlb.fl_take)) begin
        start = 0;  // the L2 TLB's bound counts from its last lookup or fill
        lat = 0;
      end
      seen = arr_record(arr);
    end
    lat = lat + start;
    n_tag_rounds++;
    if (!seen) begin
      fail($sformatf("tag injection into array %0d (bit %0d): no record", arr, tag_pos));
    end else begin
      if (lat > tag_worst[arr]) tag_worst[arr] = lat;
      if (lat > bnd) begin
        fail($sformatf(
             "tag injection into array %0d (bit %0d): record after %0d cycles, bound %0d",
             arr,
             tag_pos,
             lat,
             bnd
             ));
      end
    end
    tag_mode = 1'b0;
  endtask

  // Two DTLB entries go bad (a flipped parity bit, as an upset of the stored word) and both
  // address pipes look them up in the same cycle: two records, one per entry, each with the
  // virtual address of its lookup, and no further record of them.
  task automatic dual_round();
    int unsigned e1;
    int unsigned e2;
    int unsigned n_ev;
    longint unsigned va[2];
    bit          found;
    elm_err_event_t ev[$];
    logic [DtlbMaskW-1:0] par_v;
    // fill the DTLB with lookups in S-mode under Sv39
    csr.priv = PrivS;
    csr.mprv = 1'b0;
    csr.satp_mode = SatpModeSv39;
    for (int unsigned n = 0; n < 400; n++) quiet_cycle(1'b1);
    for (int unsigned n = 0; n < 40; n++) quiet_cycle(1'b0);
    found = 1'b0;
    e1 = 0;
    e2 = 0;
    for (int unsigned a = 0; (a < Cfg.DtlbEntries) && !found; a++) begin
      for (int unsigned b = a + 1; (b < Cfg.DtlbEntries) && !found; b++) begin
        if (u_dtlb.ent_valid_q[a] && u_dtlb.ent_valid_q[b] && !u_dtlb.ent_q[a].ident &&
            !u_dtlb.ent_q[b].ident && (u_dtlb.ent_q[a].size == Pg4K) &&
            (u_dtlb.ent_q[b].size == Pg4K) &&
            (u_dtlb.ent_q[a].g || (u_dtlb.ent_q[a].asid == csr.satp_asid)) &&
            (u_dtlb.ent_q[b].g || (u_dtlb.ent_q[b].asid == csr.satp_asid))) begin
          found = 1'b1;
          e1 = a;
          e2 = b;
        end
      end
    end
    if (!found) return;
    va[0] = 64'(u_dtlb.ent_q[e1].page) << 12;
    va[1] = 64'(u_dtlb.ent_q[e2].page) << 12;
    for (int unsigned i = 0; i < 2; i++) begin
      if (va[i][38]) va[i] = va[i] | 64'hffff_ff80_0000_0000;
      va[i] = va[i] | 64'h18;
    end
    @(posedge clk);
    #1;
    dca_step();
    par_v = u_dtlb.ent_par_q ^ (DtlbMaskW'(1) << e1) ^ (DtlbMaskW'(1) << e2);
    force u_dtlb.ent_par_q = par_v;
    for (int unsigned p = 0; p < NP; p++) begin
      dreq[p].valid = 1'b1;
      dreq[p].vaddr = va[p];
      dreq[p].access = AccLoad;
      dhead[p] = 1'b0;
    end
    #1;
    dca_accept();
    @(posedge clk);
    #1;
    release u_dtlb.ent_par_q;
    dca_step();
    dreq = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (drsp[p].hit) fail("dual DTLB parity: a bad entry answered a hit");
    end
    #1;
    dca_accept();
    n_ev = 0;
    for (int unsigned n = 0; n < 40; n++) begin
      if (derr.valid) begin
        ev.push_back(derr);
        if (n > 4) fail($sformatf("dual DTLB parity: record %0d cycles after the lookups", n));
      end
      quiet_cycle(1'b0);
    end
    if (ev.size() != 2) begin
      fail($sformatf("dual DTLB parity: %0d records, expected 2", ev.size()));
      return;
    end
    for (int unsigned i = 0; i < 2; i++) begin
      bit ok;
      ok = 1'b0;
      foreach (ev[j]) begin
        if ((ev[j].addr == PaddrW'(va[i])) && (ev[j].src == ErrSrcTlb) &&
            (ev[j].sev == SevCorrected)) begin
          ok = 1'b1;
        end
      end
      if (!ok) fail($sformatf("dual DTLB parity: no record of the lookup of %h", va[i]));
    end
    n_dual_ev++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main loop: sample after each rising edge, then drive the next cycle's inputs
  // ---------------------------------------------------------------------------------------------
  initial begin
    mem = new();
    ref_model = new(mem, Cfg);
    ptgen = new(mem);
    err_ref = new(Cfg);
    ptgen.build();
    tag_mode = 1'b0;
    tag_pos = 0;
    n_tag_rounds = 0;
    n_dual_ev = 0;
    for (int k = 0; k < 4; k++) tag_worst[k] = 0;
    asid_of[0] = 32'h0001;
    asid_of[1] = 32'h00a5;
    asid_of[2] = 32'hffff;
    errors = 0;
    n_dual_dmiss = 0;
    n_dual_dwalk = 0;
    n_l2_b2b = 0;
    l2_take_q = 1'b0;
    csr = '0;
    csr.priv = PrivS;
    csr.satp_mode = SatpModeSv39;
    set_as(0);
    for (int k = 0; k < 24; k++) hot[k] = 0;
    pmp = '0;
    rand_pmp();
    flush = 1'b0;
    sfence = '0;
    ireq = '0;
    dreq = '0;
    dhead = '0;
    dca_ready = 1'b0;
    dca_rsp = '0;
    dca_busy = 1'b0;
    inj_i = 1'b0;
    inj_d = 1'b0;
    inj_m = '0;
    for (int p = 0; p < NPort; p++) begin
      rq_active[p] = 1'b0;
      rq_driven[p] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    // Out of reset both TLBs are empty: no entry is valid before its first fill
    if ((u_itlb.ent_valid_q != '0) || (u_dtlb.ent_valid_q != '0)) begin
      fail("a TLB entry is valid out of reset");
    end
    for (int unsigned c = 0; c < SimCycles; c++) begin
      @(posedge clk);
      #1;
      fill_step();
      dca_step();
      event_step();
      lookup_step();
      #1;
      dca_accept();
    end
    // Drain: every active request must be answered
    for (int unsigned c = 0; c < 2 * WaitLimit; c++) begin
      @(posedge clk);
      #1;
      dca_step();
      flush = 1'b0;
      sfence = '0;
      inj_i = 1'b0;
      inj_d = 1'b0;
      inj_m = '0;
      lookup_step();
      #1;
      dca_accept();
    end
    // Tag-field injections into each array, four tag bits each
    for (int unsigned a = 0; a < 4; a++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        tag_round(a, k);
      end
    end
    $display("tag-field injections: %0d rounds, worst record latency L2 TLB %0d (bound %0d),",
             n_tag_rounds, tag_worst[0], err_ref.bound(0));
    $display("walk cache %0d (bound %0d), ITLB %0d (bound %0d), DTLB %0d (bound %0d)", tag_worst[1],
             err_ref.bound(1), tag_worst[2], err_ref.bound(2), tag_worst[3], err_ref.bound(3));
    // Two bad DTLB entries found by both address pipes in one cycle
    if (NP > 1) begin
      for (int unsigned k = 0; k < 4; k++) dual_round();
      $display("DTLB rounds with two bad entries found in one cycle: %0d", n_dual_ev);
      if (n_dual_ev < 4) fail("cover: fewer than 4 rounds of two DTLB parity errors in a cycle");
    end
    // Let the misses and walks of the directed phases end: the forced phase below drives no
    // D-cache answer
    for (int unsigned c = 0; (c < WaitLimit) && !mmu_idle(); c++) quiet_cycle(1'b0);
    if (!mmu_idle()) fail("misses and walks of the directed phases did not end");
    dca_rsp = '0;
    // Same-cycle reports: the L2 TLB and the walk-cache ports report together (their outputs
    // forced for one cycle), in every combination of two or more sources, 4 cycles apart
    n_multi_run = u_err_check.n_multi;
    for (int unsigned k = 0; k < 16; k++) begin
      elm_err_event_t l2_ev;
      elm_err_event_t [Cfg.NumWalkers:0] wc_ev;
      l2_ev = '{
          valid: 1'b1,
          src: ErrSrcTlb,
          sev: SevCorrected,
          addr: PaddrW'(64'h1000 * 64'(k + 1)),
          syndrome: 16'(k + 1)
      };
      for (int w = 0; w <= Cfg.NumWalkers; w++) begin
        wc_ev[w] = '{
            valid: 1'b1,
            src: ErrSrcTlb,
            sev: SevCorrected,
            addr: PaddrW'(64'h40_0000 * 64'(w + 1) + 64'h1000 * 64'(k)),
            syndrome: 16'd0
        };
      end
      // with two walkers, every fourth round leaves the L2 TLB out (both walk-cache ports)
      if ((Cfg.NumWalkers > 1) && (k % 4 == 3)) l2_ev.valid = 1'b0;
      if ((Cfg.NumWalkers > 1) && (k % 4 == 1)) wc_ev[Cfg.NumWalkers-1].valid = 1'b0;
      force u_mmu.l2_err = l2_ev;
      force u_mmu.wc_err = wc_ev;
      @(posedge clk);
      #1;
      release u_mmu.l2_err;
      release u_mmu.wc_err;
      repeat (4) @(posedge clk);
      #1;
    end
    repeat (8) @(posedge clk);
    $display("MMU error events %0d, cycles with two or more sources %0d (%0d in the random run)",
             u_err_check.n_src_ev, u_err_check.n_multi, n_multi_run);
    if (u_err_check.n_multi < n_multi_run + 16) fail("same-cycle error reports not all seen");
    if (u_err_check.verdict() != "") fail(u_err_check.verdict());
    $display("checked %0d answers: %0d page faults, %0d access faults", n_checked, n_page_fault,
             n_access_fault);
    $display("translated %0d (%0d superpage), identity %0d", n_xlat, n_super, n_ident);
    $display("walks %0d, L2 TLB hits %0d, A/D CAS %0d (%0d failed), parity errors %0d", n_walk,
             n_l2_hit, n_cas, n_cas_fail, n_par_err);
    $display("SFENCE.VMA addr+asid %0d, addr %0d, asid %0d, all %0d; during A/D update %0d",
             n_sfence[0], n_sfence[1], n_sfence[2], n_sfence[3], n_sfence_cas);
    $display("squashed %0d, walks completed for a squashed load %0d, PMP flushes %0d", n_squash,
             n_squash_walk, n_flush);
    if (n_sfence_cas == 0) fail("cover: no SFENCE.VMA during an A/D update");
    if (n_squash_walk == 0) fail("cover: no walk completed for a squashed load");
    for (int k = 0; k < 4; k++) begin
      if (n_sfence[k] == 0) fail($sformatf("cover: no SFENCE.VMA of kind %0d", k));
    end
    if ((n_cas == 0) || (n_cas_fail == 0)) fail("cover: no A/D update, or none that failed");
    if (n_par_err == 0) fail("cover: no parity error");
    if ((n_page_fault == 0) || (n_access_fault == 0)) fail("cover: no page or access fault");
    $display("DTLB miss on every pipe %0d cycles, two data walks %0d cycles, L2 TLB lookups in",
             n_dual_dmiss, n_dual_dwalk);
    $display("consecutive cycles %0d", n_l2_b2b);
    if ((NP > 1) && (n_dual_dmiss == 0)) fail("cover: never a DTLB miss outstanding per pipe");
    if ((Cfg.NumWalkers > 1) && (NP > 1) && (n_dual_dwalk == 0)) begin
      fail("cover: never two data walks at once");
    end
    if ((NP > 1) && (n_l2_b2b == 0)) fail("cover: no L2 TLB lookups in consecutive cycles");
    if ((n_l2_hit == 0) || (n_super == 0) || (n_xlat < 300)) begin
      fail("cover: no L2 TLB hit or superpage, or too few translations");
    end
    $display("service order: %0d cycles, %0d contested grants, %0d not to the lowest slot",
             u_arb_check.n_cycles, u_arb_check.n_contest, u_arb_check.n_rot_win);
    if (u_arb_check.verdict() != "") fail(u_arb_check.verdict());
    if (errors == 0) begin
      $display("PASS tb_elm_mmu");
    end
    $finish;
  end

endmodule
