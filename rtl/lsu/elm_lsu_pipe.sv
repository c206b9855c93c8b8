// elm_lsu_pipe: one load/store address pipe, stages M0 to M3 and their registers.
// M0: address add (base + sign-extended imm) or an injected load-queue/store-queue entry
//     (read from the queue one cycle ahead, at inject_next_i, into a register), byte mask and
//     row-crossing check, D-cache index request (vidx = address[11:0]; oldest: an injected
//     load-queue head, for the bank arbitration) and the speculative wakeup of a load with an
//     integer or FP destination (ld_wakeup_o.fp gives the class).
// M1: DTLB lookup request (registered response in M2), store-queue search on bits [11:0]
//     for the youngest older overlapping store (elm_lsu_forward).
// M2: elm_lsu_m2: faults, physical tag to the D-cache with its response in the same cycle,
//     forwarding, merge, align; load outcome into the load queue, store address into the
//     store queue, ld_cancel_o for a woken load that will not write back in M3.
// M3: registered ld_wb_o (valid in M0 + 3), complete_o and the store ordering check.
// Triggers: M1 sends the access (not a second pass) to elm_lsu_trig and registers the answer;
//     a load or store address trigger firing in M2 is a breakpoint exception (tval = the
//     address) before translation: no DTLB lookup (M1), no tag, no queue wait, no bus access.
// Kill: br_i and flush_i (both from registers) drop the op at the M1, M2 and M3 registers and
// gate the M1 lookup and the M2 queue writes, tag and cancel. M0's D-cache request and wakeup
// and M3's outputs carry no kill of their own cycle (see the M0 and M3 sections).
module elm_lsu_pipe
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned NL = Cfg.LdqEntries,
    localparam int unsigned NS = Cfg.StqEntries,
    localparam int unsigned NP = Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Issue (M0), and injection from the load or store queue into M0 of the next cycle
    input  elm_mem_issue_t                         mem_issue_i,
    input  lsu_inject_t                            inject_next_i,
    // Queues
    input  lsu_lq_entry_t  [NL-1:0]                lq_entries_i,
    input  logic           [NL-1:0]                lq_valid_i,
    input  lsu_sq_entry_t  [NS-1:0]                sq_entries_i,
    input  logic           [NS-1:0]                sq_valid_i,
    input  logic           [NS-1:0]                sq_fwd_valid_i,  // forwarding sources
    input  elm_stq_idx_t                           sq_keep_i,       // oldest of them
    input  elm_stq_idx_t                           sq_head_i,
    input  lsu_sq_upd_t    [NP-1:0]                sq_bypass_i,
    input  lsu_sq_event_t                          std_evt_i,
    input  lsu_sq_event_t                          drain_evt_i,
    // DTLB port
    output elm_tlb_req_t                           tlb_req_o,
    input  elm_tlb_rsp_t                           tlb_rsp_i,
    output elm_rob_idx_t                           tlb_rob_idx_o,  // uop of the lookup
    output logic                                   tlb_slot_busy_o,  // M1 holds a lookup uop
    // D-cache load pipe and refill beats
    output elm_dc_ld_req_t                         dc_ld_req_o,
    output elm_dc_ld_tag_t                         dc_ld_tag_o,
    input  elm_dc_ld_rsp_t                         dc_ld_rsp_i,
    input  elm_dc_refill_t                         dc_refill_i,
    // Wakeup (M0), cancel (M2), write-back and completion (M3)
    output elm_wakeup_t                            ld_wakeup_o,
    output elm_wakeup_t                            ld_cancel_o,
    output elm_wb_t                                ld_wb_o,
    output elm_complete_t                          complete_o,
    // Results to the queues
    output lsu_lq_upd_t                            lq_upd_o,
    output lsu_sq_upd_t                            sq_upd_o,
    output lsu_sq_upd_t                            sq_byp_o,   // sq_upd_o for the M1 searches
    output lsu_st_chk_t                            st_chk_o,
    // Load and store address triggers (elm_lsu_trig): M1 access and its result, M2 fire
    output logic                                   trig_m1_valid_o,
    output logic           [XLEN-1:0]              trig_m1_vaddr_o,
    output logic           [1:0]                   trig_m1_size_o,   // log2 bytes
    output logic                                   trig_m1_load_o,
    output logic                                   trig_m1_store_o,
    input  elm_trig_res_t                          trig_m1_res_i,
    output logic                                   trig_evt_valid_o,
    output elm_rob_idx_t                           trig_evt_rob_idx_o,
    output elm_br_mask_t                           trig_evt_br_mask_o,
    output elm_trig_res_t                          trig_evt_res_o,
    // Branch resolution and commit flush (valid)
    input  lsu_br_t                                br_i,
    input  logic                                   flush_i
);

  localparam int unsigned LIdxW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned SIdxW = (NS > 1) ? $clog2(NS) : 1;

  // ---------------------------------------------------------------------------------------------
  // Injection register (the cycle before M0): the picked entry is read from its queue and
  // checked here, so that M0 selects between the issued uop and a register. The entry may
  // have been killed (and even reallocated) since its pick: it is injected only if it is
  // still valid and in the pipe, and not killed in this cycle.
  // ---------------------------------------------------------------------------------------------
  lsu_lq_entry_t inj_lq;
  lsu_sq_entry_t inj_sq;
  logic inj_ld;
  logic inj_st;
  logic [XLEN-1:0] inj_vaddr2_ld;
  logic [XLEN-1:0] inj_vaddr2_st;
  lsu_pipe_t inj_d;
  lsu_pipe_t inj_q;
  logic inj_valid_q;

  assign inj_lq = lq_entries_i[inject_next_i.idx[LIdxW-1:0]];
  assign inj_sq = sq_entries_i[inject_next_i.idx[SIdxW-1:0]];
  assign inj_ld = inject_next_i.valid && !inject_next_i.is_store &&
      lq_valid_i[inject_next_i.idx[LIdxW-1:0]] &&
      ((inj_lq.state == LqInPipe) || (inj_lq.state == LqWbPipe)) &&
      !flush_i && !lsu_killed(inj_lq.br_mask, br_i);
  assign inj_st = inject_next_i.valid && inject_next_i.is_store &&
      sq_valid_i[inject_next_i.idx[SIdxW-1:0]] && inj_sq.in_pipe &&
      !flush_i && !lsu_killed(inj_sq.br_mask, br_i);
  // Second-row address of an injected crossing access.
  assign inj_vaddr2_ld = lsu_next_row(inj_lq.vaddr[XLEN-1:RowOffW]);
  assign inj_vaddr2_st = lsu_next_row(inj_sq.vaddr[XLEN-1:RowOffW]);

  always_comb begin
    inj_d = '0;
    if (inj_ld) begin
      inj_d.valid = 1'b1;
      inj_d.kind = (inj_lq.state == LqWbPipe) ? PkResult : inj_lq.amo ? PkAmo : PkLoad;
      inj_d.amo_op = inj_lq.amo_op;
      inj_d.rob_idx = inj_lq.rob_idx;
      inj_d.br_mask = lsu_mask_clear(inj_lq.br_mask, br_i);
      inj_d.ldq_idx = inj_lq.ldq_idx;
      inj_d.stq_idx = inj_lq.stq_idx;
      inj_d.size = inj_lq.size;
      inj_d.is_unsigned = inj_lq.is_unsigned;
      inj_d.rd_type = inj_lq.rd_type;
      inj_d.pdst = inj_lq.pdst;
      inj_d.vaddr = inj_lq.vaddr;
      inj_d.second = inj_lq.second;
      inj_d.avaddr = inj_lq.second ? inj_vaddr2_ld : inj_lq.vaddr;
      inj_d.data = inj_lq.data;
      inj_d.exc_valid = inj_lq.exc_valid;
      inj_d.exc_cause = inj_lq.exc_cause;
    end else begin
      inj_d.valid = 1'b1;
      inj_d.kind = PkStore;
      inj_d.rob_idx = inj_sq.rob_idx;
      inj_d.br_mask = lsu_mask_clear(inj_sq.br_mask, br_i);
      inj_d.stq_idx = {1'b0, inject_next_i.idx[StqIdxW-1:0]};
      inj_d.size = inj_sq.size;
      inj_d.vaddr = inj_sq.vaddr;
      inj_d.second = inj_sq.second;
      inj_d.avaddr = inj_sq.second ? inj_vaddr2_st : inj_sq.vaddr;
      inj_d.paddr_hi1 = inj_sq.paddr_hi;
    end
  end

  // Oldest load: the injected entry is the load-queue head when no live entry precedes it in
  // program order. The position before it is free, or holds the entry before it (same wrap
  // bit, or the other wrap bit across position 0), or, in a full queue at the head, the
  // youngest load (the other case). Read in the injection cycle, so M0 sends a register.
  logic [LIdxW-1:0] inj_pos;
  logic [LIdxW-1:0] inj_prev;
  logic inj_prev_wrap;
  logic inj_pos_wrap;
  logic inj_prev_older;
  logic inj_oldest_q;

  assign inj_pos = inject_next_i.idx[LIdxW-1:0];
  assign inj_prev = (inj_pos == '0) ? LIdxW'(NL - 1) : (inj_pos - LIdxW'(1));
  assign inj_prev_wrap = lq_entries_i[inj_prev].ldq_idx[LdqIdxW];
  assign inj_pos_wrap = inj_lq.ldq_idx[LdqIdxW];
  assign inj_prev_older = lq_valid_i[inj_prev] &&
      ((inj_pos == '0) ? (inj_prev_wrap != inj_pos_wrap) : (inj_prev_wrap == inj_pos_wrap));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_valid_q <= 1'b0;
    end else begin
      inj_valid_q <= inj_ld || inj_st;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inj_ld || inj_st) begin
      inj_q <= inj_d;
      inj_oldest_q <= inj_ld && !inj_prev_older;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // M0
  // ---------------------------------------------------------------------------------------------
  logic [XLEN-1:0] agen;
  lsu_pipe_t m0;
  logic [2*RowBytes-1:0] m0_mask_wide;
  logic m0_live;
  logic m0_wake;

  assign agen = mem_issue_i.base + {{(XLEN - 32) {mem_issue_i.uop.imm[31]}}, mem_issue_i.uop.imm};

  // The injection register or the issued uop: the slot of an injection is reserved
  // (mem_block_o), so the two are never valid together and the registered inj_valid_q
  // selects; the issue valid only sets m0.valid (it is not on the select of the fields).
  always_comb begin
    m0 = '0;
    if (inj_valid_q) begin
      m0 = inj_q;
    end else begin
      m0.valid = mem_issue_i.valid;
      m0.kind = (mem_issue_i.uop.fu == FuSt) ? PkStore :
          (mem_issue_i.uop.fu == FuAmo) ? PkAmo : PkLoad;
      m0.amo_op = mem_issue_i.uop.op;
      m0.rob_idx = mem_issue_i.uop.rob_idx;
      m0.br_mask = mem_issue_i.uop.br_mask;
      m0.ldq_idx = mem_issue_i.uop.ldq_idx;
      m0.stq_idx = mem_issue_i.uop.stq_idx;
      m0.size = mem_issue_i.uop.mem_size;
      m0.is_unsigned = mem_issue_i.uop.mem_unsigned;
      m0.rd_type = mem_issue_i.uop.rd_type;
      m0.pdst = mem_issue_i.uop.pdst;
      m0.vaddr = agen;
      m0.avaddr = agen;
      m0.pc_valid = 1'b1;
      m0.pc_lo = mem_issue_i.uop.pc[LdPcW:1];
    end
    m0_mask_wide = lsu_mask_wide(m0.vaddr[RowOffW-1:0], m0.size);
    m0.mask = m0_mask_wide[RowBytes-1:0];
    m0.mask2 = m0_mask_wide[2*RowBytes-1:RowBytes];
    // A misaligned LR/SC/AMO raises the misaligned exception: never split.
    m0.split = (m0.mask2 != '0) && (m0.kind != PkResult) && (m0.kind != PkAmo);
  end

  // The D-cache request and the wakeup depend on registers and the uop's fields only, not on
  // the address add, the base bypass or the kill of this cycle, which would put them in front
  // of the D-cache's bank arbitration and data-array address, and of the issue unit's wakeup,
  // cancel and dispatch logic, in the same cycle:
  // - The first pass of a crossing load wakes too; it does not write back (the second pass
  //   does), so M2 cancels its wakeup as for a miss.
  // - A load killed by the branch resolution or the flush of this cycle still reads the
  //   D-cache; the kill drops it at the M1 register, so its M2 sends no tag (dc_ld_tag_o
  //   valid low) and the D-cache drops the access there: no MSHR, no queue write, no
  //   cancel. It wakes only uops younger than the killing branch (or all uops, on a flush),
  //   which the same resolution kills in every queue and stage, and its register is free
  //   until rename allocates it again, after the front end has been redirected (no dispatch
  //   in the two cycles after a kill, the window of the issue unit's recent load wakeups).
  assign m0_live = m0.valid && !flush_i && !lsu_killed(m0.br_mask, br_i);
  assign m0_wake = m0.valid && ((m0.rd_type == RtInt) || (m0.rd_type == RtFp)) &&
      ((m0.kind == PkLoad) || ((m0.kind == PkResult) && !m0.exc_valid));

  assign dc_ld_req_o.valid = m0.valid && (m0.kind == PkLoad);
  assign dc_ld_req_o.vidx = m0.avaddr[PageOffW-1:0];
  assign dc_ld_req_o.oldest = inj_valid_q && inj_oldest_q;
  assign ld_wakeup_o.valid = m0_wake;
  assign ld_wakeup_o.pdst = m0.pdst;
  assign ld_wakeup_o.fp = (m0.rd_type == RtFp);

  // ---------------------------------------------------------------------------------------------
  // M1
  // ---------------------------------------------------------------------------------------------
  lsu_pipe_t m1_q;
  lsu_pipe_t m1_d;
  logic m1_valid_q;
  logic m1_live;
  lsu_fwd_t m1_fwd;

  always_comb begin
    m1_d = m0;
    m1_d.br_mask = lsu_mask_clear(m0.br_mask, br_i);
    m1_d.woke = m0_wake;  // the M1 valid takes the kill
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= m0_live;
    end
  end

  // The stage's data registers load with the valid of the stage before, not with its kill
  // (the kill only reaches the valid register).
  always_ff @(posedge clk_i) begin
    if (m0.valid) begin
      m1_q <= m1_d;
    end
  end

  assign m1_live = m1_valid_q && !flush_i && !lsu_killed(m1_q.br_mask, br_i);

  // Address triggers look at the access once: not at the second pass of a crossing access,
  // nor at a load-queue result write-back. LR looks for load triggers, SC for store triggers,
  // the other AMOs for both.
  assign trig_m1_valid_o = m1_valid_q && (m1_q.kind != PkResult) && !m1_q.second;
  assign trig_m1_vaddr_o = m1_q.vaddr;
  assign trig_m1_size_o  = m1_q.size;
  assign trig_m1_load_o  = (m1_q.kind == PkLoad) ||
      ((m1_q.kind == PkAmo) && (m1_q.amo_op != F5Sc));
  assign trig_m1_store_o = (m1_q.kind == PkStore) ||
      ((m1_q.kind == PkAmo) && (m1_q.amo_op != F5Lr));

  // A triggered access is not translated (no DTLB refill or walk for it).
  assign tlb_req_o.valid = m1_live && (m1_q.kind != PkResult) && !trig_m1_res_i.fire;
  assign tlb_req_o.vaddr = m1_q.avaddr;
  // SC and AMOs need write permission (their faults are store/AMO faults), LR read.
  assign tlb_req_o.access = ((m1_q.kind == PkStore) ||
                             ((m1_q.kind == PkAmo) && (m1_q.amo_op != F5Lr))) ? AccStore
                                                                             : AccLoad;
  assign tlb_rob_idx_o = m1_q.rob_idx;
  // From registers only (no kill): the idle slot another lookup may take
  assign tlb_slot_busy_o = m1_valid_q && (m1_q.kind != PkResult);

  elm_lsu_forward #(
      .Cfg(Cfg)
  ) u_forward (
      .entries_i   (sq_entries_i),
      .valid_i     (sq_fwd_valid_i),
      .head_i      (sq_keep_i),
      .bypass_i    (sq_bypass_i),
      .ld_stq_idx_i(m1_q.stq_idx),
      .ld_row_i    (m1_q.avaddr[PageOffW-1:RowOffW]),
      .ld_mask_i   (m1_q.second ? m1_q.mask2 : m1_q.mask),
      .fwd_o       (m1_fwd)
  );

  // ---------------------------------------------------------------------------------------------
  // M2
  // ---------------------------------------------------------------------------------------------
  lsu_pipe_t m2_q;
  lsu_pipe_t m2_d;
  lsu_fwd_t m2_fwd_q;
  elm_trig_res_t m2_trig_q;
  logic m2_valid_q;
  logic m2_live;

  always_comb begin
    m2_d = m1_q;
    m2_d.br_mask = lsu_mask_clear(m1_q.br_mask, br_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m1_valid_q) begin
      m2_q <= m2_d;
      m2_fwd_q <= (m1_q.kind == PkLoad) ? m1_fwd : '0;
      m2_trig_q <= trig_m1_res_i;
    end
  end

  assign m2_live = m2_valid_q && !flush_i && !lsu_killed(m2_q.br_mask, br_i);

  assign trig_evt_valid_o = m2_live && m2_trig_q.fire;
  assign trig_evt_rob_idx_o = m2_q.rob_idx;
  assign trig_evt_br_mask_o = lsu_mask_clear(m2_q.br_mask, br_i);
  assign trig_evt_res_o = m2_trig_q;

  elm_wb_t m2_wb;
  elm_complete_t m2_cmpl;
  lsu_st_chk_t m2_chk;

  elm_lsu_m2 #(
      .Cfg(Cfg)
  ) u_m2 (
      .m2_i        (m2_q),
      .live_i      (m2_live),
      .fwd_i       (m2_fwd_q),
      .trig_fire_i (m2_trig_q.fire),
      .lq_entries_i(lq_entries_i),
      .sq_entries_i(sq_entries_i),
      .sq_valid_i  (sq_valid_i),
      .sq_fwd_valid_i(sq_fwd_valid_i),
      .sq_head_i   (sq_head_i),
      .sq_bypass_i (sq_bypass_i),
      .std_evt_i   (std_evt_i),
      .drain_evt_i (drain_evt_i),
      .tlb_rsp_i   (tlb_rsp_i),
      .dc_ld_tag_o (dc_ld_tag_o),
      .dc_ld_rsp_i (dc_ld_rsp_i),
      .dc_refill_i (dc_refill_i),
      .ld_cancel_o (ld_cancel_o),
      .lq_upd_o    (lq_upd_o),
      .sq_upd_o    (sq_upd_o),
      .wb_o        (m2_wb),
      .cmpl_o      (m2_cmpl),
      .chk_o       (m2_chk)
  );

  // The store address of M2 is bypassed to the M1 forwarding searches of all pipes with the
  // stage's valid, not its live valid: a store killed in this cycle is seen only by loads
  // younger than itself, which the same resolution kills, and the kill does not reach the
  // searches and their registers.
  always_comb begin
    sq_byp_o = sq_upd_o;
    sq_byp_o.valid = m2_valid_q && (m2_q.kind == PkStore);
  end

  // ---------------------------------------------------------------------------------------------
  // M3. The valids are registered with the kill of the M2 cycle and carry no kill of their
  // own cycle, so that neither the branch resolution nor the flush reaches the receivers'
  // logic through them:
  // - ld_wb_o of a load killed in its M3 cycle writes its destination, which the kill frees
  //   (rename allocates it again only after the front end has been redirected, and every
  //   uop that reads it is killed by the same resolution); a bypass that takes it feeds only
  //   killed uops.
  // - complete_o of such a load reaches the ROB, which accepts a completion only for an
  //   allocated entry that the mispredict of the cycle does not kill, and none in a flush
  //   cycle (ROB chapter, Completion).
  // - st_chk_o of a store killed in its M3 cycle marks only loads younger than the store,
  //   which the same resolution kills.
  // ---------------------------------------------------------------------------------------------
  elm_wb_t wb_q;
  elm_complete_t cmpl_q;
  lsu_st_chk_t chk_q;
  logic wb_valid_q;
  logic cmpl_valid_q;
  logic chk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      cmpl_valid_q <= 1'b0;
      chk_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= m2_wb.valid;
      cmpl_valid_q <= m2_cmpl.valid;
      chk_valid_q <= m2_chk.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2_valid_q) begin
      wb_q <= m2_wb;
      cmpl_q <= m2_cmpl;
      chk_q <= m2_chk;
    end
  end

  always_comb begin
    ld_wb_o = wb_q;
    ld_wb_o.valid = wb_valid_q;
    complete_o = cmpl_q;
    complete_o.valid = cmpl_valid_q;
    st_chk_o = chk_q;
    st_chk_o.valid = chk_valid_q;
  end

  // Fields of the entries and stage registers that this pipe does not read.
  logic unused_fields;

  assign unused_fields = ^{inj_lq, inj_sq, m1_q.valid, m2_q.valid, wb_q.valid, cmpl_q.valid,
                           chk_q.valid, sq_valid_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_issue_or_inject :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mem_issue_i.valid && inj_valid_q))
  else $error("elm_lsu_pipe: issue into a slot reserved for the load or store queue");

  a_issue_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_issue_i.valid |-> ((mem_issue_i.uop.fu == FuLd) || (mem_issue_i.uop.fu == FuSt) ||
                             (mem_issue_i.uop.fu == FuAmo)))
  else $error("elm_lsu_pipe: address pipe issue of a uop that is no load, store or AMO");

  // Forwarding only from a store older than the load.
  a_fwd_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lq_upd_o.valid && (m2_q.kind == PkLoad) && lq_upd_o.fwd) |->
      ((sq_keep_i[StqIdxW] == m2_q.stq_idx[StqIdxW]) ?
       ((m2_fwd_q.idx >= sq_keep_i[StqIdxW-1:0]) && (m2_fwd_q.idx < m2_q.stq_idx[StqIdxW-1:0])) :
       ((m2_fwd_q.idx >= sq_keep_i[StqIdxW-1:0]) || (m2_fwd_q.idx < m2_q.stq_idx[StqIdxW-1:0]))))
  else $error("elm_lsu_pipe: forwarding from a store that is not older than the load");

  a_tlb_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m2_live && (m2_q.kind != PkResult) && !m2_trig_q.fire) |-> tlb_rsp_i.valid)
  else $error("elm_lsu_pipe: no DTLB response for the request of the previous cycle");

  // A fired trigger belongs to the first pass of a load, store or AMO.
  a_trig_first_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m2_live && m2_trig_q.fire) |-> ((m2_q.kind != PkResult) && !m2_q.second))
  else $error("elm_lsu_pipe: address trigger on a second pass or a result write-back");

  // A squashed M0 access sends no tag: the D-cache drops it in its M2.
  a_no_tag_unless_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_ld_tag_o.valid |-> m2_live)
  else $error("elm_lsu_pipe: D-cache tag of an op that is not live in M2");
`endif

endmodule
