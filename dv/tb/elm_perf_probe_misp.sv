// elm_perf_probe_misp: per-mispredict timeline, in core cycles: branch dispatch, its latest
// source producer's issue, its issue, the redirect, and the rename, dispatch and first issue
// of the correct path (averages over the mispredicts whose target reached dispatch before a
// younger mispredict or a flush), and the resume buffer's hit rate:
//   PERF mispredict_breakdown: n <n> load_dep <n> load_to_branch_issue <c> ...
//   PERF load_to_branch_issue_hist: 0:<n> 1:<n> ... 7:<n> (7: seven or more cycles)
//   PERF resume_buffer: mispredicts <n> hits <n> rate <r> fall_through_entries <n> ...
// The loop timeline follows one mispredict's redirect to the next mispredict's redirect in
// segments (first correct-path instruction leaving the front end, its rename, the rename,
// dispatch, issue and wakeup of the load the next mispredicting branch depends on, that
// branch's issue, its resolution in E1 and the redirect), with the cycles the load and the
// branch waited in their queues split by cause, and classes of the mispredicts:
//   PERF restart_capture: target_fills <n> chased_packets <n> chased_restarts <n>
//   PERF misp_loop: n <n> <segment> <avg> ... total <avg>
//   PERF misp_loop_hist <segment>: 0:<n> ... 15:<n> (15: fifteen or more cycles)
//   PERF misp_load_wait: ... PERF misp_branch_wait: ... PERF misp_class: ...
//   PERF misp_fe_cycles(_long): the front-end segment's cycles by cause (elm_perf_probe_fe)
// The window is the kernel between the program's two reads of mcycle, as in the CPI stack.
// Bound into elm_core by elm_perf_probe_bind; reads the core's own signals only.
module elm_perf_probe_misp #(
    parameter int unsigned W = 4,
    parameter int unsigned NumAlu = 2,
    parameter int unsigned NumAp = 2,
    parameter int unsigned NInt = 24,
    parameter int unsigned NMem = 24
) (
    // clock and reset of the core
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // dispatch (D2), rename input (D1)
    input logic                   [W-1:0]         dis_valid_i,
    input elm_pkg::elm_uop_t      [W-1:0]         dis_uop_i,
    input logic                   [W-1:0]         ren_valid_i,
    input elm_pkg::elm_uop_t      [W-1:0]         ren_uop_i,
    input logic                                   ren_ready_i,
    // I1 issue packets of the integer ports and the address pipes
    input logic                   [NumAlu-1:0]    iss_int_valid_i,
    input elm_pkg::elm_uop_t      [NumAlu-1:0]    iss_int_uop_i,
    input logic                   [NumAp-1:0]     iss_mem_valid_i,
    input elm_pkg::elm_uop_t      [NumAp-1:0]     iss_mem_uop_i,
    // branch resolution, commit flush, mcycle reads, resume buffer
    input elm_pkg::elm_br_update_t                br_update_i,
    input elm_pkg::elm_flush_t                    flush_i,
    input elm_pkg::elm_csr_req_t                  csr_req_i,
    input logic                                   rb_hit_i,
    input logic                                   rb_alloc_i,
    input logic                                   rb_nt_alloc_i,  // target entry allocated
    input logic                                   rb_pf_fire_i,   // its prefetch requested
    input logic                                   fetch_idle_i,   // no I-cache request
    input logic                                   rb_cap_fill_i,  // target entry filled from a
                                                                  // captured packet
    input logic                                   chase_go_i,     // restart packet chased
    // front end: D0 output, F1 fall-through allocation, the resumed entry
    input logic                   [W-1:0]         fe_valid_i,
    input elm_pkg::elm_fetch_instr_t [W-1:0]      fe_instr_i,
    input logic                                   fe_ready_i,
    input logic                                   f1_taken_br_i,  // F1 taken conditional branch
    input elm_pkg::elm_pc_t                       f1_br_end_i,    // ... its last parcel
    input logic                                   f1_rb_ok_i,     // an entry was free
    input logic                                   rb_hit_straddle_i,
    // rename D2 register (the group renamed in the previous cycle when d1_fire_q)
    input logic                   [W-1:0]         d2_valid_i,
    input elm_pkg::elm_uop_t      [W-1:0]         d2_uop_i,
    // E1 resolution of the branch unit, load wakeups
    input elm_pkg::elm_br_update_t                br_resolve_i,
    input elm_pkg::elm_wakeup_t   [NumAp-1:0]     ld_wakeup_i,
    // integer queue: entry state and port 0 select
    input logic                   [NInt-1:0]      iiq_valid_i,
    input logic                   [NInt-1:0]      iiq_issued_i,
    input logic                   [NInt-1:0]      iiq_rdy1_i,
    input logic                   [NInt-1:0]      iiq_rdy2_i,
    input logic                   [NInt-1:0]      iiq_req0_i,
    input logic                   [NInt-1:0]      iiq_gnt0_i,
    input elm_pkg::elm_uop_t                      iiq_uop_i      [NInt],
    // memory queue: entry state, store-set block, address request and grant, pipe reservation
    input logic                   [NMem-1:0]      miq_valid_i,
    input logic                   [NMem-1:0]      miq_waiting_i,  // address part not issued
    input logic                   [NMem-1:0]      miq_rdy1_i,
    input logic                   [NMem-1:0]      miq_ss_block_i,
    input logic                   [NMem-1:0]      miq_req_i,
    input logic                   [NMem-1:0]      miq_gnt_i,
    input logic                   [NumAp-1:0]     miq_block_i,
    input elm_pkg::elm_uop_t                      miq_uop_i      [NMem],
    // front-end segment causes (elm_perf_probe_fe): D0 window, D1 stall terms, D2 room
    input logic                                   fq_second_i,
    input logic                                   d1_valid_i,
    input logic                                   d1_fire_i,
    input logic                                   d1_rest_i,
    input logic                                   d1_kill_i,
    input logic                                   d1_ckpt_ok_i,
    input logic                                   d1_int_ok_i,
    input logic                                   d1_fp_ok_i,
    input logic                                   d2_accept_i,
    input logic                   [W-1:0]         d2_to_int_i,
    input logic                   [W-1:0]         d2_to_mem_i,
    input logic                   [W-1:0]         d2_to_fp_i,
    input logic                   [W-1:0]         d2_to_ldq_i,
    input logic                   [W-1:0]         d2_to_stq_i,
    input logic                   [7:0]           rob_free_i,
    input logic                   [7:0]           int_iq_free_i,
    input logic                   [7:0]           mem_iq_free_i,
    input logic                   [7:0]           fp_iq_free_i,
    input logic                   [7:0]           ldq_free_i,
    input logic                   [7:0]           stq_free_i,
    // ... front-end redirects, the chase and the I-cache miss hold
    input logic                                   fe_restart_i,
    input logic                                   f1_redirect_i,
    input logic                                   f3_redirect_i,
    input logic                                   chase_q_i,
    input logic                                   chase_match_i,
    input logic                                   fe_straddle_i,
    input logic                                   ic_miss_i
);
  // Cause of every rename cycle, summed over the front-end segment of each loop
  elm_perf_probe_fe #(
      .W(W)
  ) u_fe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fe_valid_i   (fe_valid_i),
      .fe_instr_i   (fe_instr_i),
      .fe_ready_i   (fe_ready_i),
      .fq_second_i  (fq_second_i),
      .d1_valid_i   (d1_valid_i),
      .d1_fire_i    (d1_fire_i),
      .d1_rest_i    (d1_rest_i),
      .d1_kill_i    (d1_kill_i),
      .d1_ckpt_ok_i (d1_ckpt_ok_i),
      .d1_int_ok_i  (d1_int_ok_i),
      .d1_fp_ok_i   (d1_fp_ok_i),
      .d2_accept_i  (d2_accept_i),
      .d2_valid_i   (d2_valid_i),
      .d2_to_int_i  (d2_to_int_i),
      .d2_to_mem_i  (d2_to_mem_i),
      .d2_to_fp_i   (d2_to_fp_i),
      .d2_to_ldq_i  (d2_to_ldq_i),
      .d2_to_stq_i  (d2_to_stq_i),
      .rob_free_i   (rob_free_i),
      .int_iq_free_i(int_iq_free_i),
      .mem_iq_free_i(mem_iq_free_i),
      .fp_iq_free_i (fp_iq_free_i),
      .ldq_free_i   (ldq_free_i),
      .stq_free_i   (stq_free_i),
      .restart_i    (fe_restart_i),
      .f1_redirect_i(f1_redirect_i),
      .f3_redirect_i(f3_redirect_i),
      .chase_q_i    (chase_q_i),
      .chase_go_i   (chase_go_i),
      .chase_match_i(chase_match_i),
      .straddle_i   (fe_straddle_i),
      .ic_miss_i    (ic_miss_i)
  );

  localparam int unsigned RobSlots = 1 << elm_pkg::RobIdxW;
  localparam int unsigned Pregs = 1 << elm_pkg::PregW;
  typedef logic [elm_pkg::RobIdxW-1:0] rob_slot_t;

  typedef enum int {
    SLoadDep,       // mispredicts whose latest source producer was a load
    SLoadToIss,     // load issue to branch issue (load-dependent ones)
    SProdToIss,     // latest producer issue to branch issue (all)
    SDispToIss,     // branch dispatch to branch issue
    SIssToRedir,    // branch issue to redirect
    SRedirToRen,    // redirect to correct-path rename
    SRenToDis,      // rename to dispatch
    SDisToIss,      // correct-path dispatch to its first issue
    SProdToDis,     // latest producer issue to correct-path dispatch (the loop)
    NumSum
  } sum_e;

  localparam string Names[NumSum] = '{
      "load_dep",
      "load_to_branch_issue",
      "producer_to_branch_issue",
      "dispatch_to_branch_issue",
      "branch_issue_to_redirect",
      "redirect_to_rename",
      "rename_to_dispatch",
      "dispatch_to_issue",
      "producer_to_dispatch"
  };

  longint unsigned cycle;
  longint unsigned disp_cyc[RobSlots];
  longint unsigned iss_cyc[RobSlots];
  longint unsigned src_cyc[RobSlots];   // latest source producer issue, at branch issue
  bit src_load[RobSlots];
  longint unsigned prod_cyc[Pregs];
  bit prod_load[Pregs];
  longint unsigned sum[NumSum];
  localparam int unsigned HistBins = 8;  // load issue to branch issue: 0..6 and 7 or more
  longint unsigned hist[HistBins];
  longint unsigned n_done;
  longint unsigned n_misp;
  longint unsigned n_rb_hit;
  longint unsigned n_rb_alloc;
  longint unsigned n_rb_nt_alloc;
  longint unsigned n_rb_pf;
  longint unsigned n_idle;
  longint unsigned n_cap_fill;
  longint unsigned n_chase;
  longint unsigned n_chased_restart;
  bit chase_seen;  // the current restart has queued a chased packet
  bit in_window;
  int unsigned mcycle_reads;
  // the mispredict being followed
  int unsigned stage;  // 0 idle, 1 waiting rename, 2 waiting dispatch, 3 waiting issue
  elm_pkg::elm_pc_t target;
  longint unsigned t_prod, t_disp, t_iss, t_redir, t_ren, t_dis;
  bit f_load;
  bit [RobSlots-1:0] tgt_group;  // ROB entries of the correct path's first dispatch group

  initial begin
    cycle = 0;
    foreach (sum[k]) sum[k] = 0;
    foreach (hist[k]) hist[k] = 0;
    foreach (prod_cyc[k]) prod_cyc[k] = 0;
    foreach (prod_load[k]) prod_load[k] = 0;
    n_done = 0;
    n_misp = 0;
    n_rb_hit = 0;
    n_rb_alloc = 0;
    n_rb_nt_alloc = 0;
    n_rb_pf = 0;
    n_idle = 0;
    n_cap_fill = 0;
    n_chase = 0;
    n_chased_restart = 0;
    chase_seen = 1'b0;
    in_window = 1'b1;
    mcycle_reads = 0;
    stage = 0;
  end

  function automatic void account();
    sum[SLoadDep] += f_load;
    if (f_load) begin
      sum[SLoadToIss] += t_iss - t_prod;
      hist[((t_iss-t_prod)<64'(HistBins))?int'(t_iss-t_prod) : HistBins-1]++;
    end
    sum[SProdToIss] += t_iss - t_prod;
    sum[SDispToIss] += t_iss - t_disp;
    sum[SIssToRedir] += t_redir - t_iss;
    sum[SRedirToRen] += t_ren - t_redir;
    sum[SRenToDis] += t_dis - t_ren;
    sum[SDisToIss] += cycle - t_dis;
    sum[SProdToDis] += t_dis - t_prod;
    n_done++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (csr_req_i.valid && csr_req_i.read && (csr_req_i.addr == 12'hB00)) begin
        mcycle_reads++;
        if (mcycle_reads == 1) begin
          foreach (sum[k]) sum[k] = 0;
          foreach (hist[k]) hist[k] = 0;
          n_done = 0;
          n_misp = 0;
          n_rb_hit = 0;
          n_rb_alloc = 0;
          n_rb_nt_alloc = 0;
          n_rb_pf = 0;
          n_idle = 0;
          n_cap_fill = 0;
          n_chase = 0;
          n_chased_restart = 0;
        end else if (mcycle_reads == 2) begin
          in_window = 1'b0;
        end
      end
      // Following the current mispredict's target through rename, dispatch and issue
      if (stage == 3) begin
        for (int unsigned k = 0; k < NumAlu; k++) begin
          if (iss_int_valid_i[k] && tgt_group[rob_slot_t'(iss_int_uop_i[k].rob_idx)]) stage = 4;
        end
        for (int unsigned p = 0; p < NumAp; p++) begin
          if (iss_mem_valid_i[p] && tgt_group[rob_slot_t'(iss_mem_uop_i[p].rob_idx)]) stage = 4;
        end
        if (stage == 4) begin
          if (in_window) account();
          stage = 0;
        end
      end
      if (stage == 2 && dis_valid_i[0] && dis_uop_i[0].pc == target) begin
        t_dis = cycle;
        stage = 3;
        tgt_group = '0;
        for (int unsigned s = 0; s < W; s++) begin
          if (dis_valid_i[s]) tgt_group[rob_slot_t'(dis_uop_i[s].rob_idx)] = 1'b1;
        end
      end
      if (stage == 1 && ren_ready_i && ren_valid_i[0] && ren_uop_i[0].pc == target) begin
        t_ren = cycle;
        stage = 2;
      end
      // Stamps of dispatch and issue
      for (int unsigned s = 0; s < W; s++) begin
        if (dis_valid_i[s]) disp_cyc[rob_slot_t'(dis_uop_i[s].rob_idx)] = cycle;
      end
      for (int unsigned k = 0; k < NumAlu; k++) begin
        if (iss_int_valid_i[k]) begin
          automatic elm_pkg::elm_uop_t u = iss_int_uop_i[k];
          automatic longint unsigned t1 = (u.rs1_type == elm_pkg::RtInt) ? prod_cyc[u.prs1] : 0;
          automatic longint unsigned t2 = (u.rs2_type == elm_pkg::RtInt) ? prod_cyc[u.prs2] : 0;
          iss_cyc[rob_slot_t'(u.rob_idx)] = cycle;
          src_cyc[rob_slot_t'(u.rob_idx)] = (t1 > t2) ? t1 : t2;
          src_load[rob_slot_t'(u.rob_idx)] = (t1 > t2) ? prod_load[u.prs1] : prod_load[u.prs2];
          if (u.rd_type == elm_pkg::RtInt) begin
            prod_cyc[u.pdst] = cycle;
            prod_load[u.pdst] = 1'b0;
          end
        end
      end
      for (int unsigned p = 0; p < NumAp; p++) begin
        if (iss_mem_valid_i[p] && iss_mem_uop_i[p].fu == elm_pkg::FuLd &&
            iss_mem_uop_i[p].rd_type == elm_pkg::RtInt) begin
          prod_cyc[iss_mem_uop_i[p].pdst] = cycle;
          prod_load[iss_mem_uop_i[p].pdst] = 1'b1;
        end
      end
      if (in_window && rb_alloc_i) n_rb_alloc++;
      if (in_window && rb_nt_alloc_i) n_rb_nt_alloc++;
      if (in_window && rb_pf_fire_i) n_rb_pf++;
      if (in_window && fetch_idle_i) n_idle++;
      if (in_window && rb_cap_fill_i) n_cap_fill++;
      if (in_window && chase_go_i) begin
        n_chase++;
        if (!chase_seen) n_chased_restart++;
        chase_seen = 1'b1;
      end
      if (br_update_i.valid && br_update_i.mispredict) chase_seen = 1'b0;
      // A new mispredict replaces the one followed; a flush drops it.
      if (flush_i.valid) begin
        stage = 0;
      end else if (br_update_i.valid && br_update_i.mispredict) begin
        automatic rob_slot_t b = rob_slot_t'(br_update_i.rob_idx);
        if (in_window) begin
          n_misp++;
          if (rb_hit_i) n_rb_hit++;
        end
        stage = 1;
        target = br_update_i.target;
        t_redir = cycle;
        t_disp = disp_cyc[b];
        t_iss = iss_cyc[b];
        t_prod = (src_cyc[b] != 0 && src_cyc[b] <= iss_cyc[b]) ? src_cyc[b] : iss_cyc[b];
        f_load = src_load[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Loop timeline: from one mispredict's redirect to the next mispredict's redirect
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    LRedirToFe,     // redirect to the first correct-path instruction accepted from D0
    LFeToRen,       // ... to its rename
    LRenToLdRen,    // ... to the rename of the load the next mispredicting branch waited for
    LLdRenToDis,    // the load's rename to its dispatch
    LLdDisToIss,    // ... to its issue (I1)
    LLdIssToWk,     // ... to its wakeup (a consumer can be selected in the next cycle)
    LWkToBrIss,     // the load's wakeup to the branch's issue (I1)
    LBrIssToRes,    // the branch's issue to its resolution (E1)
    LResToRedir,    // resolution to the redirect (registered br_update)
    LTotal,         // redirect to redirect
    NumLoop
  } loop_e;

  localparam string LoopNames[NumLoop] = '{
      "redirect_to_fe",
      "fe_to_rename",
      "rename_to_load_rename",
      "load_rename_to_dispatch",
      "load_dispatch_to_issue",
      "load_issue_to_wakeup",
      "wakeup_to_branch_issue",
      "branch_issue_to_resolve",
      "resolve_to_redirect",
      "total"
  };
  localparam int unsigned LoopBins = 16;  // 0..14 and 15 or more

  // The load a value waited for last, with its stamps and its cycles of waiting in the memory
  // queue (operand not ready, store-set block, not selected with an older request winning,
  // pipe reserved by the LSU). Copied along the producer chain at each integer issue.
  typedef struct packed {
    bit              valid;
    longint unsigned ren;
    longint unsigned dis;
    longint unsigned iss;
    longint unsigned wk;
    longint unsigned w_opnd;
    longint unsigned w_ss;
    longint unsigned w_sel;
    longint unsigned w_port;
  } root_t;

  // Cycles a queued uop waited, per ROB slot (reset at dispatch)
  typedef struct packed {
    longint unsigned opnd;
    longint unsigned ss;
    longint unsigned sel;
    longint unsigned port;
    longint unsigned other;
  } wait_t;

  root_t           root_of [Pregs];   // per integer physical register, at its producer's issue
  longint unsigned ready_of[Pregs];   // earliest I1 of a consumer
  longint unsigned ren_of  [Pregs];   // rename cycle of the producer (stamped from D2)
  wait_t           wait_of [RobSlots];
  root_t           br_root [RobSlots];  // the branch's root load, at its issue
  longint unsigned br_rdy  [RobSlots];  // the I1 its operands allowed
  bit              rbv_of  [RobSlots];  // the branch carried a resume-buffer entry
  bit              nofree  [elm_pkg::elm_pc_t];  // F1 found no free entry for this branch
  longint unsigned res_cyc;             // E1 resolution of the last mispredict
  bit              d1_fire_q;           // the D2 register holds the group renamed last cycle
  longint unsigned lcycle;
  int unsigned     lreads;              // reads of mcycle (the window is between two)
  bit              lwin;

  longint unsigned lsum[NumLoop];
  longint unsigned lhist[NumLoop][LoopBins];
  longint unsigned n_loop;              // loops with a root load renamed on the correct path
  longint unsigned n_loop_noload;       // loops whose branch waited for no such load
  longint unsigned sum_noload;
  longint unsigned lw_sum[5];           // load waits: operand, store set, select, port, replays
  longint unsigned bw_sum[4];           // branch waits: operand, select, other, dispatch to I0
  longint unsigned n_start[2];          // loops by the start's kind: 0 refetch, 1 buffer hit
  longint unsigned sum_start[2];
  longint unsigned sum_start_ren[2];
  // classes of the mispredicts in the window
  longint unsigned c_pt_nt, c_pnt_t, c_other, c_hit_ft, c_hit_tgt, c_hit_straddle;
  longint unsigned c_miss_nofree, c_miss_noentry, c_miss_entry, c_miss_taken;
  // the loop being followed (started at the last mispredict)
  bit              lp_valid;
  bit              lp_hit;
  elm_pkg::elm_pc_t lp_target;
  longint unsigned lp_redir, lp_fe, lp_ren;

  initial begin
    loop_clear();
    foreach (root_of[k]) root_of[k] = '0;
    foreach (ready_of[k]) ready_of[k] = 0;
    foreach (ren_of[k]) ren_of[k] = 0;
    lp_valid = 1'b0;
    d1_fire_q = 1'b0;
    res_cyc = 0;
    lcycle = 0;
    lreads = 0;
    lwin = 1'b1;
  end

  function automatic void loop_clear();
    foreach (lsum[k]) lsum[k] = 0;
    foreach (lhist[k, b]) lhist[k][b] = 0;
    foreach (lw_sum[k]) lw_sum[k] = 0;
    foreach (bw_sum[k]) bw_sum[k] = 0;
    foreach (n_start[k]) begin
      n_start[k] = 0;
      sum_start[k] = 0;
      sum_start_ren[k] = 0;
    end
    n_loop = 0;
    n_loop_noload = 0;
    sum_noload = 0;
    {c_pt_nt, c_pnt_t, c_other, c_hit_ft, c_hit_tgt, c_hit_straddle} = '0;
    {c_miss_nofree, c_miss_noentry, c_miss_entry, c_miss_taken} = '0;
  endfunction

  function automatic real avg(longint unsigned s, longint unsigned n);
    return (n != 0) ? real'(s) / real'(n) : 0.0;
  endfunction

  function automatic int unsigned bin(longint unsigned v);
    return (v < 64'(LoopBins - 1)) ? int'(v) : LoopBins - 1;
  endfunction

  function automatic void loop_add(loop_e k, longint unsigned v);
    lsum[k] += v;
    lhist[k][bin(v)]++;
  endfunction

  // Source of an integer uop that allowed its issue last: its root load and ready cycle
  function automatic void latest_src(input elm_pkg::elm_uop_t u, output root_t r,
                                     output longint unsigned rdy);
    automatic longint unsigned r1 = (u.rs1_type == elm_pkg::RtInt) ? ready_of[u.prs1] : 0;
    automatic longint unsigned r2 = (u.rs2_type == elm_pkg::RtInt) ? ready_of[u.prs2] : 0;
    if (r1 >= r2) begin
      r   = (u.rs1_type == elm_pkg::RtInt) ? root_of[u.prs1] : '0;
      rdy = r1;
    end else begin
      r   = root_of[u.prs2];
      rdy = r2;
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Own cycle count (the same as the block above once both ran on this edge)
      automatic longint unsigned now;
      lcycle++;
      now = lcycle;
      if (csr_req_i.valid && csr_req_i.read && (csr_req_i.addr == 12'hB00)) begin
        lreads++;
        if (lreads == 1) begin
          loop_clear();
          u_fe.clear();
        end
        if (lreads == 2) lwin = 1'b0;
      end
      // Rename stamps: the D2 register holds the group D1 accepted in the previous cycle.
      if (d1_fire_q) begin
        for (int unsigned s = 0; s < W; s++) begin
          if (d2_valid_i[s] && d2_uop_i[s].rd_type == elm_pkg::RtInt) begin
            ren_of[d2_uop_i[s].pdst] = now - 1;
          end
        end
      end
      d1_fire_q = ren_ready_i && ren_valid_i[0];
      // Queue waits of this cycle, per ROB slot
      for (int unsigned e = 0; e < NMem; e++) begin
        if (miq_valid_i[e] && miq_waiting_i[e] && miq_uop_i[e].fu == elm_pkg::FuLd) begin
          automatic rob_slot_t r = rob_slot_t'(miq_uop_i[e].rob_idx);
          if (!miq_rdy1_i[e]) wait_of[r].opnd++;
          else if (miq_ss_block_i[e]) wait_of[r].ss++;
          else if (!miq_req_i[e]) wait_of[r].other++;
          else if (!miq_gnt_i[e]) begin
            if (|miq_block_i) wait_of[r].port++;
            else wait_of[r].sel++;
          end
        end
      end
      for (int unsigned e = 0; e < NInt; e++) begin
        if (iiq_valid_i[e] && !iiq_issued_i[e] && iiq_uop_i[e].cf == elm_pkg::CfBranch) begin
          automatic rob_slot_t r = rob_slot_t'(iiq_uop_i[e].rob_idx);
          if (!(iiq_rdy1_i[e] && iiq_rdy2_i[e])) wait_of[r].opnd++;
          else if (!iiq_req0_i[e]) wait_of[r].other++;
          else if (!iiq_gnt0_i[e]) wait_of[r].sel++;
        end
      end
      for (int unsigned s = 0; s < W; s++) begin
        if (dis_valid_i[s]) begin
          wait_of[rob_slot_t'(dis_uop_i[s].rob_idx)] = '0;
          rbv_of[rob_slot_t'(dis_uop_i[s].rob_idx)]  = dis_uop_i[s].rb_valid;
        end
      end
      // Issue: producers' ready cycles and root loads; the branch's record
      for (int unsigned k = 0; k < NumAlu; k++) begin
        if (iss_int_valid_i[k]) begin
          automatic elm_pkg::elm_uop_t u = iss_int_uop_i[k];
          automatic root_t r;
          automatic longint unsigned rdy;
          latest_src(u, r, rdy);
          if (u.cf == elm_pkg::CfBranch) begin
            br_root[rob_slot_t'(u.rob_idx)] = r;
            br_rdy[rob_slot_t'(u.rob_idx)]  = rdy;
          end
          if (u.rd_type == elm_pkg::RtInt) begin
            root_of[u.pdst]  = r;
            ready_of[u.pdst] = now + 1;
          end
        end
      end
      for (int unsigned p = 0; p < NumAp; p++) begin
        if (iss_mem_valid_i[p] && iss_mem_uop_i[p].fu == elm_pkg::FuLd &&
            iss_mem_uop_i[p].rd_type == elm_pkg::RtInt) begin
          automatic elm_pkg::elm_uop_t u = iss_mem_uop_i[p];
          automatic rob_slot_t r = rob_slot_t'(u.rob_idx);
          automatic root_t lr;
          // a replayed load issues again: the stamps are the last issue's
          lr.valid  = 1'b1;
          lr.ren    = ren_of[u.pdst];
          lr.dis    = disp_cyc[r];
          lr.iss    = now;
          lr.wk     = 0;
          lr.w_opnd = wait_of[r].opnd;
          lr.w_ss   = wait_of[r].ss;
          lr.w_sel  = wait_of[r].sel;
          lr.w_port = wait_of[r].port;
          root_of[u.pdst]  = lr;
          ready_of[u.pdst] = '1;  // not before its wakeup
        end
      end
      for (int unsigned p = 0; p < NumAp; p++) begin
        if (ld_wakeup_i[p].valid && !ld_wakeup_i[p].fp) begin
          root_of[ld_wakeup_i[p].pdst].wk = now;
          ready_of[ld_wakeup_i[p].pdst]   = now + 2;
        end
      end
      // F1: a taken conditional branch found (or not) a free fall-through entry
      if (f1_taken_br_i) nofree[f1_br_end_i] = !f1_rb_ok_i;
      // The restart of the followed loop leaving the front end and reaching rename
      if (lp_valid && lp_fe == 0 && fe_ready_i && fe_valid_i[0] &&
          fe_instr_i[0].pc == lp_target) begin
        lp_fe = now;
      end
      if (lp_valid && lp_fe != 0 && lp_ren == 0 && ren_ready_i && ren_valid_i[0] &&
          ren_uop_i[0].pc == lp_target) begin
        lp_ren = now;
      end
      if (br_resolve_i.valid && br_resolve_i.mispredict) res_cyc = now;
      if (flush_i.valid) begin
        lp_valid = 1'b0;
      end else if (br_update_i.valid && br_update_i.mispredict) begin
        automatic rob_slot_t b = rob_slot_t'(br_update_i.rob_idx);
        automatic elm_pkg::elm_pc_t b_end = br_update_i.pc + (br_update_i.is_rvc ? 0 : 2);
        if (lwin) begin
          if (br_update_i.cf != elm_pkg::CfBranch) c_other++;
          else if (br_update_i.taken) c_pnt_t++;
          else c_pt_nt++;
          if (rb_hit_i) begin
            if (br_update_i.taken) c_hit_tgt++;
            else c_hit_ft++;
            if (rb_hit_straddle_i) c_hit_straddle++;
          end else if (br_update_i.cf == elm_pkg::CfBranch) begin
            if (br_update_i.taken) c_miss_taken++;
            else if (rbv_of[b]) c_miss_entry++;
            else if (nofree.exists(b_end) && nofree[b_end]) c_miss_nofree++;
            else c_miss_noentry++;
          end
        end
        if (lwin && lp_valid && lp_ren != 0) begin
          automatic root_t r = br_root[b];
          automatic longint unsigned b_iss = iss_cyc[b];
          automatic longint unsigned tot = now - lp_redir;
          automatic int ks = lp_hit ? 1 : 0;
          n_start[ks]++;
          sum_start[ks] += tot;
          sum_start_ren[ks] += lp_ren - lp_redir;
          if (r.valid && r.ren >= lp_ren && r.wk >= r.iss && b_iss >= r.wk &&
              res_cyc >= b_iss && res_cyc < now) begin
            n_loop++;
            loop_add(LRedirToFe, lp_fe - lp_redir);
            loop_add(LFeToRen, lp_ren - lp_fe);
            loop_add(LRenToLdRen, r.ren - lp_ren);
            u_fe.segment(lp_ren, r.ren);
            loop_add(LLdRenToDis, r.dis - r.ren);
            loop_add(LLdDisToIss, r.iss - r.dis);
            loop_add(LLdIssToWk, r.wk - r.iss);
            loop_add(LWkToBrIss, b_iss - r.wk);
            loop_add(LBrIssToRes, res_cyc - b_iss);
            loop_add(LResToRedir, now - res_cyc);
            loop_add(LTotal, tot);
            lw_sum[0] += r.w_opnd;
            lw_sum[1] += r.w_ss;
            lw_sum[2] += r.w_sel;
            lw_sum[3] += r.w_port;
            bw_sum[0] += wait_of[b].opnd;
            bw_sum[1] += wait_of[b].sel;
            bw_sum[2] += wait_of[b].other;
            bw_sum[3] += (b_iss >= br_rdy[b]) ? b_iss - br_rdy[b] : 0;
          end else begin
            n_loop_noload++;
            sum_noload += tot;
          end
        end
        lp_valid  = 1'b1;
        lp_hit    = rb_hit_i;
        lp_target = br_update_i.target;
        lp_redir  = now;
        lp_fe     = 0;
        lp_ren    = 0;
      end
    end
  end

  final begin
    automatic string line;
    line = $sformatf("PERF mispredict_breakdown: n %0d", n_done);
    for (int k = 0; k < NumSum; k++) begin
      if (k == SLoadDep) begin
        line = {line, $sformatf(" %s %0d", Names[k], sum[k])};
      end else if (k == SLoadToIss) begin
        line = {
          line,
          $sformatf(
              " %s %0.2f",
              Names[k],
              (sum[SLoadDep] != 0) ? real'(sum[k]) / real'(sum[SLoadDep]) : 0.0
          )
        };
      end else begin
        line = {
          line,
          $sformatf(" %s %0.2f", Names[k], (n_done != 0) ? real'(sum[k]) / real'(n_done) : 0.0)
        };
      end
    end
    $display("%s", line);
    line = "PERF load_to_branch_issue_hist:";
    for (int k = 0; k < HistBins; k++) line = {line, $sformatf(" %0d:%0d", k, hist[k])};
    $display("%s", line);
    line = $sformatf(
        "PERF resume_buffer: mispredicts %0d hits %0d rate %0.3f",
        n_misp,
        n_rb_hit,
        (n_misp != 0) ? real'(n_rb_hit) / real'(n_misp) : 0.0
    );
    $display("%s fall_through_entries %0d target_entries %0d target_prefetches %0d idle_fetch %0d",
             line, n_rb_alloc, n_rb_nt_alloc, n_rb_pf, n_idle);
    $display("PERF restart_capture: target_fills %0d chased_packets %0d chased_restarts %0d",
             n_cap_fill, n_chase, n_chased_restart);
    line = $sformatf("PERF misp_loop: n %0d", n_loop);
    for (int k = 0; k < NumLoop; k++) begin
      line = {
        line,
        $sformatf(" %s %0.2f", LoopNames[k], (n_loop != 0) ? real'(lsum[k]) / real'(n_loop) : 0.0)
      };
    end
    $display("%s no_load_loops %0d no_load_total %0.2f", line, n_loop_noload,
             (n_loop_noload != 0) ? real'(sum_noload) / real'(n_loop_noload) : 0.0);
    for (int k = 0; k < NumLoop; k++) begin
      line = $sformatf("PERF misp_loop_hist %s:", LoopNames[k]);
      for (int b = 0; b < LoopBins; b++) line = {line, $sformatf(" %0d:%0d", b, lhist[k][b])};
      $display("%s", line);
    end
    begin
      automatic real w0 = avg(lw_sum[0], n_loop);
      automatic real w1 = avg(lw_sum[1], n_loop);
      automatic real w2 = avg(lw_sum[2], n_loop);
      automatic real w3 = avg(lw_sum[3], n_loop);
      $display("PERF misp_load_wait: n %0d operand %0.2f store_set %0.2f select %0.2f port %0.2f",
               n_loop, w0, w1, w2, w3);
      w0 = avg(bw_sum[0], n_loop);
      w1 = avg(bw_sum[1], n_loop);
      w2 = avg(bw_sum[2], n_loop);
      w3 = avg(bw_sum[3], n_loop);
      line = $sformatf("PERF misp_branch_wait: n %0d operand %0.2f select %0.2f", n_loop, w0, w1);
      $display("%s other %0.2f ready_to_issue %0.2f", line, w2, w3);
      w0 = avg(sum_start[0], n_start[0]);
      w1 = avg(sum_start_ren[0], n_start[0]);
      w2 = avg(sum_start[1], n_start[1]);
      w3 = avg(sum_start_ren[1], n_start[1]);
      line = $sformatf("PERF misp_loop_start: refetch n %0d total %0.2f redirect_to_rename %0.2f",
                       n_start[0], w0, w1);
      $display("%s hit n %0d total %0.2f redirect_to_rename %0.2f", line, n_start[1], w2, w3);
    end
    line = $sformatf("PERF misp_class: taken_to_not_taken %0d not_taken_to_taken %0d other %0d",
                     c_pt_nt, c_pnt_t, c_other);
    line = {
      line,
      $sformatf(" hit_fall_through %0d hit_target %0d hit_straddle %0d", c_hit_ft, c_hit_tgt,
                c_hit_straddle)
    };
    $display("%s miss_no_free_entry %0d miss_no_entry %0d miss_entry %0d miss_taken_no_target %0d",
             line, c_miss_nofree, c_miss_noentry, c_miss_entry, c_miss_taken);
  end
endmodule
