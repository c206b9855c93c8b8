// tb_elm_frontend: test of elm_frontend (Application configuration) against an architectural
// control-flow model (tb_elm_fe_program) of a hand-assembled program (tb_elm_fe_image), behind
// a behavioral I-cache (tb_elm_fe_icache). The testbench plays decode, rename and ALU0: it
// takes D0 groups (random dec_ready_i; low when rename lacks a checkpoint), checks each
// correct-path instruction (pc, raw, RVC expansion against tb_elm_fe_rvc_ref, is_rvc, no
// fault), gives each conditional branch and JALR a checkpoint echoed on ckpt_take_i (one per
// cycle, from the cycle after delivery, with its fe_state and resume-buffer fields), resolves it
// 3 to 20 cycles after delivery on br_update_i: mispredict when the delivered next pc differs
// from the model's; wrong-path branches resolve as predicted. A mispredict kills the younger
// instructions; a random commit flush restarts the program at its entry.
// Checks besides the stream: an always-taken loop branch (entered and left by flushes) does not
// mispredict after SpinWarm executions, and the request after its packet's is the loop head's
// (next fetch; some in the very next cycle); every return predicted correctly after WarmRas cycles
// (depth up to 14; also after mispredicts at depth 1 and 2 whose wrong path returned); from
// br_update_i with a mispredict to the first dec_valid_o at most MaxRedirect cycles when the
// I-cache hits, with and without a resume-buffer hit (both must occur); no new request while
// fetch_stop_i; a fetch fault (at the flush target, or on the second half of a straddling
// instruction) gives one instruction with fault (fault_hi) and then nothing. Prints
// "FE_LATENCY redirect=<n> resume_hit=<m>" (worst clean cases). Inputs are driven at +1 after
// the edge, ic_rsp at +3, dec_ready_i at +5; outputs are sampled at +9.
module tb_elm_frontend;
  import elm_pkg::*;
  import tb_elm_fe_rvc_ref_pkg::*;
  import tb_elm_fe_program_pkg::*;
  import tb_elm_fe_icache_pkg::*;
  import tb_elm_fe_image_pkg::*;

  localparam elm_cfg_t Cfg = ElmCfgApplication;
  localparam int unsigned W = Cfg.DecodeWidth;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WarmRas = 4000;
  localparam int unsigned WarmLoop = 10000;
  localparam int unsigned MaxRedirect = 6;  // br_update_i to dec_valid_o (rename at +8)
  localparam int unsigned HangLimit = 3000;
  localparam int unsigned SpinCycles = 1200;  // length of an episode in the spin loop
  localparam int unsigned SpinWarm = 24;  // executions of an episode before the check
  localparam int unsigned Seed = 32'h5eed_fe01;
  localparam logic [63:0] BootAddr = 64'h0000_0000_8000_0000;
  localparam elm_pc_t FaultBase = 40'h00_8000_4000;  // 4 KB that answer with an access fault
  localparam int unsigned FaultCycles = 80;  // length of a fetch-fault episode

  // -----------------------------------------------------------------------------------------
  // DUT
  // -----------------------------------------------------------------------------------------
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               ic_req_valid;
  elm_ic_req_t                        ic_req;
  logic                               ic_req_ready;
  logic                               ic_flush;
  logic                               ic_rsp_valid;
  elm_ic_rsp_t                        ic_rsp;
  logic             [W-1:0]           dec_valid;
  elm_fetch_instr_t [W-1:0]           dec_instr;
  logic                               dec_ready;
  elm_ckpt_take_t                     ckpt_take;
  elm_br_update_t                     br_update;
  elm_flush_t                         flush;
  logic                               fetch_stop;

  always #5 clk = !clk;

  elm_frontend #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .boot_addr_i   (BootAddr),
      .ic_req_valid_o(ic_req_valid),
      .ic_req_o      (ic_req),
      .ic_req_ready_i(ic_req_ready),
      .ic_flush_o    (ic_flush),
      .ic_rsp_valid_i(ic_rsp_valid),
      .ic_rsp_i      (ic_rsp),
      .dec_valid_o   (dec_valid),
      .dec_instr_o   (dec_instr),
      .dec_ready_i   (dec_ready),
      .ckpt_take_i   (ckpt_take),
      .br_update_i   (br_update),
      .flush_i       (flush),
      .fetch_stop_i  (fetch_stop)
  );

  // -----------------------------------------------------------------------------------------
  // Back-end state
  // -----------------------------------------------------------------------------------------
  // A delivered checkpointed instruction (conditional branch or JALR), in program order.
  typedef struct {
    int unsigned   seq;
    elm_pc_t       pc;
    bit            correct;       // on the architectural path
    bit            mis;           // correct path: delivered next pc is wrong
    elm_pc_t       actual_next;
    bit            actual_taken;
    elm_pc_t       pred_next;
    bit            pred_taken;
    elm_cf_e       cf;
    bit            rvc;
    elm_fe_state_t fe_state;
    bit            rb_valid;
    logic [RbIdxW-1:0] rb_idx;
    int unsigned   ckpt;
    int unsigned   resolve_at;
    bit            take_sent;
    int unsigned   take_cycle;
    bit            wp_ras;        // its wrong path delivered a call or a return
    string         name;
  } tb_br_t;

  tb_elm_fe_program prog;
  tb_elm_fe_icache  ic;
  tb_br_t           outs         [$];
  bit               ckpt_used    [MaxCheckpoints];
  int unsigned      cycle;
  int unsigned      seq;
  bit               wrong_path;
  int unsigned      errors;
  string            first_error;
  bit               trace;
  int unsigned      seed;
  // Plan of the cycle
  bit               plan_br;
  int               plan_br_i;
  bit               plan_flush;
  int               plan_take_i;
  bit               rsp_driven;
  bit               kill;
  // Environment phases
  bit               clean_phase;
  int unsigned      next_phase_at;
  int unsigned      r_dec_ready;
  int unsigned      r_flush;  // per 10,000 cycles
  // Latency measurement
  bit               lat_active;
  int unsigned      lat_start;
  bit               lat_resume;
  bit               lat_clean;
  int unsigned      lat_max       [2];
  int unsigned      lat_min       [2];
  int unsigned      lat_sum       [2];
  int unsigned      lat_cnt       [2];
  int unsigned      lat_unclean;
  // Statistics
  int unsigned      n_correct;
  int unsigned      n_rvc;
  int unsigned      n_wrong;
  int unsigned      n_mis;
  int unsigned      n_flush;
  int unsigned      n_takes;
  int unsigned      n_ret;
  int unsigned      n_ret_late;
  int unsigned      n_ret_deep;
  int unsigned      n_ret_repair;
  int unsigned      n_straddle;
  int unsigned      last_progress;
  bit               repair_pending;
  int unsigned      stop_from;
  int unsigned      stop_to;
  bit               stop_prev;
  bit               req_prev;
  bit               fire_prev;
  int unsigned      fault_ep;  // 0 none, 1 fault at the flush pc, 2 on a straddling instruction
  int unsigned      fault_start;
  int unsigned      fault_next;
  bit               fault_seen;
  int unsigned      n_faults;
  bit               in_spin;
  int unsigned      spin_next;
  int unsigned      spin_exec;
  // Taken-branch fetch in the spin loop: the request after the branch's packet is its target
  bit               spin_br_known;
  elm_pc_t          spin_br_end;     // last parcel of the spin branch
  bit               spin_req_pend;   // the branch's packet was requested (warm spin loop)
  int unsigned      n_spin_next;     // requests checked
  int unsigned      n_spin_next_adj; // ... of them accepted in the very next cycle
  int unsigned      spin_req_cycle;
  elm_pc_t          flush_pc;
  bit               arch_hist     [GhistW];
  bit               lookup_hists  [int unsigned];
  bit               arch_hists    [int unsigned];
  int unsigned      br_exec       [string];
  int unsigned      br_mis        [string];
  int unsigned      br_mis_late   [string];

  function automatic void error(string msg);
    if (errors == 0) first_error = msg;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  task automatic finish_fail(input string msg);
    $display("FAIL tb_elm_frontend: %s", msg);
    $fatal(1);
  endtask

  // -----------------------------------------------------------------------------------------
  // Helpers
  // -----------------------------------------------------------------------------------------
  // Checkpointed classes (rename's needs_ckpt) from the delivered encoding.
  function automatic bit is_ckpt_instr(logic [31:0] instr);
    return (instr[6:0] == OpBranch) || ((instr[6:0] == OpJalr) && (instr[14:12] == 3'b000));
  endfunction

  function automatic bit is_call_or_ret(logic [31:0] instr);
    if ((instr[6:0] == OpJal) && (instr[11:7] == 5'd1)) return 1'b1;
    if ((instr[6:0] == OpJalr) && ((instr[11:7] == 5'd1) || (instr[19:15] == 5'd1))) return 1'b1;
    return 1'b0;
  endfunction

  function automatic elm_cf_e cf_of(logic [31:0] instr);
    if (instr[6:0] == OpBranch) return CfBranch;
    if (elm_is_link(instr[11:7])) return CfCallInd;
    if ((instr[11:7] == 5'd0) && elm_is_link(instr[19:15])) return CfRet;
    return CfJalr;
  endfunction

  function automatic int unsigned free_ckpts();
    int unsigned n = 0;
    for (int c = 0; c < int'(Cfg.Checkpoints); c++) if (!ckpt_used[c]) n++;
    return n;
  endfunction

  function automatic int unsigned alloc_ckpt();
    for (int c = 0; c < int'(Cfg.Checkpoints); c++) begin
      if (!ckpt_used[c]) begin
        ckpt_used[c] = 1'b1;
        return c;
      end
    end
    $fatal(1, "tb_elm_frontend: no free checkpoint (dec_ready_i rule broken)");
    return 0;
  endfunction

  function automatic void new_phase();
    clean_phase   = ($urandom_range(1) == 0);
    ic.p_ready    = clean_phase ? 100 : $urandom_range(95, 50);
    ic.p_evict    = clean_phase ? 0 : $urandom_range(30);
    ic.miss_min   = $urandom_range(8, 2);
    ic.miss_max   = ic.miss_min + $urandom_range(20);
    r_dec_ready   = $urandom_range(100, 50);
    r_flush       = $urandom_range(8);
    next_phase_at = cycle + $urandom_range(1500, 500);
    if (!clean_phase) begin
      stop_from = cycle + $urandom_range(400, 10);
      stop_to   = stop_from + $urandom_range(60, 1);
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // Planning and driving
  // -----------------------------------------------------------------------------------------
  function automatic void plan();
    plan_br     = 1'b0;
    plan_br_i   = -1;
    plan_take_i = -1;
    plan_flush  = ($urandom_range(9999) < r_flush);
    flush_pc    = prog.entry;
    // Episodes in the spin loop: enter and leave by a flush
    if (cycle == spin_next) begin
      plan_flush = 1'b1;
      in_spin    = !in_spin;
      flush_pc   = in_spin ? prog.lab["spin"] : prog.entry;
      spin_next  = cycle + (in_spin ? SpinCycles : $urandom_range(4000, 2500));
    end else if (in_spin) begin
      plan_flush = 1'b0;
    end
    // Fetch-fault episodes: a flush into the faulting region (or 16 bytes before it, where a
    // 32-bit instruction straddles into it), then a flush back to the program
    if (fault_ep != 0) begin
      plan_flush = (cycle == fault_start + FaultCycles);
      flush_pc   = prog.entry;
    end else if (!in_spin && (cycle >= fault_next) && (spin_next > cycle + 2 * FaultCycles)) begin
      plan_flush  = 1'b1;
      fault_ep    = $urandom_range(2, 1);
      fault_start = cycle;
      fault_seen  = 1'b0;
      flush_pc    = (fault_ep == 1) ? FaultBase : FaultBase - 16;
      fault_next  = cycle + $urandom_range(6000, 3000);
    end
    // Oldest due resolution
    foreach (outs[i]) begin
      if (outs[i].take_sent && (outs[i].take_cycle < cycle) && (outs[i].resolve_at <= cycle)) begin
        plan_br   = 1'b1;
        plan_br_i = i;
        break;
      end
    end
    // Oldest checkpoint not yet echoed (rename takes one per cycle, from D1)
    foreach (outs[i]) begin
      if (!outs[i].take_sent) begin
        plan_take_i = i;
        break;
      end
    end
  endfunction

  task automatic drive_early();
    br_update = '0;
    if (plan_br) begin
      tb_br_t b;
      b = outs[plan_br_i];
      br_update.valid      = 1'b1;
      br_update.ckpt       = elm_ckpt_t'(b.ckpt);
      br_update.rob_idx    = elm_rob_idx_t'(b.seq);
      br_update.pc         = b.pc;
      br_update.is_rvc     = b.rvc;
      br_update.cf         = b.cf;
      if (b.correct) begin
        br_update.mispredict = b.mis;
        br_update.taken      = b.actual_taken;
        br_update.target     = b.actual_next;
      end else begin
        br_update.mispredict = 1'b0;
        br_update.taken      = b.pred_taken;
        br_update.target     = b.pred_next;
      end
    end
    ckpt_take = '0;
    if (plan_take_i >= 0) begin
      ckpt_take.valid    = 1'b1;
      ckpt_take.ckpt     = elm_ckpt_t'(outs[plan_take_i].ckpt);
      ckpt_take.fe_state = outs[plan_take_i].fe_state;
      ckpt_take.rb_valid = outs[plan_take_i].rb_valid;
      ckpt_take.rb_idx   = outs[plan_take_i].rb_idx;
    end
    flush = '0;
    if (plan_flush) begin
      flush.valid = 1'b1;
      flush.pc    = flush_pc;
    end
    fetch_stop   = (cycle >= stop_from) && (cycle < stop_to);
    ic_req_ready = ic.ready();
  endtask

  // After ic_flush_o is known: the response of the cycle.
  task automatic drive_rsp();
    rsp_driven   = !ic_flush && ic.rsp_due(cycle);
    ic_rsp_valid = rsp_driven;
    ic_rsp       = rsp_driven ? ic.make_rsp(ic.q[0].vaddr) : '0;
  endtask

  // After dec_valid_o is known: take the group only when every checkpoint it needs is free.
  task automatic drive_dec_ready();
    int unsigned need;
    need = 0;
    for (int s = 0; s < W; s++) begin
      if (dec_valid[s] && is_ckpt_instr(dec_instr[s].instr)) need++;
    end
    dec_ready = ($urandom_range(99) < r_dec_ready) && (need <= free_ckpts());
  endtask

  // -----------------------------------------------------------------------------------------
  // Observation
  // -----------------------------------------------------------------------------------------
  function automatic void kill_younger(int unsigned keep);
    while (outs.size() > keep) begin
      tb_br_t b;
      b = outs.pop_back();
      ckpt_used[b.ckpt] = 1'b0;
    end
  endfunction

  function automatic tb_br_t blank_br();
    tb_br_t b;
    b.seq          = 0;
    b.pc           = '0;
    b.correct      = 1'b0;
    b.mis          = 1'b0;
    b.actual_next  = '0;
    b.actual_taken = 1'b0;
    b.pred_next    = '0;
    b.pred_taken   = 1'b0;
    b.cf           = CfNone;
    b.rvc          = 1'b0;
    b.fe_state     = '0;
    b.rb_valid     = 1'b0;
    b.rb_idx       = '0;
    b.ckpt         = 0;
    b.resolve_at   = 0;
    b.take_sent    = 1'b0;
    b.take_cycle   = 0;
    b.wp_ras       = 1'b0;
    b.name         = "";
    return b;
  endfunction

  function automatic void deliver_wrong(elm_fetch_instr_t fi);
    n_wrong++;
    if (is_call_or_ret(fi.instr)) begin
      foreach (outs[i]) if (outs[i].correct && outs[i].mis) outs[i].wp_ras = 1'b1;
    end
    if (is_ckpt_instr(fi.instr)) begin
      tb_br_t b;
      b             = blank_br();
      b.seq         = seq++;
      b.pc          = fi.pc;
      b.correct     = 1'b0;
      b.pred_taken  = fi.pred_taken;
      b.pred_next   = fi.pred_taken ? fi.pred_target : fi.pc + (fi.is_rvc ? 2 : 4);
      b.cf          = cf_of(fi.instr);
      b.rvc         = fi.is_rvc;
      b.fe_state    = fi.fe_state;
      b.rb_valid    = fi.rb_valid;
      b.rb_idx      = fi.rb_idx;
      b.ckpt        = alloc_ckpt();
      b.resolve_at  = cycle + $urandom_range(20, 3);
      b.name        = "wrong path";
      outs.push_back(b);
    end
  endfunction

  function automatic void deliver_correct(elm_fetch_instr_t fi);
    tb_step_t s;
    elm_pc_t  pred_next;
    if (fault_ep != 0) begin
      elm_pc_t fpc;
      fpc = (fault_ep == 1) ? FaultBase : FaultBase - 2;
      if (fault_seen) begin
        error($sformatf("pc %h delivered after the fetch fault (fetch must halt)", fi.pc));
        return;
      end
      if (fi.pc == fpc) begin
        if (!fi.fault || (fi.fault_cause != elm_isa_pkg::ExcInstrAccess) ||
            (fi.fault_hi != (fault_ep == 2))) begin
          error($sformatf(
                "pc %h: fault %b cause %0d fault_hi %b, expected 1 %0d %b",
                fi.pc,
                fi.fault,
                fi.fault_cause,
                fi.fault_hi,
                elm_isa_pkg::ExcInstrAccess,
                fault_ep == 2
                ));
        end
        fault_seen = 1'b1;
        n_faults++;
        last_progress = cycle;
        return;
      end
    end
    s = prog.step();
    if ((fi.pc != s.pc) || (fi.raw != s.raw) || (fi.is_rvc != s.rvc) || (fi.instr != s.instr)) begin
      error($sformatf(
            "stream: got pc %h raw %h instr %h rvc %b, expected pc %h raw %h instr %h rvc %b (%s)",
            fi.pc,
            fi.raw,
            fi.instr,
            fi.is_rvc,
            s.pc,
            s.raw,
            s.instr,
            s.rvc,
            s.name
            ));
      return;
    end
    if (fi.fault) error($sformatf("pc %h: fetch fault without a fault response", fi.pc));
    n_correct++;
    last_progress = cycle;
    if (s.rvc) n_rvc++;
    if (!s.rvc && (s.pc[3:1] == 3'd7)) n_straddle++;
    pred_next = fi.pred_taken ? fi.pred_target : fi.pc + (s.rvc ? 2 : 4);
    if ((s.kind == KBranch) || (s.kind == KRet)) begin
      tb_br_t b;
      b              = blank_br();
      b.seq          = seq++;
      b.pc           = fi.pc;
      b.correct      = 1'b1;
      b.mis          = (pred_next != s.next_pc);
      b.actual_next  = s.next_pc;
      b.actual_taken = s.taken;
      b.pred_taken   = fi.pred_taken;
      b.pred_next    = pred_next;
      b.cf           = (s.kind == KBranch) ? CfBranch : CfRet;
      b.rvc          = s.rvc;
      b.fe_state     = fi.fe_state;
      b.rb_valid     = fi.rb_valid;
      b.rb_idx       = fi.rb_idx;
      b.ckpt         = alloc_ckpt();
      b.resolve_at   = cycle + $urandom_range(20, 3);
      b.name         = s.name;
      outs.push_back(b);
      if (s.name != "") begin
        if (!br_exec.exists(s.name)) begin
          br_exec[s.name]     = 0;
          br_mis[s.name]      = 0;
          br_mis_late[s.name] = 0;
        end
        br_exec[s.name]++;
        if (b.mis) br_mis[s.name]++;
        if (b.mis && (cycle >= WarmLoop)) br_mis_late[s.name]++;
        if (s.name == "spin") begin
          spin_br_known = 1'b1;
          spin_br_end   = s.pc + (s.rvc ? 0 : 2);
          spin_exec++;
          if (b.mis && (spin_exec > SpinWarm)) begin
            error($sformatf(
                  "the always-taken loop branch at %h mispredicted at its %0d-th execution",
                  s.pc,
                  spin_exec
                  ));
          end
        end
        if (s.kind == KBranch) begin
          int unsigned h;
          h = 0;
          for (int j = 0; j < int'(GhistW); j++) h = (h << 1) | 32'(arch_hist[j]);
          if (s.name == "fwd_always") begin
            lookup_hists[32'(fi.fe_state.ghist)] = 1'b1;
            arch_hists[h] = 1'b1;
          end
          for (int j = int'(GhistW) - 1; j > 0; j--) arch_hist[j] = arch_hist[j-1];
          arch_hist[0] = s.taken;
        end
        if (trace && (s.kind == KBranch)) begin
          $display("TRACE   branch %s ghist %h taken %b pred %b mis %b", s.name, fi.fe_state.ghist,
                   s.taken, fi.pred_taken, b.mis);
        end
      end
      if (s.kind == KRet) begin
        n_ret++;
        if (cycle >= WarmRas) n_ret_late++;
        if (s.depth >= 10) n_ret_deep++;
        if (repair_pending && !b.mis) n_ret_repair++;
        repair_pending = 1'b0;
        if (b.mis && (cycle >= WarmRas)) begin
          error($sformatf(
                "return %s at %h (depth %0d) predicted to %h, returns to %h",
                s.name,
                s.pc,
                s.depth,
                pred_next,
                s.next_pc
                ));
        end
      end
      if (b.mis) begin
        wrong_path = 1'b1;
        n_mis++;
      end
    end else if (pred_next != s.next_pc) begin
      error($sformatf(
            "pc %h (%s): delivered next pc %h, but it is %h and no checkpoint repairs it",
            fi.pc,
            s.name,
            pred_next,
            s.next_pc
            ));
    end
  endfunction

  task automatic observe();
    bit rsp_given;
    bit req_fire;
    bit is_mis;
    kill      = plan_flush || (plan_br && outs[plan_br_i].correct && outs[plan_br_i].mis);
    is_mis    = !plan_flush && plan_br && outs[plan_br_i].correct && outs[plan_br_i].mis;
    rsp_given = rsp_driven && !ic_flush;
    req_fire  = ic_req_valid && ic_req_ready;
    // Next fetch (the chapter's Pipeline, F0 and F1): once the spin branch is predicted taken
    // from the next-fetch entry, the request accepted after its packet's request is the loop
    // head's packet, with no sequential request between (a branch in the last parcel keeps
    // the F1 bubble for its fall-through entry and is not checked).
    if (ic_flush || !in_spin) spin_req_pend = 1'b0;
    if (req_fire && !ic_flush && spin_req_pend) begin
      n_spin_next++;
      if (cycle == spin_req_cycle + 1) n_spin_next_adj++;
      if (ic_req.vaddr[PcW-1:4] != prog.lab["spin"][PcW-1:4]) begin
        error($sformatf(
              "request %h after the spin branch's packet, expected the loop head %h",
              ic_req.vaddr,
              prog.lab["spin"]
              ));
      end
      spin_req_pend = 1'b0;
    end
    if (req_fire && in_spin && !plan_flush && spin_br_known && (spin_exec > SpinWarm) &&
        (spin_br_end[3:1] != 3'd7) && (ic_req.vaddr[PcW-1:4] == spin_br_end[PcW-1:4])) begin
      spin_req_pend  = 1'b1;
      spin_req_cycle = cycle;
    end
    if (trace) begin
      $display("TRACE %0d req %b%b %h fl %b rsp %b dec %b/%b pc0 %h br %b take %b flush %b wp %b",
               cycle, ic_req_valid, ic_req_ready, ic_req.vaddr, ic_flush, rsp_given, dec_valid,
               dec_ready, dec_instr[0].pc, plan_br, plan_take_i >= 0, plan_flush, wrong_path);
    end
    // Latency window: the I-cache must hit and be ready for the measurement to count
    if (lat_active) begin
      if (dec_valid[0] && (cycle > lat_start)) begin
        int unsigned l;
        int unsigned k;
        l = cycle - lat_start;
        k = lat_resume ? 1 : 0;
        if (lat_clean) begin
          lat_cnt[k]++;
          lat_sum[k] += l;
          if (l > lat_max[k]) lat_max[k] = l;
          if (l < lat_min[k]) lat_min[k] = l;
          if (l > MaxRedirect) begin
            error($sformatf(
                  "redirect latency %0d cycles (resume-buffer hit %b), limit %0d",
                  l,
                  lat_resume,
                  MaxRedirect
                  ));
          end
        end else begin
          lat_unclean++;
        end
        lat_active = 1'b0;
      end
    end
    ic.update(cycle, rsp_given, ic_flush, req_fire, ic_req.vaddr);
    // No new request while fetch_stop_i is high (a request waiting for ready may stay)
    if (fetch_stop && stop_prev && ic_req_valid && !(req_prev && !fire_prev)) begin
      error($sformatf("new I-cache request %h while fetch_stop_i is high", ic_req.vaddr));
    end
    stop_prev = fetch_stop;
    req_prev  = ic_req_valid;
    fire_prev = req_fire;
    // The front-end chapter: dec_valid_o is low in a flush or mispredict cycle
    if (kill && (dec_valid != '0)) error("dec_valid_o high in a flush or mispredict cycle");
    // Contiguous D0 slots
    for (int s = 1; s < W; s++) begin
      if (dec_valid[s] && !dec_valid[s-1]) error("dec_valid_o is not contiguous from slot 0");
    end
    // Checkpoint echo of this cycle
    if (plan_take_i >= 0) begin
      outs[plan_take_i].take_sent  = 1'b1;
      outs[plan_take_i].take_cycle = cycle;
      n_takes++;
    end
    // Branch resolution and flush
    if (plan_flush && (fault_ep != 0) && (cycle == fault_start + FaultCycles)) begin
      if (!fault_seen) error("no instruction with a fetch fault was delivered");
      fault_ep = 0;
    end
    if (plan_flush) begin
      kill_younger(0);
      wrong_path = 1'b0;
      prog.restart(flush_pc);
      spin_exec  = 0;
      lat_active = 1'b0;
      n_flush++;
    end else if (plan_br) begin
      tb_br_t b;
      b = outs[plan_br_i];
      if (is_mis) begin
        kill_younger(plan_br_i + 1);
        wrong_path = 1'b0;
        lat_active = 1'b1;
        lat_start  = cycle;
        lat_clean  = 1'b1;
        lat_resume = b.pred_taken && !b.actual_taken && b.rb_valid && (b.cf == CfBranch);
        if (b.wp_ras) repair_pending = 1'b1;
      end
      ckpt_used[b.ckpt] = 1'b0;
      outs.delete(plan_br_i);
    end
    // D0 group (dropped by decode in a kill cycle)
    if (!kill && dec_ready && dec_valid[0]) begin
      for (int s = 0; s < W; s++) begin
        if (!dec_valid[s]) break;
        if (wrong_path) deliver_wrong(dec_instr[s]);
        else deliver_correct(dec_instr[s]);
      end
    end
    // The latency window (from the mispredict cycle on) counts only with I-cache hits and
    // ready high
    if (lat_active && (!ic_req_ready || fetch_stop || (req_fire && ic.q[$].miss))) begin
      lat_clean = 1'b0;
    end
    if (ic.errors > 0) error("I-cache port contract broken");
    if (prog.errors > 0) error("program model error");
  endtask

  // -----------------------------------------------------------------------------------------
  // Test
  // -----------------------------------------------------------------------------------------
  initial begin
    // +tb_seed=<n> replaces the fixed seed (exploration runs; the make target uses Seed)
    if (!$value$plusargs("tb_seed=%d", seed)) seed = Seed;
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    prog = tb_elm_fe_image_pkg::build(elm_pc_t'(BootAddr));
    ic = new(prog);
    ic.fault_base = FaultBase;
    // The lower half of a 32-bit instruction in the last parcel before the faulting region
    prog.mem[FaultBase-2] = 16'h0013;
    for (int c = 0; c < MaxCheckpoints; c++) ckpt_used[c] = 1'b0;
    for (int k = 0; k < 2; k++) begin
      lat_max[k] = 0;
      lat_min[k] = '1;
      lat_sum[k] = 0;
      lat_cnt[k] = 0;
    end
    cycle          = 0;
    seq            = 0;
    errors         = 0;
    wrong_path     = 1'b0;
    lat_active     = 1'b0;
    repair_pending = 1'b0;
    last_progress  = 0;
    stop_from    = 0;
    stop_to      = 0;
    stop_prev    = 1'b0;
    req_prev     = 1'b0;
    fire_prev    = 1'b0;
    new_phase();
    in_spin      = 1'b0;
    spin_br_known = 1'b0;
    spin_br_end  = '0;
    spin_req_pend = 1'b0;
    n_spin_next  = 0;
    n_spin_next_adj = 0;
    spin_req_cycle = 0;
    fault_ep     = 0;
    fault_start  = 0;
    fault_next   = 5000;
    fault_seen   = 1'b0;
    n_faults     = 0;
    spin_next    = 3000;
    spin_exec    = 0;
    flush_pc     = prog.entry;
    for (int j = 0; j < int'(GhistW); j++) arch_hist[j] = 1'b0;
    plan_br      = 1'b0;
    plan_flush   = 1'b0;
    plan_take_i  = -1;
    br_update    = '0;
    ckpt_take    = '0;
    flush        = '0;
    fetch_stop   = 1'b0;
    ic_req_ready = 1'b0;
    ic_rsp_valid = 1'b0;
    ic_rsp       = '0;
    dec_ready    = 1'b0;
    rst_n        = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    while (cycle < Cycles) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle >= next_phase_at) new_phase();
      plan();
      drive_early();
      #2;
      drive_rsp();
      #2;
      drive_dec_ready();
      #4;
      observe();
      if (errors > 0) finish_fail($sformatf("%0d errors, first: %s", errors, first_error));
      if (cycle - last_progress > HangLimit) begin
        finish_fail($sformatf(
                    "no correct-path instruction for %0d cycles (cycle %0d)", HangLimit, cycle));
      end
    end
    // Summary
    $display("INFO correct-path instructions %0d (RVC %0d, 32-bit across a packet %0d)", n_correct,
             n_rvc, n_straddle);
    $display("INFO wrong-path instructions %0d mispredicts %0d flushes %0d checkpoints %0d",
             n_wrong, n_mis, n_flush, n_takes);
    $display("INFO I-cache requests %0d misses %0d responses %0d dropped by ic_flush %0d",
             ic.n_req, ic.n_miss, ic.n_rsp, ic.n_dropped);
    $display("INFO returns %0d (after warm-up %0d, depth >= 10 %0d)", n_ret, n_ret_late,
             n_ret_deep);
    $display("INFO returns after a mispredict whose wrong path called or returned: %0d",
             n_ret_repair);
    foreach (br_exec[n]) begin
      $display("INFO branch %-12s executed %5d mispredicted %4d (after cycle %0d: %0d)", n,
               br_exec[n], br_mis[n], WarmLoop, br_mis_late[n]);
    end
    for (int k = 0; k < 2; k++) begin
      $display("INFO redirect latency %s: %0d clean cases, min %0d max %0d mean %0d.%0d",
               (k != 0) ? "with resume-buffer hit" : "without resume-buffer hit", lat_cnt[k],
               (lat_cnt[k] > 0) ? lat_min[k] : 0, lat_max[k],
               (lat_cnt[k] > 0) ? lat_sum[k] / lat_cnt[k] : 0,
               (lat_cnt[k] > 0) ? (lat_sum[k] * 10 / lat_cnt[k]) % 10 : 0);
    end
    $display("INFO redirect latency not measured (I-cache miss or not ready): %0d", lat_unclean);
    $display("INFO fetch faults delivered %0d", n_faults);
    $display("FE_LATENCY redirect=%0d resume_hit=%0d", lat_max[0], lat_max[1]);
    $display("INFO branch fwd_always: %0d distinct lookup histories, %0d distinct architectural",
             lookup_hists.size(), arch_hists.size());
    if (!br_exec.exists("spin") || (br_exec["spin"] < 200)) begin
      finish_fail("the spin loop branch ran too few times");
    end
    $display("INFO spin loop: %0d requests after the branch's packet, %0d in the next cycle",
             n_spin_next, n_spin_next_adj);
    if (!spin_br_known || (spin_br_end[3:1] == 3'd7)) begin
      finish_fail("the spin branch ends in the last parcel: the next-fetch check cannot run");
    end
    if (n_spin_next_adj == 0) finish_fail("no spin-loop target requested in the next cycle");
    if (lat_cnt[0] == 0) finish_fail("no clean redirect latency measured");
    if (lat_cnt[1] == 0) finish_fail("no resume-buffer hit observed");
    if (n_ret_deep == 0) finish_fail("no return at call depth 10 or more");
    if (n_faults < 2) finish_fail("fewer than two fetch-fault episodes");
    $display("PASS tb_elm_frontend");
    $finish;
  end

endmodule
