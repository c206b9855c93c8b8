// tb_elm_rename: random test of elm_rename (D1 rename, D2 dispatch) against
// tb_elm_rename_model. CfgSel 0 builds the Application configuration, 1 the Management one.
// The testbench plays decode (random uop groups held until dec_ready_o), the ROB, the issue
// queues, the load and store queues (tails and free counts that follow the dispatched uops),
// ALU0 (random resolution of dispatched checkpointed uops: correct or mispredict), the issue
// unit (random wakeups of dispatched destinations, cancels of woken ones) and commit (in-order
// retirement of completed uops, flush when an exception reaches the head, random flushes).
// Inputs are driven 1 time unit after the rising edge, outputs sampled 8 units after it.
// Free-list conservation: every 4000 cycles and at the end, the test drains (by a flush, or by
// resolving, waking and retiring everything), then offers IntPhysRegs - 32 uops that write a
// register; all must dispatch back to back with distinct registers. In the Management
// configuration one more such uop must then wait (the ROB has room, the free list is empty).
// Watchdog: dec_valid_i high, dec_ready_o low and nothing dispatched for 1000 cycles fails.
module tb_elm_rename #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;
  import tb_elm_rename_model_pkg::*;
  import tb_elm_rename_uop_gen_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned W = Cfg.DecodeWidth;
  localparam int unsigned CW = Cfg.CommitWidth;
  localparam int unsigned NumWb = elm_int_wb_ports(Cfg);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ConsPeriod = 4000;
  localparam int unsigned StallLimit = 1000;
  localparam int unsigned Seed = (CfgSel == 0) ? 32'h5eed_4e01 : 32'h5eed_4e02;
  localparam int unsigned NumFree = Cfg.IntPhysRegs - 32;

  typedef enum int unsigned {
    PhLearn,   // read every register once: learn the reset mapping
    PhRandom,
    PhDrain,   // no new groups until everything accepted is dispatched
    PhEmpty,   // flush, or resolve, wake and retire everything
    PhSettle,
    PhAlloc,   // NumFree allocations back to back
    PhExtra    // one more allocation must wait
  } phase_e;

  // -----------------------------------------------------------------------------------------
  // DUT
  // -----------------------------------------------------------------------------------------
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic           [     W-1:0]     dec_valid;
  elm_uop_t       [     W-1:0]     dec_uop;
  elm_fe_state_t  [     W-1:0]     dec_fe_state;
  logic                            dec_ready;
  elm_ckpt_take_t                  ckpt_take;
  elm_uop_t       [     W-1:0]     dis_uop;
  logic           [     W-1:0]     dis_rob_valid;
  logic           [     W-1:0]     dis_int_valid;
  logic           [     W-1:0]     dis_mem_valid;
  logic           [     W-1:0]     dis_fp_valid;
  elm_rob_idx_t                    rob_tail;
  logic           [ RobIdxW:0]     rob_free;
  logic           [       5:0]     int_iq_free;
  logic           [       5:0]     mem_iq_free;
  logic           [       5:0]     fp_iq_free;
  elm_ldq_idx_t                    ldq_tail;
  logic           [ LdqIdxW:0]     ldq_free;
  elm_stq_idx_t                    stq_tail;
  logic           [ StqIdxW:0]     stq_free;
  elm_wakeup_t    [ NumWb-1:0]     wakeup;
  elm_wakeup_t    [ NumWb-1:0]     cancel;
  elm_br_update_t                  br_update;
  elm_retire_t    [    CW-1:0]     retire;
  elm_flush_t                      flush;

  always #5 clk = !clk;

  elm_rename #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dec_valid_i    (dec_valid),
      .dec_uop_i      (dec_uop),
      .dec_fe_state_i (dec_fe_state),
      .dec_ready_o    (dec_ready),
      .ckpt_take_o    (ckpt_take),
      .dis_uop_o      (dis_uop),
      .dis_rob_valid_o(dis_rob_valid),
      .dis_int_valid_o(dis_int_valid),
      .dis_mem_valid_o(dis_mem_valid),
      .dis_fp_valid_o (dis_fp_valid),
      .stall_rob_o    (),
      .stall_iq_o     (),
      .rob_tail_i     (rob_tail),
      .rob_free_i     (rob_free),
      .int_iq_free_i  (int_iq_free),
      .mem_iq_free_i  (mem_iq_free),
      .fp_iq_free_i   (fp_iq_free),
      .ldq_tail_i     (ldq_tail),
      .ldq_free_i     (ldq_free),
      .stq_tail_i     (stq_tail),
      .stq_free_i     (stq_free),
      .wakeup_i       (wakeup),
      .cancel_i       (cancel),
      .fp_wakeup_i    ('0),  // the generated uops have no FP registers
      .fp_cancel_i    ('0),
      .br_update_i    (br_update),
      .retire_i       (retire),
      .flush_i        (flush)
  );

  // -----------------------------------------------------------------------------------------
  // Test state
  // -----------------------------------------------------------------------------------------
  tb_elm_rename_model   m;
  tb_elm_rename_uop_gen g;

  phase_e               phase;
  int unsigned          cycle;
  int unsigned          phase_cycle;
  int unsigned          cons_round;
  // Decode group offered (held until accepted or killed)
  int unsigned          grp_n;
  elm_uop_t             grp_uop       [W];
  elm_fe_state_t        grp_fs        [W];
  bit                   no_offer_next;  // decode is empty in the cycle after a kill
  int unsigned          learn_next;
  // Plan of the cycle (what the testbench drives)
  int unsigned          plan_retire;
  bit                   plan_flush;
  bit                   plan_br;
  bit                   plan_mis;
  int unsigned          plan_br_ckpt;
  int                   plan_br_live;  // index into m.live
  int                   plan_wake     [NumWb];
  int                   plan_cancel   [NumWb];
  // Issue-queue occupancy models
  int unsigned          int_occ;
  int unsigned          mem_occ;
  // Rates in percent, changed every few hundred cycles
  int unsigned          r_offer;
  int unsigned          r_retire;
  int unsigned          r_wake;
  int unsigned          r_cancel;
  int unsigned          r_resolve;
  int unsigned          r_mis;
  int unsigned          r_issue;
  int unsigned          r_flush;  // per 10,000 cycles
  int unsigned          throttle_rob;
  int unsigned          throttle_iq;
  int unsigned          next_rates;
  // Watchdog and statistics
  int unsigned          stall_cnt;
  int unsigned          alloc_target;
  int unsigned          alloc_start_disp;
  int unsigned          alloc_offered;
  int unsigned          alloc_cycles;
  int unsigned          n_alloc_rounds;
  int unsigned          n_takes;
  int unsigned          n_stall_cycles;
  int unsigned          n_cancels;
  int unsigned          n_wakeups;
  int unsigned          n_groups;
  bit                   trace;  // +trace: one line per cycle
  int unsigned          seed;

  task automatic finish_fail(input string msg);
    $display("FAIL tb_elm_rename: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned sat_sub(int unsigned a, int unsigned b);
    return (a > b) ? a - b : 0;
  endfunction

  function automatic void new_rates();
    r_offer      = $urandom_range(100, 40);
    r_retire     = $urandom_range(100, 15);
    r_wake       = $urandom_range(95, 20);
    r_cancel     = $urandom_range(6);
    r_resolve    = $urandom_range(50, 5);
    r_mis        = $urandom_range(50, 5);
    r_issue      = $urandom_range(100, 20);
    r_flush      = $urandom_range(15);
    throttle_rob = ($urandom_range(3) == 0) ? $urandom_range(Cfg.RobEntries / 2) : 0;
    throttle_iq  = ($urandom_range(3) == 0) ? $urandom_range(Cfg.IntIqEntries / 2) : 0;
    g.pct_branch = $urandom_range(30, 5);
    g.num_hot    = $urandom_range(31, 3);
    next_rates   = cycle + $urandom_range(600, 200);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Planning: choose what the testbench drives in this cycle
  // -----------------------------------------------------------------------------------------
  function automatic void plan_decode();
    if (grp_n != 0) return;  // held until accepted
    if (no_offer_next) return;
    case (phase)
      PhLearn: begin
        if (learn_next >= 32) return;
        grp_n = 0;
        for (int s = 0; s < W; s++) begin
          if (learn_next < 32) begin
            grp_uop[s] = g.read_uop(5'(learn_next), 5'((learn_next + 1) & 31));
            learn_next += 2;
            grp_n++;
          end
        end
      end
      PhRandom: begin
        if ($urandom_range(99) >= r_offer) return;
        grp_n = ($urandom_range(1) == 0) ? W : $urandom_range(W, 1);
        for (int s = 0; s < grp_n; s++) grp_uop[s] = g.rand_uop();
      end
      PhAlloc, PhExtra: begin
        int unsigned left;
        left = alloc_target - alloc_offered;
        if (left == 0) return;
        grp_n = (left < W) ? left : W;
        for (int s = 0; s < grp_n; s++) begin
          grp_uop[s] = g.alu_uop(5'($urandom_range(31, 1)));
          alloc_offered++;
        end
      end
      default: ;
    endcase
    // The model follows the group from the cycle it is offered: rename may rename and
    // dispatch a first part of it (up to a second checkpointed uop) before dec_ready_o.
    for (int s = 0; s < grp_n; s++) begin
      grp_fs[s] = tb_elm_rename_uop_gen::fe_state_of(grp_uop[s]);
      m.accept(grp_uop[s], grp_fs[s]);
    end
  endfunction

  // Index into m.live of the oldest uop a mispredict of this cycle kills, or the size.
  function automatic int kill_limit();
    if (plan_flush) return 0;
    if (plan_br && plan_mis) return plan_br_live + 1;
    return m.live.size();
  endfunction

  function automatic void plan_env();
    plan_retire = 0;
    plan_flush  = 1'b0;
    plan_br     = 1'b0;
    plan_mis    = 1'b0;
    for (int i = 0; i < NumWb; i++) begin
      plan_wake[i]   = -1;
      plan_cancel[i] = -1;
    end
    if ((phase == PhAlloc) || (phase == PhExtra) || (phase == PhSettle) || (phase == PhLearn)) begin
      return;
    end
    // Flush: exception at the ROB head (trap), random, or the flush variant of a drain
    if ((m.live.size() > 0) && m.live[0].uop.exc_valid && ($urandom_range(2) == 0)) begin
      plan_flush = 1'b1;
    end
    if ((phase == PhRandom) && ($urandom_range(9999) < r_flush)) plan_flush = 1'b1;
    if ((phase == PhEmpty) && cons_round[0]) plan_flush = 1'b1;
    // Half of the flushes come with retirements (a refetch after a retiring instruction) and
    // possibly a branch update (the flush wins)
    if (plan_flush && ($urandom_range(1) == 0)) return;
    // Branch resolution
    if ((phase == PhEmpty) || ($urandom_range(99) < r_resolve)) begin
      int cand[$];
      foreach (m.live[i]) begin
        if (m.live[i].uop.needs_ckpt && !m.live[i].resolved) cand.push_back(i);
      end
      if (cand.size() > 0) begin
        plan_br_live = cand[$urandom_range(cand.size() - 1)];
        plan_br      = 1'b1;
        plan_br_ckpt = m.live[plan_br_live].ckpt;
        plan_mis     = (phase != PhEmpty) && ($urandom_range(99) < r_mis);
      end
    end
    // Retirement: oldest completed uops, in order
    if ((phase == PhEmpty) || ($urandom_range(99) < r_retire)) begin
      int unsigned lim;
      lim = (phase == PhEmpty) ? CW : $urandom_range(CW, 1);
      for (int i = 0; (i < m.live.size()) && (plan_retire < lim); i++) begin
        if (m.live[i].uop.exc_valid) break;
        if (m.live[i].has_rd && m.busy[m.live[i].pdst]) break;
        if (m.live[i].uop.needs_ckpt && !m.live[i].resolved) break;
        plan_retire++;
      end
    end
    // Wakeups of busy destinations of surviving uops, cancels of woken ones
    begin
      int busy_c[$];
      int woken_c[$];
      int lim;
      lim = kill_limit();
      for (int i = 0; i < lim; i++) begin
        if (m.live[i].has_rd) begin
          if (m.busy[m.live[i].pdst]) busy_c.push_back(i);
          else if (i >= int'(plan_retire)) woken_c.push_back(i);
        end
      end
      for (int w = 0; w < NumWb; w++) begin
        if ((busy_c.size() > 0) && ((phase == PhEmpty) || ($urandom_range(99) < r_wake))) begin
          int k;
          // Mostly the oldest busy ones, so that retirement moves on
          k = ($urandom_range(1) == 0) ? 0 : $urandom_range(busy_c.size() - 1);
          plan_wake[w] = busy_c[k];
          busy_c.delete(k);
        end
        if ((phase != PhEmpty) && (woken_c.size() > 0) && ($urandom_range(99) < r_cancel)) begin
          int k;
          k = $urandom_range(woken_c.size() - 1);
          plan_cancel[w] = woken_c[k];
          woken_c.delete(k);
        end
      end
    end
  endfunction

  task automatic drive();
    dec_valid    = '0;
    dec_uop      = '0;
    dec_fe_state = '0;
    for (int s = 0; s < grp_n; s++) begin
      dec_valid[s]    = 1'b1;
      dec_uop[s]      = grp_uop[s];
      dec_fe_state[s] = grp_fs[s];
    end
    // No throttling while the free list is measured: only registers may limit dispatch
    if ((phase == PhAlloc) || (phase == PhExtra)) begin
      throttle_rob = 0;
      throttle_iq  = 0;
    end
    rob_tail    = m.rob_tail();
    rob_free    = (RobIdxW + 1)'(sat_sub(m.rob_free(), throttle_rob));
    int_iq_free = 6'(sat_sub(Cfg.IntIqEntries, int_occ + throttle_iq));
    mem_iq_free = 6'(sat_sub(Cfg.MemIqEntries, mem_occ + throttle_iq));
    fp_iq_free  = 6'(Cfg.FpIqEntries);
    ldq_tail    = m.ldq_tail();
    ldq_free    = (LdqIdxW + 1)'(m.ldq_free());
    stq_tail    = m.stq_tail();
    stq_free    = (StqIdxW + 1)'(m.stq_free());
    wakeup      = '0;
    cancel      = '0;
    for (int w = 0; w < NumWb; w++) begin
      if (plan_wake[w] >= 0) begin
        wakeup[w].valid = 1'b1;
        wakeup[w].pdst  = elm_preg_t'(m.live[plan_wake[w]].pdst);
      end
      if (plan_cancel[w] >= 0) begin
        cancel[w].valid = 1'b1;
        cancel[w].pdst  = elm_preg_t'(m.live[plan_cancel[w]].pdst);
      end
    end
    br_update = '0;
    if (plan_br) begin
      br_update.valid      = 1'b1;
      br_update.ckpt       = elm_ckpt_t'(plan_br_ckpt);
      br_update.rob_idx    = m.live[plan_br_live].rob_idx;
      br_update.mispredict = plan_mis;
      br_update.taken      = 1'($urandom_range(1));
      br_update.target     = elm_pc_t'({$urandom(), $urandom()}) & ~elm_pc_t'(1);
      br_update.pc         = m.live[plan_br_live].uop.pc;
      br_update.cf         = m.live[plan_br_live].uop.cf;
    end
    retire = '0;
    for (int r = 0; r < int'(plan_retire); r++) begin
      retire[r].valid    = 1'b1;
      retire[r].pc       = m.live[r].uop.pc;
      retire[r].instr    = m.live[r].uop.raw;
      retire[r].rd_we    = m.live[r].has_rd;
      retire[r].rd       = m.live[r].uop.rd;
      retire[r].pdst     = elm_preg_t'(m.live[r].pdst);
      retire[r].old_pdst = elm_preg_t'(m.live[r].old_pdst);
      retire[r].is_load  = m.live[r].is_ld;
      retire[r].is_store = m.live[r].is_st;
      retire[r].priv     = 2'b11;
    end
    flush = '0;
    if (plan_flush) begin
      flush.valid = 1'b1;
      flush.pc    = elm_pc_t'(40'h80_0000_0000);
    end
  endtask

  // -----------------------------------------------------------------------------------------
  // Observation: outputs of the cycle, in the model's event order
  // -----------------------------------------------------------------------------------------
  task automatic observe();
    bit          kill;
    int unsigned n_disp;
    int unsigned n_int;
    int unsigned n_mem;
    int unsigned n_ld;
    int unsigned n_st;
    bit          seen_gap;
    kill = plan_flush || (plan_br && plan_mis);
    if (trace) begin
      $display("TRACE %0d ph %0d dec v%b r%b take %b/%0d dis %b br %b/%b/%0d ret %0d fl %b", cycle,
               phase, dec_valid, dec_ready, ckpt_take.valid, ckpt_take.ckpt, dis_rob_valid,
               plan_br, plan_mis, plan_br_ckpt, plan_retire, plan_flush);
    end
    // 0. decode handshake; decode empties on a kill whether or not the group was taken (the
    // model kills it with the other pending uops)
    if (grp_n > 0) begin
      if (kill) begin
        grp_n = 0;
      end else if (dec_ready) begin
        grp_n = 0;
        n_groups++;
      end else begin
        n_stall_cycles++;
      end
    end
    // 1. checkpoint take (D1); a take in a kill cycle belongs to a dropped uop
    if (ckpt_take.valid) begin
      n_takes++;
      if (!kill) m.take(ckpt_take);
      else if (int'(ckpt_take.ckpt) >= int'(Cfg.Checkpoints))
        m.error("ckpt_take_o.ckpt out of range");
    end
    if (plan_br && !plan_mis) m.ckpt_resolving[plan_br_ckpt] = 1'b1;
    // 3. dispatch (D2); dropped by every receiver in a flush cycle
    n_disp   = 0;
    n_int    = 0;
    n_mem    = 0;
    n_ld     = 0;
    n_st     = 0;
    seen_gap = 1'b0;
    for (int s = 0; s < W; s++) begin
      if (!dis_rob_valid[s]) begin
        seen_gap = 1'b1;
        if (dis_int_valid[s] || dis_mem_valid[s] || dis_fp_valid[s]) begin
          m.error($sformatf("slot %0d: queue valid without dis_rob_valid", s));
        end
        continue;
      end
      if (seen_gap) m.error("dis_rob_valid_o is not contiguous from slot 0");
      n_disp++;
      if (dis_int_valid[s]) n_int++;
      if (dis_mem_valid[s]) n_mem++;
      if (trace) begin
        $display("TRACE   dis %0d pc %h fu %0d rd x%0d/%0d p%0d old p%0d mask %b tag %0d", s,
                 dis_uop[s].pc, dis_uop[s].fu, dis_uop[s].rd, dis_uop[s].rd_type, dis_uop[s].pdst,
                 dis_uop[s].old_pdst, dis_uop[s].br_mask, dis_uop[s].br_tag);
        $display("TRACE     rs1 x%0d/%0d p%0d busy %b rs2 x%0d/%0d p%0d busy %b", dis_uop[s].rs1,
                 dis_uop[s].rs1_type, dis_uop[s].prs1, dis_uop[s].prs1_busy, dis_uop[s].rs2,
                 dis_uop[s].rs2_type, dis_uop[s].prs2, dis_uop[s].prs2_busy);
      end
      if (plan_flush) continue;
      m.dispatch(dis_uop[s], s, dis_int_valid[s], dis_mem_valid[s], dis_fp_valid[s], rob_tail,
                 ldq_tail, stq_tail, n_ld, n_st);
      // A uop with a decode-time exception takes no load- or store-queue entry
      if ((dis_uop[s].fu == FuLd) && !dis_uop[s].exc_valid) n_ld++;
      if ((dis_uop[s].fu == FuSt) && !dis_uop[s].exc_valid) n_st++;
    end
    // 3b. wakeups and cancels of this cycle: dispatch reads the registered busy table, so they
    // count for the uops dispatched from the next cycle on
    for (int w = 0; w < NumWb; w++) begin
      if (trace && (plan_wake[w] >= 0)) $display("TRACE   wakeup p%0d", wakeup[w].pdst);
      if (trace && (plan_cancel[w] >= 0)) $display("TRACE   cancel p%0d", cancel[w].pdst);
      if (plan_wake[w] >= 0) begin
        m.wakeup(m.live[plan_wake[w]].pdst);
        n_wakeups++;
      end
      if (plan_cancel[w] >= 0) begin
        m.cancel(m.live[plan_cancel[w]].pdst);
        n_cancels++;
      end
    end
    if (n_disp > rob_free) m.error($sformatf("%0d dispatched, rob_free_i %0d", n_disp, rob_free));
    if (n_int > int_iq_free) m.error($sformatf("%0d to the int IQ, free %0d", n_int, int_iq_free));
    if (n_mem > mem_iq_free) m.error($sformatf("%0d to the mem IQ, free %0d", n_mem, mem_iq_free));
    if (n_ld > ldq_free) m.error($sformatf("%0d loads dispatched, ldq_free_i %0d", n_ld, ldq_free));
    if (n_st > stq_free) m.error($sformatf("%0d stores dispatched, stq_free %0d", n_st, stq_free));
    if ((phase == PhExtra) && (n_disp > 0) && !plan_flush) begin
      m.error("a uop with a destination dispatched although every register is mapped or in flight");
    end
    int_occ += n_int;
    mem_occ += n_mem;
    // 4. retirement, 5. branch update, 6. flush
    if (!plan_flush) begin
      for (int r = 0; r < int'(plan_retire); r++) m.retire_oldest();
      if (plan_br) begin
        if (plan_mis) begin
          int bi;
          bi = -1;
          foreach (m.live[i]) begin
            if (m.live[i].uop.needs_ckpt && !m.live[i].resolved &&
                (m.live[i].ckpt == plan_br_ckpt)) begin
              bi = i;
            end
          end
          if (bi < 0) finish_fail("testbench: resolved branch not found");
          m.resolve_mispredict(bi);
        end else begin
          m.resolve_correct(plan_br_ckpt);
        end
      end
    end else begin
      // The retirements of the flush cycle are committed before the copy
      for (int r = 0; r < int'(plan_retire); r++) m.retire_oldest();
      m.flush();
      int_occ = 0;
      mem_occ = 0;
    end
    no_offer_next = kill;
    // Watchdog
    if ((dec_valid != '0) && !dec_ready && (n_disp == 0)) begin
      stall_cnt++;
      if (stall_cnt >= StallLimit) begin
        finish_fail(
            $sformatf(
            "dec_ready_o low for %0d cycles with nothing dispatched (cycle %0d)", StallLimit, cycle
            ));
      end
    end else begin
      stall_cnt = 0;
    end
    // Environment: issue-queue drain, store drain
    if ((phase == PhAlloc) || (phase == PhExtra)) begin
      int_occ = 0;
      mem_occ = 0;
    end
    for (int i = 0; i < int'(Cfg.NumAlu); i++) begin
      if ((int_occ > 0) && ($urandom_range(99) < r_issue)) int_occ--;
    end
    for (int i = 0; i < int'(Cfg.NumAddrPipes); i++) begin
      if ((mem_occ > 0) && ($urandom_range(99) < r_issue)) mem_occ--;
    end
    begin
      int unsigned li;
      int unsigned lm;
      li = 0;
      lm = 0;
      foreach (m.live[i]) begin
        if (!m.live[i].uop.exc_valid && (m.live[i].uop.fu != FuNone)) begin
          if (m.live[i].uop.iq == IqInt) li++;
          if (m.live[i].uop.iq == IqMem) lm++;
        end
      end
      if (int_occ > li) int_occ = li;
      if (mem_occ > lm) mem_occ = lm;
    end
    if ($urandom_range(2) == 0) m.drain_store();
    m.end_cycle();
  endtask

  // -----------------------------------------------------------------------------------------
  // Phase sequencing
  // -----------------------------------------------------------------------------------------
  task automatic next_phase();
    phase_cycle++;
    case (phase)
      PhLearn: begin
        if ((learn_next >= 32) && (grp_n == 0) && (m.pending.size() == 0)) begin
          if (!m.all_learned()) finish_fail("reset mapping not learned after reading x1..x31");
          phase = PhRandom;
          phase_cycle = 0;
        end
      end
      PhRandom: begin
        if (cycle >= (cons_round + 1) * ConsPeriod) begin
          phase = PhDrain;
          phase_cycle = 0;
        end
      end
      PhDrain: begin
        if ((grp_n == 0) && (m.pending.size() == 0)) begin
          phase = PhEmpty;
          phase_cycle = 0;
        end
        if (phase_cycle > 3000) finish_fail("drain: accepted uops never dispatched");
      end
      PhEmpty: begin
        if ((m.live.size() == 0) && (m.pending.size() == 0)) begin
          phase = PhSettle;
          phase_cycle = 0;
        end
        if (phase_cycle > 3000) finish_fail("drain: the ROB model did not empty");
      end
      PhSettle: begin
        if (phase_cycle >= 4) begin
          phase            = PhAlloc;
          phase_cycle      = 0;
          alloc_target     = NumFree;
          alloc_offered    = 0;
          alloc_start_disp = m.n_dispatched;
        end
      end
      PhAlloc: begin
        int unsigned limit;
        limit = (NumFree + W - 1) / W + 8;
        if (m.n_dispatched - alloc_start_disp == NumFree) begin
          alloc_cycles = phase_cycle;
          $display("INFO cycle %0d: %0d allocations after a drain (%s) in %0d cycles", cycle,
                   NumFree, cons_round[0] ? "flush" : "retire", alloc_cycles);
          n_alloc_rounds++;
          cons_round++;
          phase_cycle = 0;
          if (Cfg.RobEntries > NumFree) begin
            phase         = PhExtra;
            alloc_target  = 1;
            alloc_offered = 0;
          end else begin
            phase = PhRandom;
          end
        end else if (phase_cycle > limit) begin
          finish_fail($sformatf(
                      "free list: %0d of %0d allocations dispatched %0d cycles after a drain (%s)",
                      m.n_dispatched - alloc_start_disp,
                      NumFree,
                      limit,
                      cons_round[0] ? "flush" : "retire"
                      ));
        end
      end
      PhExtra: begin
        if (phase_cycle >= 40) begin
          phase = PhRandom;
          phase_cycle = 0;
        end
      end
      default: ;
    endcase
  endtask

  initial begin
    // +tb_seed=<n> replaces the fixed seed (exploration runs; the make target uses Seed)
    if (!$value$plusargs("tb_seed=%d", seed)) seed = Seed;
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    m = new(W, Cfg.IntPhysRegs, Cfg.Checkpoints, Cfg.RobEntries, Cfg.LdqEntries,
            Cfg.StqEntries);
    g = new();
    // Start the queues near their wrap points
    m.rob_head = elm_rob_idx_t'(Cfg.RobEntries - 3);
    m.ldq_head = elm_ldq_idx_t'(Cfg.LdqEntries - 2);
    m.stq_head = elm_stq_idx_t'(Cfg.StqEntries - 1);
    phase         = PhLearn;
    cycle         = 0;
    phase_cycle   = 0;
    cons_round    = 0;
    grp_n         = 0;
    learn_next    = 1;
    no_offer_next = 1'b0;
    int_occ       = 0;
    mem_occ       = 0;
    stall_cnt     = 0;
    new_rates();
    plan_env();
    drive();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    while ((cycle < Cycles) || (phase != PhRandom) || (cons_round * ConsPeriod < Cycles)) begin
      @(posedge clk);
      #1;
      cycle++;
      if ((phase == PhRandom) && (cycle >= next_rates)) new_rates();
      plan_decode();
      plan_env();
      drive();
      #7;
      observe();
      next_phase();
      if (m.errors > 0) begin
        finish_fail($sformatf("%0d errors, first: %s", m.errors, m.first_error));
      end
      if (cycle > Cycles + 20000) finish_fail("watchdog: test did not end");
    end
    $display("INFO dispatched %0d retired %0d groups %0d takes %0d", m.n_dispatched, m.n_retired,
             n_groups, n_takes);
    $display("INFO mispredicts %0d correct %0d flushes %0d wakeups %0d cancels %0d",
             m.n_mispredicts, m.n_correct, m.n_flushes, n_wakeups, n_cancels);
    $display("INFO busy checks %0d (%0d busy) intra-group sources %0d stall cycles %0d",
             m.n_busy_checks, m.n_busy_set, m.n_intra_group, n_stall_cycles);
    $display("INFO free-list conservation rounds %0d", n_alloc_rounds);
    if ((m.n_dispatched < 1000) || (m.n_mispredicts < 20) || (n_alloc_rounds < 2)) begin
      finish_fail("too little traffic for a meaningful test");
    end
    $display("PASS tb_elm_rename");
    $finish;
  end

endmodule
