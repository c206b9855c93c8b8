// elm_lsu_pipe: one load/store address pipe.
// M0: address add (base + sign-extended imm) or an injected load-queue/store-queue entry
//     (read from the queue one cycle ahead, at inject_next_i, into a register), byte mask and
//     row-crossing check, D-cache index request (vidx = address[11:0]) and the speculative
//     wakeup of a load with an integer or FP destination (ld_wakeup_o.fp gives the class).
// M1: DTLB lookup request (registered response in M2), store-queue search on bits [11:0]
//     for the youngest older overlapping store (elm_lsu_forward).
// M2: DTLB response and fault checks, physical tag to the D-cache (dc_ld_tag_o) with its
//     response in the same cycle, full physical compare of the forwarding store, byte merge
//     of store and cache row, align and extend; the result is written into the load queue
//     (data taken, miss, replay, forwarding stall, device, fault) and ld_cancel_o withdraws
//     the wakeup of a load that will not write back in M3. A store writes its translated
//     address into the store queue (and bypasses it to the M1 searches of all pipes).
// M3: registered ld_wb_o (valid in M0 + 3) and complete_o; store ordering check to the
//     load queue.
// Triggers: M1 sends the access (not a second pass) to elm_lsu_trig and registers the answer;
//     a load or store address trigger firing in M2 is a breakpoint exception (tval = the
//     address) before translation: no DTLB lookup (M1), no tag, no queue wait, no bus access.
// Kill: br_i and flush_i kill the op in every stage, outputs included; the M0 wakeup is not
// killed (M0 gives the reason).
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

  // The wakeup depends on registers and the uop's fields only, not on the address add, the
  // base bypass or the kill of this cycle, which would put them in front of the issue unit's
  // wakeup, cancel and dispatch logic in the same cycle:
  // - The first pass of a crossing load wakes too; it does not write back (the second pass
  //   does), so M2 cancels its wakeup as for a miss.
  // - A load killed by the branch resolution or the flush of this cycle wakes only uops
  //   younger than the killing branch (or all uops, on a flush), which the same resolution
  //   kills in every queue and stage, and its register is free until rename allocates it
  //   again, after the front end has been redirected (no dispatch in the two cycles after a
  //   kill, the window of the issue unit's recent load wakeups). The access itself (D-cache
  //   request, M1) is killed here.
  assign m0_live = m0.valid && !flush_i && !lsu_killed(m0.br_mask, br_i);
  assign m0_wake = m0.valid && ((m0.rd_type == RtInt) || (m0.rd_type == RtFp)) &&
      ((m0.kind == PkLoad) || ((m0.kind == PkResult) && !m0.exc_valid));

  assign dc_ld_req_o.valid = m0_live && (m0.kind == PkLoad);
  assign dc_ld_req_o.vidx = m0.avaddr[PageOffW-1:0];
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
    m1_d.woke = m0_wake;  // only a live M0 op enters M1
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= m0_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m0_live) begin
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
      .valid_i     (sq_valid_i),
      .head_i      (sq_head_i),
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
    if (m1_live) begin
      m2_q <= m2_d;
      m2_fwd_q <= (m1_q.kind == PkLoad) ? m1_fwd : '0;
      m2_trig_q <= trig_m1_res_i;
    end
  end

  assign m2_live = m2_valid_q && !flush_i && !lsu_killed(m2_q.br_mask, br_i);

  // Translation and faults
  logic [PaddrHiW-1:0] paddr_hi;
  logic tlb_ok;
  logic fault;
  exc_cause_e fault_cause;
  logic unaligned;
  logic is_ld;
  logic is_st;
  logic is_amo;
  logic st_like;
  lsu_mask_t amask;
  logic first_cross;
  logic st_page2;

  assign paddr_hi = tlb_rsp_i.paddr[PaddrW-1:PageOffW];
  assign tlb_ok = tlb_rsp_i.valid && tlb_rsp_i.hit;
  assign unaligned = lsu_unaligned(m2_q.vaddr[2:0], m2_q.size) || m2_q.split;
  assign is_ld = m2_q.kind == PkLoad;
  assign is_st = m2_q.kind == PkStore;
  assign is_amo = m2_q.kind == PkAmo;
  assign st_like = is_st || (is_amo && (m2_q.amo_op != F5Lr));
  // Bytes of this pass in its row; the first pass of a crossing load keeps its bytes and
  // asks for the second pass instead of writing back.
  assign amask = m2_q.second ? m2_q.mask2 : m2_q.mask;
  assign first_cross = m2_q.split && !m2_q.second;

  // LR takes load causes, SC and AMOs store/AMO causes. A misaligned LR/SC/AMO raises the
  // misaligned exception before translation; one to a region without AMO support (device
  // regions included) an access fault.
  // An address trigger comes before every other exception of the access.
  logic trig_fire;

  assign trig_fire = m2_trig_q.fire;
  assign trig_evt_valid_o = m2_live && trig_fire;
  assign trig_evt_rob_idx_o = m2_q.rob_idx;
  assign trig_evt_br_mask_o = lsu_mask_clear(m2_q.br_mask, br_i);
  assign trig_evt_res_o = m2_trig_q;

  always_comb begin
    fault = 1'b0;
    fault_cause = st_like ? ExcStoreAccess : ExcLoadAccess;
    if (trig_fire) begin
      fault = 1'b1;
      fault_cause = ExcBreakpoint;
    end else if (is_amo && unaligned) begin
      fault = 1'b1;
      fault_cause = st_like ? ExcStoreMisaligned : ExcLoadMisaligned;
    end else if (tlb_ok && tlb_rsp_i.page_fault) begin
      fault = 1'b1;
      fault_cause = st_like ? ExcStorePage : ExcLoadPage;
    end else if (tlb_ok && (tlb_rsp_i.access_fault || !tlb_rsp_i.pma.hit ||
                            (is_st ? !tlb_rsp_i.pma.write : !tlb_rsp_i.pma.read) ||
                            (tlb_rsp_i.pma.device && unaligned) ||
                            (is_amo && (!tlb_rsp_i.pma.amo || tlb_rsp_i.pma.device ||
                                        !tlb_rsp_i.pma.write)))) begin
      // Misaligned device accesses raise an access fault.
      fault = 1'b1;
    end
  end

  // A store that crosses into the next page translates the second page in a second pass; a
  // store crossing a row or a line inside its page has both rows in the same page.
  assign st_page2 = is_st && first_cross && (m2_q.vaddr[PageOffW-1:RowOffW] == '1) && tlb_ok &&
      !fault;

  // Forwarding: confirm the youngest older store found in M1 with the full address.
  lsu_sq_entry_t fst;
  logic s_live;
  logic s_full;
  logic [PaddrHiW-1:0] s_page;
  lsu_mask_t fwd_mask;
  lsu_row_t fwd_row;
  lsu_row_t merged;
  logic need_cache;
  logic stall_data;
  logic stall_drain;
  logic [StqIdxW-1:0] s_pos;

  assign s_pos = m2_fwd_q.idx;
  assign fst = sq_entries_i[s_pos[SIdxW-1:0]];
  assign s_live = m2_fwd_q.valid && sq_valid_i[s_pos[SIdxW-1:0]] && fst.addr_valid &&
      !fst.device && !fst.exc_valid;
  assign s_page = m2_fwd_q.half2 ? fst.paddr_hi2 : fst.paddr_hi;
  assign s_full = s_live && (s_page == paddr_hi);
  assign stall_data = s_full && !fst.data_valid;
  assign stall_drain = (s_live && !s_full && m2_fwd_q.others_any) ||
      (s_full && m2_fwd_q.others_only);

  always_comb begin
    if (m2_q.kind == PkResult) begin
      fwd_mask = '1;
      fwd_row = {m2_q.data, m2_q.data};
    end else begin
      fwd_mask = s_full ? ((m2_fwd_q.half2 ? fst.mask2 : fst.mask) & amask) : '0;
      fwd_row = lsu_row_place2(fst.data, fst.vaddr[RowOffW-1:0], m2_fwd_q.half2);
    end
    for (int unsigned b = 0; b < RowBytes; b++) begin
      merged[8*b+:8] = fwd_mask[b] ? fwd_row[8*b+:8] : dc_ld_rsp_i.data[8*b+:8];
    end
    need_cache = (amask & ~fwd_mask) != '0;
  end

  // Loaded bytes, byte 0 first. The second pass of a crossing load appends the bytes of the
  // second row to the 16 - offset bytes the first pass kept.
  logic [XLEN-1:0] row_bytes;
  logic [XLEN-1:0] ld_raw;
  logic [2:0] kept;
  logic [XLEN-1:0] kept_mask;

  assign kept = 3'(RowOffW'(0) - m2_q.vaddr[RowOffW-1:0]);
  assign kept_mask = ~({XLEN{1'b1}} << {kept, 3'b000});
  assign row_bytes = XLEN'(merged >> {m2_q.vaddr[RowOffW-1:0], 3'b000});

  always_comb begin
    if (m2_q.second) begin
      ld_raw = (m2_q.data & kept_mask) | (merged[XLEN-1:0] << {kept, 3'b000});
    end else begin
      ld_raw = row_bytes;
    end
  end

  // Store-set wait: the load's predicted store is older than the load and has no address.
  lsu_lq_entry_t lq_ent;
  lsu_sq_entry_t pst;
  logic pred_wait;
  logic pred_now;

  assign lq_ent = lq_entries_i[m2_q.ldq_idx[LIdxW-1:0]];
  assign pst = sq_entries_i[lq_ent.pred_stq[SIdxW-1:0]];

  always_comb begin
    logic older;
    older = (sq_head_i[StqIdxW] == m2_q.stq_idx[StqIdxW]) ?
        ((lq_ent.pred_stq[StqIdxW-1:0] >= sq_head_i[StqIdxW-1:0]) &&
         (lq_ent.pred_stq[StqIdxW-1:0] < m2_q.stq_idx[StqIdxW-1:0])) :
        ((lq_ent.pred_stq[StqIdxW-1:0] >= sq_head_i[StqIdxW-1:0]) ||
         (lq_ent.pred_stq[StqIdxW-1:0] < m2_q.stq_idx[StqIdxW-1:0]));
    pred_now = 1'b0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (sq_bypass_i[p].valid && !sq_bypass_i[p].tlb_miss && !sq_bypass_i[p].page2 &&
          (sq_bypass_i[p].idx == lq_ent.pred_stq[StqIdxW-1:0])) begin
        pred_now = 1'b1;
      end
    end
    pred_wait = is_ld && lq_ent.pred && older && sq_valid_i[lq_ent.pred_stq[SIdxW-1:0]] &&
        !pst.addr_valid && !pst.amo;
  end

  // Load outcome
  lsu_lq_upd_t lq_upd;
  logic wb_now;
  logic cmpl_now;
  logic cmpl_exc;
  exc_cause_e cmpl_cause;
  logic refill_now;
  logic tag_valid;
  logic taken;

  assign tag_valid = m2_live && is_ld && tlb_ok && !fault && !tlb_rsp_i.pma.device;
  assign refill_now = dc_refill_i.valid && (dc_refill_i.mshr_id == dc_ld_rsp_i.mshr_id) &&
      (dc_refill_i.beat == m2_q.avaddr[LineOffW-1:RowOffW]);

  always_comb begin
    lq_upd = '0;
    lq_upd.valid = m2_live && !is_st;
    lq_upd.idx = m2_q.ldq_idx[LdqIdxW-1:0];
    lq_upd.vaddr = m2_q.vaddr;
    lq_upd.row = m2_q.avaddr[PageOffW-1:RowOffW];
    lq_upd.paddr_hi = paddr_hi;
    lq_upd.mask = m2_q.mask;
    lq_upd.mask2 = m2_q.mask2;
    lq_upd.split = m2_q.split;
    lq_upd.pass2 = m2_q.second;
    lq_upd.second = m2_q.second;
    lq_upd.state = LqReplay;
    lq_upd.mshr_id = dc_ld_rsp_i.mshr_id;
    lq_upd.fwd = fwd_mask != '0;
    lq_upd.data = m2_q.data;
    lq_upd.exc_cause = fault_cause;
    taken = 1'b0;
    wb_now = 1'b0;
    cmpl_now = 1'b0;
    cmpl_exc = 1'b0;
    cmpl_cause = fault_cause;
    if (m2_q.kind == PkResult) begin
      lq_upd.state_only = 1'b1;
      lq_upd.state = LqDone;
      wb_now = !m2_q.exc_valid;
      cmpl_now = 1'b1;
      cmpl_exc = m2_q.exc_valid;
      cmpl_cause = m2_q.exc_cause;
    end else if (fault) begin
      lq_upd.state = LqDone;
      lq_upd.exc_valid = 1'b1;
      cmpl_now = 1'b1;
      cmpl_exc = 1'b1;
    end else if (!tlb_ok) begin
      lq_upd.state = LqReplay;  // DTLB miss: the DTLB refills, try again
    end else if (is_amo) begin
      lq_upd.state = LqAmoWait;  // performed at the ROB head by elm_lsu_amo
      lq_upd.addr_known = 1'b1;
    end else if (tlb_rsp_i.pma.device) begin
      lq_upd.state = LqDevWait;
      lq_upd.addr_known = 1'b1;
    end else begin
      lq_upd.addr_known = 1'b1;
      if (pred_wait) begin
        // Predicted dependent on an older store without address: wait for that address
        // (replay at once when it is written in this cycle: M1 did not see it).
        lq_upd.state = pred_now ? LqReplay : LqWaitAddr;
        lq_upd.wait_stq = lq_ent.pred_stq;
      end else if (stall_data) begin
        lq_upd.state = (std_evt_i.valid && (std_evt_i.idx == s_pos)) ? LqReplay : LqWaitData;
        lq_upd.wait_stq = {1'b0, s_pos};
      end else if (stall_drain) begin
        lq_upd.state = (drain_evt_i.valid && (drain_evt_i.idx == s_pos)) ? LqReplay
                                                                         : LqWaitDrain;
        lq_upd.wait_stq = {1'b0, s_pos};
      end else if (!need_cache) begin
        taken = 1'b1;
      end else if (dc_ld_rsp_i.nack) begin
        lq_upd.state = LqReplay;
      end else if (dc_ld_rsp_i.hit && dc_ld_rsp_i.ecc_double) begin
        // Uncorrectable data error in a dirty line: precise hardware-error exception.
        lq_upd.state = LqDone;
        lq_upd.exc_valid = 1'b1;
        lq_upd.exc_cause = ExcHwError;
        cmpl_now = 1'b1;
        cmpl_exc = 1'b1;
        cmpl_cause = ExcHwError;
      end else if (dc_ld_rsp_i.hit) begin
        // A corrected single error completes with the corrected row; the D-cache scrubs the
        // row in the background (a replay would never end on a stuck-at bit).
        taken = 1'b1;
      end else if (dc_ld_rsp_i.miss_ok) begin
        lq_upd.exec = 1'b1;
        lq_upd.state = LqMissWait;
        // The refill beat of this bank may come in this very cycle.
        if (refill_now) begin
          if (dc_refill_i.err) begin
            lq_upd.state = LqResult;
            lq_upd.exc_valid = 1'b1;
            lq_upd.exc_cause = ExcLoadAccess;
          end else if ((fwd_mask == '0) && !m2_q.split && !lsu_dw_cross(
                  m2_q.vaddr[2:0], m2_q.size
              )) begin
            lq_upd.state = LqResult;
            lq_upd.data = m2_q.vaddr[3] ? dc_refill_i.data[127:64] : dc_refill_i.data[63:0];
          end else begin
            lq_upd.state = LqReplay;
            lq_upd.exec = 1'b0;
          end
        end
      end
    end
    if (taken) begin
      lq_upd.exec = 1'b1;
      if (first_cross) begin
        // First row done: keep its bytes, replay for the second row.
        lq_upd.state = LqReplay;
        lq_upd.second = 1'b1;
        lq_upd.data = row_bytes;
      end else begin
        lq_upd.state = LqDone;
        wb_now = 1'b1;
        cmpl_now = 1'b1;
      end
    end
  end

  logic lq_refetch;

  assign lq_refetch = lq_ent.refetch;
  always_comb begin
    lq_upd_o = lq_upd;
    lq_upd_o.refetch_sent = cmpl_now && lq_refetch;
  end

  assign dc_ld_tag_o.valid = tag_valid;
  assign dc_ld_tag_o.paddr = {paddr_hi, m2_q.avaddr[PageOffW-1:0]};
  assign dc_ld_tag_o.cacheable = tlb_rsp_i.pma.cacheable;
  assign dc_ld_tag_o.ldq_idx = m2_q.ldq_idx;
  assign dc_ld_tag_o.pc_valid = m2_q.pc_valid;
  assign dc_ld_tag_o.pc = m2_q.pc_lo;

  assign ld_cancel_o.valid = m2_live && m2_q.woke && !wb_now;
  assign ld_cancel_o.pdst = m2_q.pdst;
  assign ld_cancel_o.fp = (m2_q.rd_type == RtFp);

  // Store outcome. The second pass of a page-crossing store writes the second page only.
  always_comb begin
    sq_upd_o = '0;
    sq_upd_o.valid = m2_live && is_st;
    sq_upd_o.idx = m2_q.stq_idx[StqIdxW-1:0];
    sq_upd_o.rob_idx = m2_q.rob_idx;
    sq_upd_o.tlb_miss = !tlb_ok && !trig_fire;
    sq_upd_o.pass2 = m2_q.second;
    sq_upd_o.page2 = st_page2;
    sq_upd_o.vaddr = m2_q.vaddr;
    sq_upd_o.paddr_hi = paddr_hi;
    sq_upd_o.mask = m2_q.mask;
    sq_upd_o.mask2 = m2_q.mask2;
    sq_upd_o.split = m2_q.split;
    sq_upd_o.paddr_hi2 = paddr_hi;
    sq_upd_o.device = tlb_rsp_i.pma.device && !trig_fire;
    sq_upd_o.exc_valid = fault;
    sq_upd_o.exc_cause = fault_cause;
  end

  // ---------------------------------------------------------------------------------------------
  // M3
  // ---------------------------------------------------------------------------------------------
  elm_wb_t wb_q;
  elm_complete_t cmpl_q;
  elm_br_mask_t m3_mask_q;
  lsu_st_chk_t chk_q;
  logic wb_valid_q;
  logic cmpl_valid_q;
  logic chk_valid_q;
  logic m3_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      cmpl_valid_q <= 1'b0;
      chk_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= m2_live && wb_now && (m2_q.rd_type != RtNone);
      // A store completes through the store queue (the unit's port), never from the pipe.
      cmpl_valid_q <= m2_live && !is_st && cmpl_now;
      // The first pass of a page-crossing store checks nothing: its address is complete, and
      // visible to the forwarding search, only after the second pass.
      chk_valid_q <= sq_upd_o.valid && !sq_upd_o.tlb_miss && !fault && !tlb_rsp_i.pma.device &&
          !st_page2;
    end
  end

  // A fault of a pass reports that pass's address: the access's own for the first, the
  // second row's base for the second (the part of the access that faulted).
  always_ff @(posedge clk_i) begin
    if (m2_live) begin
      m3_mask_q <= lsu_mask_clear(m2_q.br_mask, br_i);
      wb_q <= '{
          valid: 1'b1,
          pdst: m2_q.pdst,
          fp: m2_q.rd_type == RtFp,
          data: lsu_load_extend(ld_raw, m2_q.size, m2_q.is_unsigned, m2_q.rd_type == RtFp)
      };
      cmpl_q <= '{
          valid: 1'b1,
          rob_idx: m2_q.rob_idx,
          exc_valid: cmpl_exc,
          exc_cause: cmpl_cause,
          tval: m2_q.avaddr,
          refetch: lq_refetch,
          fflags: '0
      };
      chk_q <= '{
          valid: 1'b1,
          idx: m2_q.stq_idx[StqIdxW-1:0],
          paddr_hi: m2_q.second ? m2_q.paddr_hi1 : paddr_hi,
          row: m2_q.vaddr[PageOffW-1:RowOffW],
          mask: m2_q.mask,
          split: m2_q.split,
          paddr_hi2: paddr_hi,
          mask2: m2_q.mask2,
          ssit: sq_entries_i[m2_q.stq_idx[SIdxW-1:0]].ssit
      };
    end
  end

  assign m3_live = !flush_i && !lsu_killed(m3_mask_q, br_i);

  always_comb begin
    ld_wb_o = wb_q;
    ld_wb_o.valid = wb_valid_q && m3_live;
    complete_o = cmpl_q;
    complete_o.valid = cmpl_valid_q && m3_live;
    st_chk_o = chk_q;
    st_chk_o.valid = chk_valid_q && m3_live;  // a killed store orders no load
  end

  // Fields of the entries and stage registers that this pipe does not read.
  logic unused_fields;

  assign unused_fields = ^{inj_lq, inj_sq, fst, lq_ent, pst, dc_ld_rsp_i.ecc_single, m1_q.valid, m2_q.valid,
                           wb_q.valid, cmpl_q.valid, chk_q.valid, m2_q.woke, m2_fwd_q};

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
      (m2_live && is_ld && (fwd_mask != '0)) |->
      ((sq_head_i[StqIdxW] == m2_q.stq_idx[StqIdxW]) ?
       ((s_pos >= sq_head_i[StqIdxW-1:0]) && (s_pos < m2_q.stq_idx[StqIdxW-1:0])) :
       ((s_pos >= sq_head_i[StqIdxW-1:0]) || (s_pos < m2_q.stq_idx[StqIdxW-1:0]))))
  else $error("elm_lsu_pipe: forwarding from a store that is not older than the load");

  a_tlb_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m2_live && (is_ld || is_st || is_amo) && !trig_fire) |-> tlb_rsp_i.valid)
  else $error("elm_lsu_pipe: no DTLB response for the request of the previous cycle");

  // A fired trigger belongs to the first pass of a load, store or AMO.
  a_trig_first_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m2_live && trig_fire) |-> ((m2_q.kind != PkResult) && !m2_q.second))
  else $error("elm_lsu_pipe: address trigger on a second pass or a result write-back");
`endif

endmodule
