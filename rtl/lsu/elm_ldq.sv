// elm_ldq: load queue of Cfg.LdqEntries entries, circular with wrap-bit head and tail.
// Entries are allocated at dispatch in program order and freed in order at retirement; a
// mispredict moves the tail back to the oldest killed entry, a flush empties the queue. Each
// entry tracks one load through execution: the address pipes write the M2 result (data
// taken, miss, replay, forwarding stall, A/D wait, device, fault); refill beats, store-data
// and store-drain events, retirements (A/D waits) and device responses move waiting loads on;
// loads that want a replay or a write-back slot request one from elm_lsu_replay (a load that
// takes its result from a refill beat requests in the beat's cycle; an A/D wait requests as
// the load-queue head). Ordering checks of store addresses (M3)
// and snoop invalidations mark executed loads for a refetch, which is reported through the
// completion port of the unit when the load has completed.
// Latency: every event is applied at the end of its cycle; outputs come from registers
// except the report pick (combinational over the registered entries) and slot_req_o of a
// load whose beat is on dc_refill_i (registered in the D-cache) in the same cycle. Neither
// carries the kill of the cycle: a killed entry is not written, so a report or a slot taken
// for it is dropped downstream (elm_lsu's port register, the pipe's injection register).
module elm_ldq
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned N = Cfg.LdqEntries,
    localparam int unsigned NP = Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Dispatch: allocation in program order
    input  elm_uop_t       [Cfg.DecodeWidth-1:0]   dis_uop_i,
    input  logic           [Cfg.DecodeWidth-1:0]   dis_valid_i,
    output elm_ldq_idx_t                           tail_o,
    output logic           [LdqIdxW:0]             free_o,
    // Queue contents for the address pipes, the replay picker and the device unit
    output lsu_lq_entry_t  [N-1:0]                 entries_o,
    output logic           [N-1:0]                 valid_o,
    output elm_ldq_idx_t                           head_o,
    output logic           [N-1:0]                 slot_req_o,    // wants a pipe slot
    // Address pipes: M2 results, picks for injection, store ordering checks (M3)
    input  lsu_lq_upd_t    [NP-1:0]                upd_i,
    input  lsu_inject_t    [NP-1:0]                pick_i,
    input  lsu_st_chk_t    [NP-1:0]                st_chk_i,
    input  elm_stq_idx_t                           stq_head_i,
    // Store-set prediction of the loads dispatched in the previous cycle, and training
    input  lsu_ssp_pred_t  [Cfg.DecodeWidth-1:0]   pred_i,
    output lsu_ssp_train_t                         train_o,
    // Wakeup events of waiting loads
    input  lsu_sq_upd_t    [NP-1:0]                sq_addr_i,     // store addresses written
    input  elm_dc_refill_t                         dc_refill_i,
    input  lsu_sq_event_t                          std_evt_i,     // store data written
    input  lsu_sq_event_t                          drain_evt_i,   // store left the queue
    // LR/SC/AMO at the ROB head: request sent, response returned (data in load form)
    input  logic                                   amo_sent_i,
    input  logic                                   amo_done_i,
    input  logic           [XLEN-1:0]              amo_data_i,
    input  logic                                   amo_exc_i,
    input  exc_cause_e                             amo_cause_i,
    // Device loads: request sent, response returned
    input  logic                                   dev_sent_i,
    input  logic           [LdqIdxW-1:0]           dev_idx_i,
    input  logic                                   dev_done_i,
    input  lsu_row_t                               dev_data_i,
    input  logic                                   dev_err_i,
    // Snoop invalidation (load-load ordering)
    input  logic                                   snoop_inv_valid_i,
    input  logic           [PaddrW-1:LineOffW]     snoop_inv_line_i,
    // Refetch report of a completed load (through the unit's completion port)
    output logic                                   rpt_valid_o,
    output elm_rob_idx_t                           rpt_rob_idx_o,
    output elm_br_mask_t                           rpt_br_mask_o,
    input  logic                                   rpt_take_i,
    // Commit, branch resolution and flush (valid)
    input  elm_retire_t    [Cfg.CommitWidth-1:0]   retire_i,
    input  lsu_br_t                                br_i,
    input  logic                                   flush_i
);

  localparam int unsigned PosW = LdqIdxW;
  localparam int unsigned DW = Cfg.DecodeWidth;
  localparam int unsigned CW = Cfg.CommitWidth;
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  if (N < 2 || N > MaxLdqEntries) begin : gen_chk_entries
    $fatal(1, "elm_ldq: LdqEntries must be between 2 and MaxLdqEntries");
  end

  // ---------------------------------------------------------------------------------------------
  // Pointer helpers (not a power of two: increment by compare)
  // ---------------------------------------------------------------------------------------------
  function automatic elm_ldq_idx_t ptr_add(elm_ldq_idx_t p, logic [2:0] k);
    logic [PosW:0] sum;
    elm_ldq_idx_t r;
    sum = {1'b0, p[PosW-1:0]} + (PosW + 1)'(k);
    if (sum >= (PosW + 1)'(N)) begin
      r = {!p[PosW], PosW'(sum - (PosW + 1)'(N))};
    end else begin
      r = {p[PosW], sum[PosW-1:0]};
    end
    return r;
  endfunction

  // Position pos lies in [lo, hi) of the circular queue.
  function automatic logic in_range(logic [PosW-1:0] pos, elm_ldq_idx_t lo, elm_ldq_idx_t hi);
    logic ge_lo;
    logic lt_hi;
    ge_lo = pos >= lo[PosW-1:0];
    lt_hi = pos < hi[PosW-1:0];
    return (lo[PosW] == hi[PosW]) ? (ge_lo && lt_hi) : (ge_lo || lt_hi);
  endfunction

  function automatic logic stq_in_range(logic [StqIdxW-1:0] pos, elm_stq_idx_t lo,
                                        elm_stq_idx_t hi);
    logic ge_lo;
    logic lt_hi;
    ge_lo = pos >= lo[StqIdxW-1:0];
    lt_hi = pos < hi[StqIdxW-1:0];
    return (lo[StqIdxW] == hi[StqIdxW]) ? (ge_lo && lt_hi) : (ge_lo || lt_hi);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  elm_ldq_idx_t head_q;
  elm_ldq_idx_t tail_q;
  elm_ldq_idx_t head_d;
  elm_ldq_idx_t tail_d;
  lsu_lq_entry_t [N-1:0] ent_q;
  lsu_lq_entry_t [N-1:0] ent_d;
  logic [N-1:0] ent_we;
  logic [N-1:0] valid;
  logic [N-1:0] kill;
  logic snoop_q;
  logic [PaddrW-1:LineOffW] snoop_line_q;

  for (genvar i = 0; i < N; i++) begin : gen_valid
    assign valid[i] = in_range(PosW'(i), head_q, tail_q);
    assign kill[i] = valid[i] && (flush_i || lsu_killed(ent_q[i].br_mask, br_i));
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation at dispatch
  // ---------------------------------------------------------------------------------------------
  // The entry of a load is its ldq_idx from rename (the tail plus the older loads of its
  // group, checked below against the count of this cycle), so that the branch kill gates only
  // the write and not the entry select.
  logic [DW-1:0] alloc;
  logic [2:0] alloc_cnt;
  elm_ldq_idx_t [DW-1:0] alloc_idx;

  always_comb begin
    alloc_cnt = '0;
    for (int unsigned k = 0; k < DW; k++) begin
      alloc[k] = dis_valid_i[k] && ((dis_uop_i[k].fu == FuLd) || (dis_uop_i[k].fu == FuAmo)) &&
          !flush_i &&
          !lsu_killed(dis_uop_i[k].br_mask, br_i);
      alloc_idx[k] = dis_uop_i[k].ldq_idx;
      alloc_cnt = alloc_cnt + 3'(alloc[k]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------------------------
  logic [2:0] retire_cnt;
  logic retire_any;  // an instruction retires (wakes the A/D waits)

  always_comb begin
    retire_cnt = '0;
    retire_any = 1'b0;
    for (int unsigned k = 0; k < CW; k++) begin
      retire_cnt = retire_cnt + 3'(retire_i[k].valid && retire_i[k].is_load);
      retire_any = retire_any || retire_i[k].valid;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Kill: the killed entries are a suffix of the queue; the tail moves to the first of them.
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] kill_first;
  logic [IdxW-1:0] kill_pos;
  logic kill_any;

  always_comb begin
    kill_pos = '0;
    for (int unsigned i = 0; i < N; i++) begin
      kill_first[i] = kill[i] &&
          ((PosW'(i) == head_q[PosW-1:0]) || !kill[(i == 0) ? (N - 1) : (i - 1)]);
      kill_pos = kill_pos | (kill_first[i] ? IdxW'(i) : '0);
    end
    kill_any = |kill;
  end

  always_comb begin
    head_d = ptr_add(head_q, retire_cnt);
    tail_d = ptr_add(tail_q, alloc_cnt);
    if (flush_i) begin
      tail_d = head_d;
    end else if (kill_any) begin
      // Uops dispatched in this cycle are younger than the killed ones: none was allocated.
      tail_d = (PosW'(kill_pos) >= head_q[PosW-1:0]) ? {head_q[PosW], PosW'(kill_pos)}
                                                     : {!head_q[PosW], PosW'(kill_pos)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ordering marks: store-address checks and snoop invalidations
  // ---------------------------------------------------------------------------------------------
  // Each side has one or two rows (a crossing access); the second row is the first plus one.
  logic [N-1:0] viol_mark;
  logic [N-1:0][SsitIdxW-1:0] viol_ssit;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      logic [RowIdxW-1:0] lrow;
      logic [RowIdxW-1:0] lrow2;
      logic l1;
      logic l2;
      lrow = ent_q[i].vaddr[PageOffW-1:RowOffW];
      lrow2 = lrow + RowIdxW'(1);
      l1 = valid[i] && ent_q[i].exec && ent_q[i].addr_known;
      l2 = valid[i] && ent_q[i].exec2 && ent_q[i].split;
      viol_mark[i] = 1'b0;
      viol_ssit[i] = st_chk_i[0].ssit;
      for (int unsigned p = 0; p < NP; p++) begin
        logic [RowIdxW-1:0] srow2;
        logic hit;
        srow2 = st_chk_i[p].row + RowIdxW'(1);
        hit = (l1 && lsu_row_overlap(ent_q[i].paddr_hi, lrow, ent_q[i].mask,
                                     st_chk_i[p].paddr_hi, st_chk_i[p].row, st_chk_i[p].mask)) ||
            (l1 && st_chk_i[p].split &&
             lsu_row_overlap(ent_q[i].paddr_hi, lrow, ent_q[i].mask,
                             st_chk_i[p].paddr_hi2, srow2, st_chk_i[p].mask2)) ||
            (l2 && lsu_row_overlap(ent_q[i].paddr_hi2, lrow2, ent_q[i].mask2,
                                   st_chk_i[p].paddr_hi, st_chk_i[p].row, st_chk_i[p].mask)) ||
            (l2 && st_chk_i[p].split &&
             lsu_row_overlap(ent_q[i].paddr_hi2, lrow2, ent_q[i].mask2,
                             st_chk_i[p].paddr_hi2, srow2, st_chk_i[p].mask2));
        if (st_chk_i[p].valid && hit && stq_in_range(
                st_chk_i[p].idx, stq_head_i, ent_q[i].stq_idx
            )) begin
          viol_mark[i] = 1'b1;
          viol_ssit[i] = st_chk_i[p].ssit;
        end
      end
    end
  end

  // A snoop invalidation marks a load that holds its data while an older load to the same
  // line (or of unknown address) has not yet got its data: the younger may have read the
  // old value and the older will read the new one.
  logic [N-1:0] held;
  logic [N-1:0] held2;
  logic [N-1:0] line_hit;
  logic [N-1:0] line_hit2;
  logic [N-1:0][RowIdxW-1:0] row2;
  logic [N-1:0] blocker;
  logic [N-1:0] blk_older;  // an older entry is a blocker
  logic [N-1:0] snoop_mark;
  logic [NP-1:0] snoop_mark_upd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_q <= 1'b0;
    end else begin
      snoop_q <= snoop_inv_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_inv_valid_i) begin
      snoop_line_q <= snoop_inv_line_i;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      // A crossing load holds its first row's bytes while its second pass waits on a miss;
      // until its second row is held, its second line is taken as unknown.
      held[i] = ent_q[i].exec && ((ent_q[i].state != LqMissWait) || ent_q[i].second);
      held2[i] = ent_q[i].exec2 && (ent_q[i].state != LqMissWait);
      line_hit[i] = ent_q[i].addr_known &&
          ({ent_q[i].paddr_hi, ent_q[i].vaddr[PageOffW-1:LineOffW]} == snoop_line_q);
      row2[i] = ent_q[i].vaddr[PageOffW-1:RowOffW] + RowIdxW'(1);
      line_hit2[i] = ent_q[i].exec2 && ent_q[i].split &&
          ({ent_q[i].paddr_hi2, row2[i][RowIdxW-1:LineOffW-RowOffW]} == snoop_line_q);
      // An LR is ordered before every younger load (as with aq) until it retires: a snoop of
      // any line marks the younger loads that hold data of that line.
      blocker[i] = valid[i] && ((!held[i] && (line_hit[i] || !ent_q[i].addr_known)) ||
                                (ent_q[i].amo && (ent_q[i].amo_op == F5Lr)) ||
                                (ent_q[i].split && !held2[i]));
    end
  end

  // The queue is in program order: a blocker older than entry i lies in [head, i).
  logic unused_older_pad;

  always_comb begin
    lsu_qvec_t older;
    older = lsu_older_req(lsu_qvec_t'(blocker), LsuQPosW'(head_q[PosW-1:0]));
    blk_older = older[N-1:0];
    unused_older_pad = ^older;
  end

  logic unused_tail_wrap;

  assign unused_tail_wrap = tail_d[PosW];

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      snoop_mark[i] = snoop_q && blk_older[i] && valid[i] &&
          ((held[i] && line_hit[i]) || (held2[i] && line_hit2[i]));
    end
    // Loads in M2 of this cycle take their data now.
    for (int unsigned p = 0; p < NP; p++) begin
      snoop_mark_upd[p] = snoop_q && blk_older[upd_i[p].idx[IdxW-1:0]] && upd_i[p].valid &&
          !upd_i[p].state_only && upd_i[p].exec &&
          (upd_i[p].state != LqMissWait) &&
          ({upd_i[p].paddr_hi, upd_i[p].row[RowIdxW-1:LineOffW-RowOffW]} == snoop_line_q);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Refetch report pick: oldest completed load with an unreported refetch mark
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] rpt_req;
  logic [N-1:0] rpt_gnt;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      rpt_req[i] = valid[i] && (ent_q[i].state == LqDone) && ent_q[i].refetch &&
          !ent_q[i].refetch_sent;
    end
  end

  // Oldest requester: no older request in [head, i); its fields by a one-hot select.
  logic unused_rpt_pad;

  always_comb begin
    lsu_qvec_t older;
    older = lsu_older_req(lsu_qvec_t'(rpt_req), LsuQPosW'(head_q[PosW-1:0]));
    rpt_gnt = rpt_req & ~older[N-1:0];
    unused_rpt_pad = ^older;
    rpt_valid_o = rpt_req != '0;
    rpt_rob_idx_o = '0;
    rpt_br_mask_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (rpt_gnt[i]) begin
        rpt_rob_idx_o |= ent_q[i].rob_idx;
        rpt_br_mask_o |= ent_q[i].br_mask;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------------------------
  // Waiting loads move on: refill beat of their bank, store data, store drain.
  // Bank of the row a waiting load reads: its first row, or the next one in the second pass.
  function automatic logic [LineOffW-RowOffW-1:0] lq_bank(logic [LineOffW-1:RowOffW] bank,
                                                          logic second);
    return bank + (LineOffW - RowOffW)'(second);
  endfunction

  // The beat of a load's row is its result, unless bytes came from the store queue, span both
  // doublewords of the row or two rows (a crossing load reads its row again).
  function automatic logic beat_result(logic fwd, logic split, logic [2:0] off, logic [1:0] size);
    return !fwd && !split && !lsu_dw_cross(off, size);
  endfunction

  function automatic lsu_lq_entry_t wait_events(lsu_lq_entry_t e, elm_dc_refill_t rf,
                                                lsu_sq_event_t sd, lsu_sq_event_t dr,
                                                lsu_sq_upd_t [NP-1:0] sa, logic rt);
    lsu_lq_entry_t r;
    r = e;
    // An A/D wait replays once an instruction retires (an older access may have set its A/D
    // bit, or it may now be at the ROB head); at the load-queue head it requests at once.
    if ((e.state == LqWaitHead) && rt) begin
      r.state = LqReplay;
    end
    for (int unsigned p = 0; p < NP; p++) begin
      if ((e.state == LqWaitAddr) && sa[p].valid && !sa[p].tlb_miss && !sa[p].page2 &&
          (sa[p].idx == e.wait_stq[StqIdxW-1:0])) begin
        r.state = LqReplay;
      end
    end
    if ((e.state == LqMissWait) && rf.valid && (rf.mshr_id == e.mshr_id) && (rf.beat == lq_bank(
            e.vaddr[LineOffW-1:RowOffW], e.second
        ))) begin
      if (rf.err) begin
        r.state = LqResult;
        r.exc_valid = 1'b1;
        r.exc_cause = ExcLoadAccess;
      end else if (beat_result(e.fwd, e.split, e.vaddr[2:0], e.size)) begin
        r.state = LqResult;
        r.data = e.vaddr[3] ? rf.data[127:64] : rf.data[63:0];
      end else begin
        r.state = LqReplay;
        if (e.second) begin
          r.exec2 = 1'b0;
        end else begin
          r.exec = 1'b0;
        end
      end
    end
    if ((e.state == LqWaitData) && sd.valid && (sd.idx == e.wait_stq[StqIdxW-1:0])) begin
      r.state = LqReplay;
    end
    if ((e.state == LqWaitDrain) && dr.valid && (dr.idx == e.wait_stq[StqIdxW-1:0])) begin
      r.state = LqReplay;
    end
    return r;
  endfunction

  // A load whose refill beat is broadcast in this cycle and that takes its result from it
  // (LqMissWait to LqResult in wait_events) requests its write-back slot in the same cycle.
  logic [N-1:0] beat_now;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      beat_now[i] = (ent_q[i].state == LqMissWait) && dc_refill_i.valid &&
          (dc_refill_i.mshr_id == ent_q[i].mshr_id) &&
          (dc_refill_i.beat == lq_bank(ent_q[i].vaddr[LineOffW-1:RowOffW], ent_q[i].second)) &&
          (dc_refill_i.err ||
           beat_result(ent_q[i].fwd, ent_q[i].split, ent_q[i].vaddr[2:0], ent_q[i].size));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      ent_d[i] = wait_events(ent_q[i], dc_refill_i, std_evt_i, drain_evt_i, sq_addr_i, retire_any);
      for (int unsigned k = 0; k < DW; k++) begin
        if (pred_i[k].valid && (pred_i[k].ldq_pos == PosW'(i))) begin
          ent_d[i].pred = 1'b1;
          ent_d[i].pred_stq = pred_i[k].stq_idx;
        end
      end
      ent_d[i].br_mask = lsu_mask_clear(ent_q[i].br_mask, br_i);
      for (int unsigned p = 0; p < NP; p++) begin
        if (pick_i[p].valid && !pick_i[p].is_store && (pick_i[p].idx == PosW'(i))) begin
          ent_d[i].state = ((ent_q[i].state == LqResult) || beat_now[i]) ? LqWbPipe : LqInPipe;
        end
      end
      if (dev_sent_i && (dev_idx_i == PosW'(i))) begin
        ent_d[i].state = LqDevPend;
      end
      // The LR/SC/AMO is the load-queue head (it runs at the ROB head).
      if (amo_sent_i && (head_q[PosW-1:0] == PosW'(i))) begin
        ent_d[i].state = LqAmoPend;
      end
      if (amo_done_i && (head_q[PosW-1:0] == PosW'(i)) && (ent_q[i].state == LqAmoPend)) begin
        ent_d[i].state = LqResult;
        ent_d[i].data = amo_data_i;
        ent_d[i].exc_valid = amo_exc_i;
        ent_d[i].exc_cause = amo_cause_i;
      end
      if (dev_done_i && (dev_idx_i == PosW'(i)) && (ent_q[i].state == LqDevPend)) begin
        ent_d[i].state = LqResult;
        ent_d[i].data = ent_q[i].vaddr[3] ? dev_data_i[127:64] : dev_data_i[63:0];
        ent_d[i].exc_valid = dev_err_i;
        ent_d[i].exc_cause = ExcLoadAccess;
      end
      if (viol_mark[i] || snoop_mark[i]) begin
        ent_d[i].refetch = 1'b1;
      end
      if (viol_mark[i]) begin
        ent_d[i].viol = 1'b1;
        ent_d[i].viol_ssit = viol_ssit[i];
      end
      if (rpt_take_i && rpt_gnt[i]) begin
        ent_d[i].refetch_sent = 1'b1;
      end
      // M2 results last, since they arrive late in the cycle (the D-cache's answer): none of
      // the events above applies to an entry in the pipe, and the marks and the report flag
      // set above are kept.
      for (int unsigned p = 0; p < NP; p++) begin
        if (upd_i[p].valid && (upd_i[p].idx == PosW'(i)) && upd_i[p].state_only) begin
          ent_d[i].state = upd_i[p].state;
          ent_d[i].refetch_sent = ent_d[i].refetch_sent || upd_i[p].refetch_sent;
          ent_d[i].refetch = ent_d[i].refetch || snoop_mark_upd[p];
        end
        if (upd_i[p].valid && (upd_i[p].idx == PosW'(i)) && !upd_i[p].state_only) begin
          ent_d[i].state = upd_i[p].state;
          ent_d[i].second = upd_i[p].second;
          if (upd_i[p].pass2) begin
            // Second row of a crossing load: the first row's address and mark stay.
            ent_d[i].paddr_hi2 = upd_i[p].paddr_hi;
            ent_d[i].exec2 = upd_i[p].exec;
          end else begin
            ent_d[i].addr_known = upd_i[p].addr_known;
            ent_d[i].vaddr = upd_i[p].vaddr;
            ent_d[i].paddr_hi = upd_i[p].paddr_hi;
            ent_d[i].mask = upd_i[p].mask;
            ent_d[i].mask2 = upd_i[p].mask2;
            ent_d[i].split = upd_i[p].split;
            ent_d[i].exec = upd_i[p].exec;
            ent_d[i].exec2 = 1'b0;
          end
          ent_d[i].fwd = upd_i[p].fwd;
          ent_d[i].mshr_id = upd_i[p].mshr_id;
          ent_d[i].wait_stq = upd_i[p].wait_stq;
          ent_d[i].data = upd_i[p].data;
          ent_d[i].exc_valid = upd_i[p].exc_valid;
          ent_d[i].exc_cause = upd_i[p].exc_cause;
          ent_d[i].refetch_sent = ent_d[i].refetch_sent || upd_i[p].refetch_sent;
          ent_d[i].refetch = ent_d[i].refetch || snoop_mark_upd[p];
        end
      end
      // Allocation (the entry is free)
      for (int unsigned k = 0; k < DW; k++) begin
        if (alloc[k] && (alloc_idx[k][PosW-1:0] == PosW'(i))) begin
          ent_d[i] = '0;
          ent_d[i].state = LqIdle;
          ent_d[i].ldq_idx = alloc_idx[k];
          ent_d[i].rob_idx = dis_uop_i[k].rob_idx;
          ent_d[i].br_mask = lsu_mask_clear(dis_uop_i[k].br_mask, br_i);
          ent_d[i].stq_idx = dis_uop_i[k].stq_idx;
          ent_d[i].size = dis_uop_i[k].mem_size;
          ent_d[i].is_unsigned = dis_uop_i[k].mem_unsigned;
          ent_d[i].rd_type = dis_uop_i[k].rd_type;
          ent_d[i].pdst = dis_uop_i[k].pdst;
          ent_d[i].amo = dis_uop_i[k].fu == FuAmo;
          ent_d[i].amo_op = dis_uop_i[k].op;
          ent_d[i].ssit = lsu_ssit_hash(dis_uop_i[k].pc[2*SsitIdxW:1]);
        end
      end
    end
  end

  // Write enable: allocation or any change of a live entry.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      ent_we[i] = 1'b0;
      for (int unsigned k = 0; k < DW; k++) begin
        ent_we[i] = ent_we[i] || (alloc[k] && (alloc_idx[k][PosW-1:0] == PosW'(i)));
      end
      ent_we[i] = ent_we[i] || (valid[i] && !kill[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (ent_we[i]) begin
        ent_q[i] <= ent_d[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  logic [LdqIdxW:0] count;

  assign count = (tail_q[PosW] == head_q[PosW]) ?
      (LdqIdxW + 1)'(tail_q[PosW-1:0] - head_q[PosW-1:0]) :
      (LdqIdxW + 1)'(N) - (LdqIdxW + 1)'(head_q[PosW-1:0]) + (LdqIdxW + 1)'(tail_q[PosW-1:0]);
  assign free_o = (LdqIdxW + 1)'(N) - count;
  assign tail_o = tail_q;
  assign head_o = head_q;

  // Store-set training: the refetch of a load marked by a store address is taken at the ROB
  // head, where the load is the oldest load (a flush with a completed, marked head load).
  assign train_o.valid = flush_i && valid[head_q[IdxW-1:0]] &&
      (ent_q[head_q[IdxW-1:0]].state == LqDone) && ent_q[head_q[IdxW-1:0]].viol;
  assign train_o.ld_ssit = ent_q[head_q[IdxW-1:0]].ssit;
  assign train_o.st_ssit = ent_q[head_q[IdxW-1:0]].viol_ssit;
  assign entries_o = ent_q;
  assign valid_o = valid;

  // A load waiting for the ROB head (A/D update) requests only as the load-queue head.
  for (genvar i = 0; i < N; i++) begin : gen_slot_req
    assign slot_req_o[i] = valid[i] &&
        ((ent_q[i].state == LqReplay) || (ent_q[i].state == LqResult) || beat_now[i] ||
         ((ent_q[i].state == LqWaitHead) && (head_q[PosW-1:0] == PosW'(i))));
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [N-1:0] retire_slot;

  for (genvar i = 0; i < N; i++) begin : gen_retire_slot
    assign retire_slot[i] = valid[i] && in_range(PosW'(i), head_q, head_d) && (retire_cnt != '0);
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (LdqIdxW + 1)'(alloc_cnt) <= free_o)
  else $error("elm_ldq: dispatch allocates more loads than free entries");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (LdqIdxW + 1)'(retire_cnt) <= count)
  else $error("elm_ldq: retirement of more loads than held");

  a_retire_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (retire_cnt != '0) |-> ((retire_slot & ~valid) == '0))
  else $error("elm_ldq: retired load not in the queue");

  for (genvar i = 0; i < N; i++) begin : gen_sva_entry
    a_retire_complete :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_slot[i] |-> (ent_q[i].state == LqDone))
    else $error("elm_ldq: load retired before it completed");
  end

  // Rename's index of each allocated load: the tail plus the loads allocated before it.
  elm_ldq_idx_t [DW-1:0] cnt_idx;

  always_comb begin
    logic [2:0] cnt;
    cnt = '0;
    for (int unsigned k = 0; k < DW; k++) begin
      cnt_idx[k] = ptr_add(tail_q, cnt);
      cnt = cnt + 3'(alloc[k]);
    end
  end

  for (genvar k = 0; k < DW; k++) begin : gen_sva_alloc
    a_alloc_idx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc[k] |-> (dis_uop_i[k].ldq_idx == cnt_idx[k]))
    else $error("elm_ldq: dispatch load-queue index differs from the queue tail");
  end

  a_rpt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rpt_gnt))
  else $error("elm_ldq: report pick not one-hot");

  for (genvar p = 0; p < NP; p++) begin : gen_sva_upd
    a_upd_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        upd_i[p].valid |-> valid[upd_i[p].idx[IdxW-1:0]])
    else $error("elm_ldq: address-pipe result for a free entry");

    // The M2 result is applied after the other events of the cycle: none of them may name
    // the same entry.
    logic picked;

    always_comb begin
      picked = 1'b0;
      for (int unsigned q = 0; q < NP; q++) begin
        picked |= pick_i[q].valid && !pick_i[q].is_store && (pick_i[q].idx == upd_i[p].idx);
      end
    end

    a_upd_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        upd_i[p].valid |-> !((dev_sent_i || dev_done_i) && (dev_idx_i == upd_i[p].idx)) &&
        !((amo_sent_i || amo_done_i) && (head_q[PosW-1:0] == upd_i[p].idx)) && !picked)
    else $error("elm_ldq: address-pipe result and another event for one entry");
  end

  a_rpt_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_take_i |-> rpt_valid_o)
  else $error("elm_ldq: report taken without a request");
`endif

endmodule
