// elm_lsu_m2: M2 stage logic of an address pipe (combinational; the stage registers are in
// elm_lsu_pipe). From the registered M2 op, the DTLB response and the D-cache response of the
// cycle: fault checks (trigger, misaligned AMO, page and access faults, PMA), the full
// physical compare of the forwarding candidate found in M1, byte merge of store bytes and
// cache row, align and extend, and the outcome of a load (write back, wait, replay, miss,
// device, AMO, fault) into the load queue; the translated address of a store into the store
// queue; the physical tag to the D-cache; the cancel of a load wakeup that will not be
// followed by a write-back in M3; the write-back, completion and store ordering check that
// elm_lsu_pipe registers into M3.
// live_i is the M2 valid with the kill of this cycle (the registered branch resolution
// against the stage's branch mask, the registered flush): the queue writes, the tag and the
// cancel carry it; wb_o, cmpl_o and chk_o are the values of M3 (their valids carry it too,
// and M3 adds no kill of its own cycle).
// Latency: combinational. Handshakes: none.
module elm_lsu_m2
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned NL = Cfg.LdqEntries,
    localparam int unsigned NS = Cfg.StqEntries,
    localparam int unsigned NP = Cfg.NumAddrPipes
) (
    // M2 op (stage register), its live valid, its M1 forwarding candidate and trigger fire
    input  lsu_pipe_t                              m2_i,
    input  logic                                   live_i,
    input  lsu_fwd_t                               fwd_i,
    input  logic                                   trig_fire_i,
    // Queues
    input  lsu_lq_entry_t  [NL-1:0]                lq_entries_i,
    input  lsu_sq_entry_t  [NS-1:0]                sq_entries_i,
    input  logic           [NS-1:0]                sq_valid_i,
    input  logic           [NS-1:0]                sq_fwd_valid_i,  // with the kept drained stores
    input  elm_stq_idx_t                           sq_head_i,
    input  lsu_sq_upd_t    [NP-1:0]                sq_bypass_i,
    input  lsu_sq_event_t                          std_evt_i,
    input  lsu_sq_event_t                          drain_evt_i,
    // DTLB response of the M1 lookup
    input  elm_tlb_rsp_t                           tlb_rsp_i,
    // D-cache tag and response, refill beats
    output elm_dc_ld_tag_t                         dc_ld_tag_o,
    input  elm_dc_ld_rsp_t                         dc_ld_rsp_i,
    input  elm_dc_refill_t                         dc_refill_i,
    // Wakeup cancel (to the issue units)
    output elm_wakeup_t                            ld_cancel_o,
    // Results to the queues
    output lsu_lq_upd_t                            lq_upd_o,
    output lsu_sq_upd_t                            sq_upd_o,
    // Values of M3: write-back, completion, store ordering check
    output elm_wb_t                                wb_o,
    output elm_complete_t                          cmpl_o,
    output lsu_st_chk_t                            chk_o
);

  localparam int unsigned LIdxW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned SIdxW = (NS > 1) ? $clog2(NS) : 1;

  // ---------------------------------------------------------------------------------------------
  // Translation and faults
  // ---------------------------------------------------------------------------------------------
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
  // The DTLB holds the page, whose A (or D) bit only the access at the ROB head may set.
  logic ad_wait;

  assign ad_wait = tlb_rsp_i.valid && !tlb_rsp_i.hit && tlb_rsp_i.pma.hit;
  assign unaligned = lsu_unaligned(m2_i.vaddr[2:0], m2_i.size) || m2_i.split;
  assign is_ld = m2_i.kind == PkLoad;
  assign is_st = m2_i.kind == PkStore;
  assign is_amo = m2_i.kind == PkAmo;
  assign st_like = is_st || (is_amo && (m2_i.amo_op != F5Lr));
  // Bytes of this pass in its row; the first pass of a crossing load keeps its bytes and
  // asks for the second pass instead of writing back.
  assign amask = m2_i.second ? m2_i.mask2 : m2_i.mask;
  assign first_cross = m2_i.split && !m2_i.second;

  // LR takes load causes, SC and AMOs store/AMO causes. A misaligned LR/SC/AMO raises the
  // misaligned exception before translation; one to a region without AMO support (device
  // regions included) an access fault.
  // An address trigger comes before every other exception of the access.
  logic trig_fire;

  assign trig_fire = trig_fire_i;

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
  assign st_page2 = is_st && first_cross && (m2_i.vaddr[PageOffW-1:RowOffW] == '1) && tlb_ok &&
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
  logic s_kept;
  logic [StqIdxW-1:0] s_pos;

  // The candidate may be a drained store kept as a forwarding source (elm_stq): then every
  // candidate is one (they are older than every store in the queue), the D-cache's answer
  // includes them all (data, or a nack while its merge buffer holds one), and the load
  // takes the youngest's bytes and the rest from the cache; it never waits for a drain.
  assign s_pos = fwd_i.idx;
  assign fst = sq_entries_i[s_pos[SIdxW-1:0]];
  assign s_live = fwd_i.valid && sq_fwd_valid_i[s_pos[SIdxW-1:0]] && fst.addr_valid &&
      !fst.device && !fst.exc_valid;
  assign s_kept = !sq_valid_i[s_pos[SIdxW-1:0]];
  assign s_page = fwd_i.half2 ? fst.paddr_hi2 : fst.paddr_hi;
  assign s_full = s_live && (s_page == paddr_hi);
  assign stall_data = s_full && !fst.data_valid;
  assign stall_drain = !s_kept && ((s_live && !s_full && fwd_i.others_any) ||
                                   (s_full && fwd_i.others_only));

  always_comb begin
    if (m2_i.kind == PkResult) begin
      fwd_mask = '1;
      fwd_row = {m2_i.data, m2_i.data};
    end else begin
      fwd_mask = s_full ? ((fwd_i.half2 ? fst.mask2 : fst.mask) & amask) : '0;
      fwd_row = lsu_row_place2(fst.data, fst.vaddr[RowOffW-1:0], fwd_i.half2);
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

  assign kept = 3'(RowOffW'(0) - m2_i.vaddr[RowOffW-1:0]);
  assign kept_mask = ~({XLEN{1'b1}} << {kept, 3'b000});
  assign row_bytes = XLEN'(merged >> {m2_i.vaddr[RowOffW-1:0], 3'b000});

  always_comb begin
    if (m2_i.second) begin
      ld_raw = (m2_i.data & kept_mask) | (merged[XLEN-1:0] << {kept, 3'b000});
    end else begin
      ld_raw = row_bytes;
    end
  end

  // Store-set wait: the load's predicted store is older than the load and has no address.
  lsu_lq_entry_t lq_ent;
  lsu_sq_entry_t pst;
  logic pred_wait;
  logic pred_now;

  assign lq_ent = lq_entries_i[m2_i.ldq_idx[LIdxW-1:0]];
  assign pst = sq_entries_i[lq_ent.pred_stq[SIdxW-1:0]];

  always_comb begin
    logic older;
    older = (sq_head_i[StqIdxW] == m2_i.stq_idx[StqIdxW]) ?
        ((lq_ent.pred_stq[StqIdxW-1:0] >= sq_head_i[StqIdxW-1:0]) &&
         (lq_ent.pred_stq[StqIdxW-1:0] < m2_i.stq_idx[StqIdxW-1:0])) :
        ((lq_ent.pred_stq[StqIdxW-1:0] >= sq_head_i[StqIdxW-1:0]) ||
         (lq_ent.pred_stq[StqIdxW-1:0] < m2_i.stq_idx[StqIdxW-1:0]));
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

  assign tag_valid = live_i && is_ld && tlb_ok && !fault && !tlb_rsp_i.pma.device;
  assign refill_now = dc_refill_i.valid && (dc_refill_i.mshr_id == dc_ld_rsp_i.mshr_id) &&
      (dc_refill_i.beat == m2_i.avaddr[LineOffW-1:RowOffW]);

  always_comb begin
    lq_upd = '0;
    lq_upd.valid = live_i && !is_st;
    lq_upd.idx = m2_i.ldq_idx[LdqIdxW-1:0];
    lq_upd.vaddr = m2_i.vaddr;
    lq_upd.row = m2_i.avaddr[PageOffW-1:RowOffW];
    lq_upd.paddr_hi = paddr_hi;
    lq_upd.mask = m2_i.mask;
    lq_upd.mask2 = m2_i.mask2;
    lq_upd.split = m2_i.split;
    lq_upd.pass2 = m2_i.second;
    lq_upd.second = m2_i.second;
    lq_upd.state = LqReplay;
    lq_upd.mshr_id = dc_ld_rsp_i.mshr_id;
    lq_upd.fwd = fwd_mask != '0;
    lq_upd.data = m2_i.data;
    lq_upd.exc_cause = fault_cause;
    taken = 1'b0;
    wb_now = 1'b0;
    cmpl_now = 1'b0;
    cmpl_exc = 1'b0;
    cmpl_cause = fault_cause;
    if (m2_i.kind == PkResult) begin
      lq_upd.state_only = 1'b1;
      lq_upd.state = LqDone;
      wb_now = !m2_i.exc_valid;
      cmpl_now = 1'b1;
      cmpl_exc = m2_i.exc_valid;
      cmpl_cause = m2_i.exc_cause;
    end else if (fault) begin
      lq_upd.state = LqDone;
      lq_upd.exc_valid = 1'b1;
      cmpl_now = 1'b1;
      cmpl_exc = 1'b1;
    end else if (!tlb_ok) begin
      // DTLB miss: the DTLB refills, try again. A/D wait: wait to be the load-queue head (no
      // replay ahead of the head access, which younger replays could keep out of the pipes)
      lq_upd.state = ad_wait ? LqWaitHead : LqReplay;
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
          end else if ((fwd_mask == '0) && !m2_i.split && !lsu_dw_cross(
                  m2_i.vaddr[2:0], m2_i.size
              )) begin
            lq_upd.state = LqResult;
            lq_upd.data = m2_i.vaddr[3] ? dc_refill_i.data[127:64] : dc_refill_i.data[63:0];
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
  assign dc_ld_tag_o.paddr = {paddr_hi, m2_i.avaddr[PageOffW-1:0]};
  assign dc_ld_tag_o.cacheable = tlb_rsp_i.pma.cacheable;
  assign dc_ld_tag_o.ldq_idx = m2_i.ldq_idx;
  assign dc_ld_tag_o.pc_valid = m2_i.pc_valid;
  assign dc_ld_tag_o.pc = m2_i.pc_lo;

  assign ld_cancel_o.valid = live_i && m2_i.woke && !wb_now;
  assign ld_cancel_o.pdst = m2_i.pdst;
  assign ld_cancel_o.fp = (m2_i.rd_type == RtFp);

  // Store outcome. The second pass of a page-crossing store writes the second page only.
  always_comb begin
    sq_upd_o = '0;
    sq_upd_o.valid = live_i && is_st;
    sq_upd_o.idx = m2_i.stq_idx[StqIdxW-1:0];
    sq_upd_o.rob_idx = m2_i.rob_idx;
    sq_upd_o.tlb_miss = !tlb_ok && !trig_fire;
    sq_upd_o.pass2 = m2_i.second;
    sq_upd_o.page2 = st_page2;
    sq_upd_o.vaddr = m2_i.vaddr;
    sq_upd_o.paddr_hi = paddr_hi;
    sq_upd_o.mask = m2_i.mask;
    sq_upd_o.mask2 = m2_i.mask2;
    sq_upd_o.split = m2_i.split;
    sq_upd_o.paddr_hi2 = paddr_hi;
    sq_upd_o.device = tlb_rsp_i.pma.device && !trig_fire;
    sq_upd_o.exc_valid = fault;
    sq_upd_o.exc_cause = fault_cause;
  end

  // ---------------------------------------------------------------------------------------------
  // Values of M3. A fault of a pass reports that pass's address: the access's own for the
  // first, the second row's base for the second (the part of the access that faulted).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    wb_o = '{
        valid: live_i && wb_now && (m2_i.rd_type != RtNone),
        pdst: m2_i.pdst,
        fp: m2_i.rd_type == RtFp,
        data: lsu_load_extend(ld_raw, m2_i.size, m2_i.is_unsigned, m2_i.rd_type == RtFp)
    };
    // A store completes through the store queue (the unit's port), never from the pipe.
    cmpl_o = '{
        valid: live_i && !is_st && cmpl_now,
        rob_idx: m2_i.rob_idx,
        exc_valid: cmpl_exc,
        exc_cause: cmpl_cause,
        tval: m2_i.avaddr,
        refetch: lq_refetch,
        fflags: '0
    };
    // The first pass of a page-crossing store checks nothing: its address is complete, and
    // visible to the forwarding search, only after the second pass.
    chk_o = '{
        valid: sq_upd_o.valid && !sq_upd_o.tlb_miss && !fault && !tlb_rsp_i.pma.device &&
               !st_page2,
        idx: m2_i.stq_idx[StqIdxW-1:0],
        paddr_hi: m2_i.second ? m2_i.paddr_hi1 : paddr_hi,
        row: m2_i.vaddr[PageOffW-1:RowOffW],
        mask: m2_i.mask,
        split: m2_i.split,
        paddr_hi2: paddr_hi,
        mask2: m2_i.mask2,
        ssit: sq_entries_i[m2_i.stq_idx[SIdxW-1:0]].ssit
    };
  end

  // Fields of the entries and of the op that this stage does not read.
  logic unused_fields;

  assign unused_fields = ^{
      fst, lq_ent, pst, dc_ld_rsp_i.ecc_single, m2_i.valid, m2_i.br_mask, fwd_i
  };

endmodule
