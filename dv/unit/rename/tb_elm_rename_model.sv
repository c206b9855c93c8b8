// tb_elm_rename_model: reference model of rename and dispatch for tb_elm_rename.
// Keeps the committed map table (arch register -> physical register), the uops accepted from
// decode and not yet dispatched (in program order), the dispatched uops in flight (the ROB
// model, in program order), the busy state of every physical register and the checkpoints in
// use. The speculative mapping of a register at a point of the program is the pdst of the
// youngest older live producer, else the committed mapping. Every dispatched uop is checked
// against it: prs1/prs2, old_pdst, pdst (never mapped or in flight), br_mask (exactly the
// unresolved checkpoints older than the uop), br_tag (the checkpoint taken for it), rob_idx,
// ldq_idx and stq_idx (tails in program order) and prs*_busy. The reset mapping is learned
// from the first reads of each register and checked to be one-to-one.
// Order of the events of one cycle: checkpoint takes, dispatches, wakeups and cancels (the
// busy bits a dispatch reads are those of the previous cycle's end), retirements, branch
// update, flush, then the decode handshake.
package tb_elm_rename_model_pkg;

  import elm_pkg::*;

  localparam int unsigned NumArch = 32;

  // A uop known to the model (accepted from decode or dispatched).
  typedef struct {
    elm_uop_t      uop;       // as offered by decode
    elm_fe_state_t fe_state;
    bit            has_take;  // a checkpoint was taken for it (needs_ckpt only)
    int unsigned   ckpt;
    // Filled at dispatch
    bit            has_rd;
    int unsigned   pdst;
    int unsigned   old_pdst;
    bit            resolved;  // branch resolved correctly (checkpoint freed)
    bit            is_ld;
    bit            is_st;
    elm_rob_idx_t  rob_idx;
  } tb_uop_t;

  class tb_elm_rename_model;
    // Configuration
    int unsigned      width;
    int unsigned      num_pregs;
    int unsigned      num_ckpts;
    int unsigned      rob_entries;
    int unsigned      ldq_entries;
    int unsigned      stq_entries;
    // Architectural state
    int               cmap          [NumArch];  // committed mapping, -1 before it is learned
    int               smap          [NumArch];  // mapping after the youngest dispatched uop
    bit               busy          [MaxPhysRegs];
    bit               same_group    [MaxPhysRegs];  // allocated by this cycle's group
    tb_uop_t          pending       [$];  // offered by decode, not yet dispatched
    tb_uop_t          live          [$];  // dispatched, not retired nor killed (ROB model)
    bit               ckpt_used     [MaxCheckpoints];
    bit               ckpt_resolving[MaxCheckpoints];  // resolved correctly in this cycle
    // Queue heads of the ROB, load queue and store queue models
    elm_rob_idx_t     rob_head;
    elm_ldq_idx_t     ldq_head;
    elm_stq_idx_t     stq_head;
    int unsigned      sb_count;  // committed stores still holding a store-queue entry
    // Statistics and errors
    int unsigned      errors;
    string            first_error;
    int unsigned      n_dispatched;
    int unsigned      n_retired;
    int unsigned      n_mispredicts;
    int unsigned      n_correct;
    int unsigned      n_flushes;
    int unsigned      n_busy_checks;
    int unsigned      n_busy_set;
    int unsigned      n_intra_group;

    function new(int unsigned cfg_width, int unsigned cfg_pregs, int unsigned cfg_ckpts,
                 int unsigned cfg_rob, int unsigned cfg_ldq, int unsigned cfg_stq);
      width       = cfg_width;
      num_pregs   = cfg_pregs;
      num_ckpts   = cfg_ckpts;
      rob_entries = cfg_rob;
      ldq_entries = cfg_ldq;
      stq_entries = cfg_stq;
      for (int i = 0; i < NumArch; i++) begin
        cmap[i] = -1;
        smap[i] = -1;
      end
      for (int i = 0; i < MaxPhysRegs; i++) begin
        busy[i] = 1'b0;
        same_group[i] = 1'b0;
      end
      for (int i = 0; i < MaxCheckpoints; i++) begin
        ckpt_used[i]      = 1'b0;
        ckpt_resolving[i] = 1'b0;
      end
      rob_head = '0;
      ldq_head = '0;
      stq_head = '0;
      sb_count = 0;
      errors   = 0;
    endfunction

    function void error(string msg);
      if (errors == 0) begin
        first_error = msg;
      end
      if (errors < 20) begin
        $display("ERROR %0t: %s", $time, msg);
      end
      errors++;
    endfunction

    // ---------------------------------------------------------------------------------------
    // Circular queue indices with the wrap bit at the top of the index type
    // ---------------------------------------------------------------------------------------
    static function int unsigned idx_add(int unsigned idx, int unsigned n, int unsigned entries,
                                         int unsigned entry_w);
      int unsigned e;
      int unsigned wrap;
      e    = idx & ((1 << entry_w) - 1);
      wrap = (idx >> entry_w) & 1;
      e    = e + n;
      while (e >= entries) begin
        e    = e - entries;
        wrap = wrap ^ 1;
      end
      return (wrap << entry_w) | e;
    endfunction

    function elm_rob_idx_t rob_add(elm_rob_idx_t idx, int unsigned n);
      return elm_rob_idx_t'(idx_add(int'(idx), n, rob_entries, RobIdxW));
    endfunction

    function elm_ldq_idx_t ldq_add(elm_ldq_idx_t idx, int unsigned n);
      return elm_ldq_idx_t'(idx_add(int'(idx), n, ldq_entries, LdqIdxW));
    endfunction

    function elm_stq_idx_t stq_add(elm_stq_idx_t idx, int unsigned n);
      return elm_stq_idx_t'(idx_add(int'(idx), n, stq_entries, StqIdxW));
    endfunction

    function int unsigned live_loads();
      int unsigned n = 0;
      foreach (live[i]) if (live[i].is_ld) n++;
      return n;
    endfunction

    function int unsigned live_stores();
      int unsigned n = 0;
      foreach (live[i]) if (live[i].is_st) n++;
      return n;
    endfunction

    // Tails and free counts the ROB, load queue and store queue models show to dispatch.
    function elm_rob_idx_t rob_tail();
      return rob_add(rob_head, live.size());
    endfunction

    function elm_ldq_idx_t ldq_tail();
      return ldq_add(ldq_head, live_loads());
    endfunction

    function elm_stq_idx_t stq_tail();
      return stq_add(stq_head, sb_count + live_stores());
    endfunction

    function int unsigned rob_free();
      return rob_entries - live.size();
    endfunction

    function int unsigned ldq_free();
      return ldq_entries - live_loads();
    endfunction

    function int unsigned stq_free();
      return stq_entries - sb_count - live_stores();
    endfunction

    // A committed store leaves the store queue (written to the cache).
    function void drain_store();
      if (sb_count > 0) begin
        sb_count--;
        stq_head = stq_add(stq_head, 1);
      end
    endfunction

    // ---------------------------------------------------------------------------------------
    // Physical register state
    // ---------------------------------------------------------------------------------------
    function bit preg_mapped(int unsigned p);
      for (int a = 1; a < NumArch; a++) begin
        if (cmap[a] == int'(p)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit preg_in_flight(int unsigned p);
      foreach (live[i]) begin
        if (live[i].has_rd && (live[i].pdst == p)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int unsigned num_unresolved();
      int unsigned n = 0;
      for (int c = 0; c < MaxCheckpoints; c++) if (ckpt_used[c]) n++;
      return n;
    endfunction

    // Speculative map after all live uops, from the committed map.
    function void rebuild_smap();
      for (int a = 0; a < NumArch; a++) smap[a] = cmap[a];
      foreach (live[i]) begin
        if (live[i].has_rd) smap[live[i].uop.rd] = int'(live[i].pdst);
      end
    endfunction

    function bit all_learned();
      for (int a = 1; a < NumArch; a++) if (cmap[a] < 0) return 1'b0;
      return 1'b1;
    endfunction

    // ---------------------------------------------------------------------------------------
    // Events
    // ---------------------------------------------------------------------------------------
    // Decode offers a uop (held until taken, or killed).
    function void accept(elm_uop_t uop, elm_fe_state_t fe_state);
      tb_uop_t u;
      u.uop      = uop;
      u.fe_state = fe_state;
      u.has_take = 1'b0;
      u.ckpt     = 0;
      u.has_rd   = 1'b0;
      u.pdst     = 0;
      u.old_pdst = 0;
      u.resolved = 1'b0;
      u.is_ld    = 1'b0;
      u.is_st    = 1'b0;
      u.rob_idx  = '0;
      pending.push_back(u);
    endfunction

    // ckpt_take_o: the oldest accepted checkpointed uop without a checkpoint gets it.
    function void take(elm_ckpt_take_t t);
      int found = -1;
      foreach (pending[i]) begin
        if (pending[i].uop.needs_ckpt && !pending[i].has_take) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        error($sformatf("ckpt_take_o (ckpt %0d) without a checkpointed uop waiting", t.ckpt));
        return;
      end
      if (int'(t.ckpt) >= int'(num_ckpts)) begin
        error($sformatf("ckpt_take_o.ckpt %0d out of range", t.ckpt));
        return;
      end
      if (ckpt_used[t.ckpt]) begin
        error($sformatf("ckpt_take_o takes checkpoint %0d which is still in use", t.ckpt));
      end
      if (t.fe_state != pending[found].fe_state) begin
        error($sformatf(
              "ckpt_take_o.fe_state %h, expected %h (uop pc %h)",
              t.fe_state,
              pending[found].fe_state,
              pending[found].uop.pc
              ));
      end
      if ((t.rb_valid != pending[found].uop.rb_valid) ||
          (t.rb_valid && (t.rb_idx != pending[found].uop.rb_idx))) begin
        error($sformatf(
              "ckpt_take_o rb %b/%0d, expected %b/%0d (uop pc %h)",
              t.rb_valid,
              t.rb_idx,
              pending[found].uop.rb_valid,
              pending[found].uop.rb_idx,
              pending[found].uop.pc
              ));
      end
      pending[found].has_take = 1'b1;
      pending[found].ckpt     = int'(t.ckpt);
      ckpt_used[t.ckpt]       = 1'b1;
    endfunction

    function void wakeup(int unsigned p);
      busy[p] = 1'b0;
    endfunction

    function void cancel(int unsigned p);
      busy[p] = 1'b1;
    endfunction

    // Checks one source operand; learns the reset mapping on the first read.
    function void check_src(string name, logic [4:0] rs, elm_rtype_e rtype, elm_preg_t prs,
                            logic prs_busy, elm_pc_t pc);
      int exp;
      if (rtype == RtNone) begin
        // The rename chapter: a source without a register reads the constant register p0
        if ((prs != '0) || prs_busy) begin
          error($sformatf(
                "pc %h: %s = p%0d busy %b for a source of type RtNone, expected p0 0",
                pc,
                name,
                prs,
                prs_busy
                ));
        end
        return;
      end
      if (rtype != RtInt) return;
      exp = smap[rs];
      if (exp < 0) begin
        // First read of a register whose reset mapping is not known yet.
        if (int'(prs) >= int'(num_pregs)) begin
          error($sformatf("pc %h: %s = %0d out of range for x%0d", pc, name, prs, rs));
        end
        for (int a = 1; a < NumArch; a++) begin
          if (cmap[a] == int'(prs)) begin
            error($sformatf(
                  "pc %h: reset mapping of x%0d is p%0d, already the one of x%0d", pc, rs, prs, a));
          end
        end
        // The rename chapter: at reset register r maps to physical register r
        if (int'(prs) != int'(rs)) begin
          error($sformatf("pc %h: reset mapping of x%0d is p%0d, expected p%0d", pc, rs, prs, rs));
        end
        cmap[rs] = int'(prs);
        smap[rs] = int'(prs);
        exp      = int'(prs);
      end
      if (int'(prs) != exp) begin
        error($sformatf("pc %h: %s = p%0d for x%0d, expected p%0d", pc, name, prs, rs, exp));
      end
      n_busy_checks++;
      if (busy[exp]) n_busy_set++;
      if (prs_busy != busy[exp]) begin
        error($sformatf(
              "pc %h: %s_busy = %b for p%0d (x%0d), expected %b",
              pc,
              name,
              prs_busy,
              exp,
              rs,
              busy[exp]
              ));
      end
    endfunction

    // One dispatched uop in slot order. n_ld/n_st: loads and stores in older slots of the group.
    function void dispatch(elm_uop_t d, int unsigned slot, bit int_v, bit mem_v, bit fp_v,
                           elm_rob_idx_t tail_rob, elm_ldq_idx_t tail_ldq, elm_stq_idx_t tail_stq,
                           int unsigned n_ld, int unsigned n_st);
      tb_uop_t      u;
      elm_br_mask_t exp_mask;
      elm_br_mask_t care;
      bit           exp_int;
      bit           exp_mem;
      bit           rob_only;
      if (pending.size() == 0) begin
        error($sformatf("slot %0d dispatches pc %h, but no uop is waiting", slot, d.pc));
        return;
      end
      u = pending.pop_front();
      if (d.pc != u.uop.pc) begin
        error($sformatf(
              "slot %0d dispatches pc %h, expected pc %h (lost, repeated or killed)",
              slot,
              d.pc,
              u.uop.pc
              ));
        return;
      end
      n_dispatched++;
      if ((d.rd != u.uop.rd) || (d.rs1 != u.uop.rs1) || (d.rs2 != u.uop.rs2) ||
          (d.fu != u.uop.fu) || (d.iq != u.uop.iq) || (d.rd_type != u.uop.rd_type) ||
          (d.needs_ckpt != u.uop.needs_ckpt) || (d.exc_valid != u.uop.exc_valid) ||
          (d.imm != u.uop.imm) || (d.op != u.uop.op)) begin
        error($sformatf("pc %h: decoded fields changed between decode and dispatch", d.pc));
      end
      // Destination queues
      rob_only = (u.uop.fu == FuNone) || u.uop.exc_valid;
      exp_int  = !rob_only && (u.uop.iq == IqInt);
      exp_mem  = !rob_only && (u.uop.iq == IqMem);
      if ((int_v != exp_int) || (mem_v != exp_mem) || fp_v) begin
        error($sformatf(
              "pc %h: dis int/mem/fp valid %b%b%b, expected %b%b0",
              d.pc,
              int_v,
              mem_v,
              fp_v,
              exp_int,
              exp_mem
              ));
      end
      // Queue indices
      if (d.rob_idx != rob_add(tail_rob, slot)) begin
        error($sformatf(
              "pc %h: rob_idx %h, expected %h (tail %h + slot %0d)",
              d.pc,
              d.rob_idx,
              rob_add(
                  tail_rob, slot
              ),
              tail_rob,
              slot
              ));
      end
      u.is_ld = (u.uop.fu == FuLd) && !u.uop.exc_valid;
      u.is_st = (u.uop.fu == FuSt) && !u.uop.exc_valid;
      if (u.is_ld || u.is_st) begin
        if (d.ldq_idx != ldq_add(tail_ldq, n_ld)) begin
          error($sformatf("pc %h: ldq_idx %h, expected %h", d.pc, d.ldq_idx, ldq_add(tail_ldq, n_ld)
                ));
        end
        if (d.stq_idx != stq_add(tail_stq, n_st)) begin
          error($sformatf("pc %h: stq_idx %h, expected %h", d.pc, d.stq_idx, stq_add(tail_stq, n_st)
                ));
        end
      end
      // Branch mask: every unresolved checkpoint of an older live branch. A checkpoint that
      // resolves correctly in this cycle may be set or clear (the receiver clears it).
      exp_mask = '0;
      care     = '1;
      foreach (live[i]) begin
        if (live[i].uop.needs_ckpt && !live[i].resolved) exp_mask[live[i].ckpt] = 1'b1;
      end
      for (int c = 0; c < MaxCheckpoints; c++) begin
        if (ckpt_resolving[c]) begin
          care[c]     = 1'b0;
          exp_mask[c] = 1'b0;
        end
      end
      if ((d.br_mask & care) != exp_mask) begin
        error($sformatf(
              "pc %h: br_mask %b, expected %b (don't care %b)", d.pc, d.br_mask, exp_mask, ~care));
      end
      // Checkpoint of a branch
      if (u.uop.needs_ckpt) begin
        if (!u.has_take) begin
          error($sformatf("pc %h: checkpointed uop dispatched without ckpt_take_o", d.pc));
        end else if (int'(d.br_tag) != int'(u.ckpt)) begin
          error($sformatf("pc %h: br_tag %0d, ckpt_take_o gave %0d", d.pc, d.br_tag, u.ckpt));
        end
      end
      // Sources (older slots of the group are already in smap: intra-group dependences)
      if ((u.uop.rs1_type == RtInt) && (smap[u.uop.rs1] >= 0) && same_group[smap[u.uop.rs1]]) begin
        n_intra_group++;
      end
      check_src("prs1", u.uop.rs1, u.uop.rs1_type, d.prs1, d.prs1_busy, d.pc);
      check_src("prs2", u.uop.rs2, u.uop.rs2_type, d.prs2, d.prs2_busy, d.pc);
      // Destination
      u.has_rd = (u.uop.rd_type == RtInt);
      if (u.has_rd) begin
        if (int'(d.old_pdst) != smap[u.uop.rd]) begin
          error($sformatf(
                "pc %h: old_pdst p%0d for x%0d, expected p%0d",
                d.pc,
                d.old_pdst,
                u.uop.rd,
                smap[u.uop.rd]
                ));
        end
        if (int'(d.pdst) >= int'(num_pregs)) begin
          error($sformatf("pc %h: pdst p%0d out of range", d.pc, d.pdst));
        end else if (preg_mapped(int'(d.pdst))) begin
          error($sformatf(
                "pc %h: pdst p%0d is a committed mapping (double allocation)", d.pc, d.pdst));
        end else if (preg_in_flight(int'(d.pdst))) begin
          error($sformatf("pc %h: pdst p%0d is already in flight (double allocation)", d.pc, d.pdst
                ));
        end
        u.pdst          = int'(d.pdst);
        u.old_pdst      = int'(d.old_pdst);
        smap[u.uop.rd]  = int'(d.pdst);
        busy[d.pdst]    = 1'b1;
        same_group[d.pdst] = 1'b1;
      end
      u.rob_idx = d.rob_idx;
      live.push_back(u);
    endfunction

    // Retirement of the oldest live uop.
    function void retire_oldest();
      tb_uop_t u;
      u = live.pop_front();
      n_retired++;
      rob_head = rob_add(rob_head, 1);
      if (u.has_rd) begin
        cmap[u.uop.rd] = int'(u.pdst);
      end
      if (u.is_ld) ldq_head = ldq_add(ldq_head, 1);
      if (u.is_st) sb_count++;
    endfunction

    // Correct resolution: the checkpoint is freed and its mask bit cleared everywhere.
    function void resolve_correct(int unsigned ckpt);
      foreach (live[i]) begin
        if (live[i].uop.needs_ckpt && !live[i].resolved && (live[i].ckpt == ckpt)) begin
          live[i].resolved = 1'b1;
        end
      end
      ckpt_used[ckpt]      = 1'b0;
      ckpt_resolving[ckpt] = 1'b1;
      n_correct++;
    endfunction

    // Mispredict of the live branch at index bi: everything younger is killed, including the
    // uops accepted and not yet dispatched.
    function void resolve_mispredict(int unsigned bi);
      live[bi].resolved = 1'b1;
      ckpt_used[live[bi].ckpt] = 1'b0;
      while (live.size() > bi + 1) begin
        tb_uop_t k;
        k = live.pop_back();
        if (k.uop.needs_ckpt && !k.resolved) ckpt_used[k.ckpt] = 1'b0;
      end
      kill_pending();
      rebuild_smap();
      n_mispredicts++;
    endfunction

    function void kill_pending();
      foreach (pending[i]) begin
        if (pending[i].has_take) ckpt_used[pending[i].ckpt] = 1'b0;
      end
      pending.delete();
    endfunction

    function void flush();
      rob_head = rob_tail();
      live.delete();
      kill_pending();
      for (int c = 0; c < MaxCheckpoints; c++) ckpt_used[c] = 1'b0;
      rebuild_smap();
      n_flushes++;
    endfunction

    function void end_cycle();
      for (int c = 0; c < MaxCheckpoints; c++) ckpt_resolving[c] = 1'b0;
      for (int p = 0; p < MaxPhysRegs; p++) same_group[p] = 1'b0;
    endfunction

  endclass

endpackage
