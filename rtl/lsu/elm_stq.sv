// elm_stq: store queue of Cfg.StqEntries entries, circular with three wrap-bit pointers:
// head (oldest), commit (first uncommitted) and tail. The committed part [head, commit) is the
// store buffer. Entries are allocated at dispatch in program order; the address pipes write
// the translated address in M2 and store data arrives from std_issue_i; a store completes
// (one per cycle, oldest first, through the unit's completion port) when both are in, or at
// once with its address fault; it is not picked in the cycle of its own ordering check, and
// the pick reads registers only (no kill of the cycle). retire_i commits at most one store per
// cycle. The store buffer drains one store per cycle from the head into the D-cache merge buffer
// (dc_st_valid_o/dc_st_ready_i), data positioned in its 16-byte row with byte enables; a
// device store, already performed at the ROB head, leaves without a D-cache request.
// A mispredict moves the tail back to the oldest killed store; a flush moves it to the commit
// pointer (committed stores survive).
// Latency: updates at the end of the cycle; dc_st_req_o is a mux of the head entry.
module elm_stq
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned N = Cfg.StqEntries,
    localparam int unsigned NP = Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Dispatch: allocation in program order
    input  elm_uop_t       [Cfg.DecodeWidth-1:0]   dis_uop_i,
    input  logic           [Cfg.DecodeWidth-1:0]   dis_valid_i,
    output elm_stq_idx_t                           tail_o,
    output logic           [StqIdxW:0]             free_o,
    // Queue contents for the address pipes, the load queue and the device unit
    output lsu_sq_entry_t  [N-1:0]                 entries_o,
    output logic           [N-1:0]                 valid_o,
    output logic           [N-1:0]                 fwd_valid_o,   // forwarding sources
    output elm_stq_idx_t                           keep_o,        // oldest of them
    output elm_stq_idx_t                           head_o,
    output elm_stq_idx_t                           cmt_o,
    output logic           [N-1:0]                 slot_req_o,    // address replay wanted
    // Address pipes: M2 address results and replay picks
    input  lsu_sq_upd_t    [NP-1:0]                upd_i,
    input  lsu_inject_t    [NP-1:0]                pick_i,
    // Store data
    input  elm_std_issue_t                         std_issue_i,
    output lsu_sq_event_t                          std_evt_o,
    // Store buffer drain into the D-cache merge buffer
    output logic                                   dc_st_valid_o,
    output elm_dc_st_req_t                         dc_st_req_o,
    input  logic                                   dc_st_ready_i,
    input  logic                                   dc_st_idle_i,
    input  logic                                   snoop_inv_i,   // snoop invalidation
    input  logic                                   ext_wr_i,      // MMU A/D write accepted
    output lsu_sq_event_t                          drain_evt_o,
    output logic                                   sb_empty_o,
    // Device stores: sent, response returned
    input  logic                                   dev_sent_i,
    input  logic           [StqIdxW-1:0]           dev_idx_i,
    input  logic                                   dev_done_i,
    input  logic                                   dev_err_i,
    // Completion of stores (through the unit's completion port)
    output logic                                   cmpl_valid_o,
    output elm_complete_t                          cmpl_o,
    output elm_br_mask_t                           cmpl_br_mask_o,
    input  logic                                   cmpl_take_i,
    // Store-to-load ordering: checks in M3
    input  lsu_st_chk_t    [NP-1:0]                st_chk_i,
    // Commit, branch resolution and flush (valid)
    input  elm_retire_t    [Cfg.CommitWidth-1:0]   retire_i,
    input  lsu_br_t                                br_i,
    input  logic                                   flush_i
);

  localparam int unsigned PosW = StqIdxW;
  localparam int unsigned DW = Cfg.DecodeWidth;
  localparam int unsigned CW = Cfg.CommitWidth;
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  // Drained stores kept as forwarding sources at most
  localparam int unsigned KeepMax = (N >= 16) ? 4 : 2;

  if (N < 2 || N > MaxStqEntries) begin : gen_chk_entries
    $fatal(1, "elm_stq: StqEntries must be between 2 and MaxStqEntries");
  end

  function automatic elm_stq_idx_t ptr_add(elm_stq_idx_t p, logic [2:0] k);
    logic [PosW:0] sum;
    elm_stq_idx_t r;
    sum = {1'b0, p[PosW-1:0]} + (PosW + 1)'(k);
    if (sum >= (PosW + 1)'(N)) begin
      r = {!p[PosW], PosW'(sum - (PosW + 1)'(N))};
    end else begin
      r = {p[PosW], sum[PosW-1:0]};
    end
    return r;
  endfunction

  // Entries from lo to hi (hi not included).
  function automatic logic [PosW:0] ptr_dist(elm_stq_idx_t lo, elm_stq_idx_t hi);
    return (lo[PosW] == hi[PosW]) ? (PosW + 1)'(hi[PosW-1:0] - lo[PosW-1:0]) :
        (PosW + 1)'(N) - (PosW + 1)'(lo[PosW-1:0]) + (PosW + 1)'(hi[PosW-1:0]);
  endfunction

  function automatic logic in_range(logic [PosW-1:0] pos, elm_stq_idx_t lo, elm_stq_idx_t hi);
    logic ge_lo;
    logic lt_hi;
    ge_lo = pos >= lo[PosW-1:0];
    lt_hi = pos < hi[PosW-1:0];
    return (lo[PosW] == hi[PosW]) ? (ge_lo && lt_hi) : (ge_lo || lt_hi);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  elm_stq_idx_t keep_q;
  elm_stq_idx_t head_q;
  elm_stq_idx_t cmt_q;
  elm_stq_idx_t tail_q;
  elm_stq_idx_t keep_d;
  elm_stq_idx_t head_d;
  elm_stq_idx_t cmt_d;
  elm_stq_idx_t tail_d;
  lsu_sq_entry_t [N-1:0] ent_q;
  lsu_sq_entry_t [N-1:0] ent_d;
  logic [N-1:0] ent_we;
  logic [N-1:0] valid;
  logic [N-1:0] fwd_valid;
  logic [N-1:0] committed;
  logic [N-1:0] kill;

  for (genvar i = 0; i < N; i++) begin : gen_valid
    assign valid[i] = in_range(PosW'(i), head_q, tail_q);
    assign fwd_valid[i] = in_range(PosW'(i), keep_q, tail_q);
    assign committed[i] = in_range(PosW'(i), head_q, cmt_q);
    assign kill[i] = valid[i] && !committed[i] &&
        (flush_i || lsu_killed(ent_q[i].br_mask, br_i));
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation, commit and drain
  // ---------------------------------------------------------------------------------------------
  logic [DW-1:0] alloc;
  logic [2:0] alloc_cnt;
  elm_stq_idx_t [DW-1:0] alloc_idx;
  logic commit;
  lsu_sq_entry_t head_ent;
  logic head_committed;
  logic drain;

  always_comb begin
    alloc_cnt = '0;
    for (int unsigned k = 0; k < DW; k++) begin
      alloc[k] = dis_valid_i[k] && ((dis_uop_i[k].fu == FuSt) || (dis_uop_i[k].fu == FuAmo)) &&
          !flush_i &&
          !lsu_killed(dis_uop_i[k].br_mask, br_i);
      // Rename's index (the tail plus the older stores of the group, checked below), so that
      // the branch kill gates only the write and not the entry select.
      alloc_idx[k] = dis_uop_i[k].stq_idx;
      alloc_cnt = alloc_cnt + 3'(alloc[k]);
    end
  end

  always_comb begin
    commit = 1'b0;
    for (int unsigned k = 0; k < CW; k++) begin
      commit = commit || (retire_i[k].valid && retire_i[k].is_store);
    end
  end

  // A crossing store drains as two row writes, the first row first; it leaves the queue
  // (drain event) with the second.
  logic head_hi;
  logic head_done;
  logic head_lo_acc;
  logic [RowIdxW-1:0] head_row;

  assign head_ent = ent_q[head_q[IdxW-1:0]];
  assign head_committed = head_q != cmt_q;
  assign head_hi = head_ent.split && head_ent.drain_lo;
  assign head_row = head_ent.vaddr[PageOffW-1:RowOffW] + RowIdxW'(head_hi);
  // Device stores and LR/SC/AMOs were performed at the ROB head; they leave without a D-cache
  // request.
  assign head_done = head_ent.device || head_ent.amo;
  assign dc_st_valid_o = head_committed && !head_done;
  assign head_lo_acc = head_committed && !head_done && head_ent.split && !head_ent.drain_lo &&
      dc_st_ready_i;
  assign drain = head_committed && (head_done || dc_st_ready_i) && !head_lo_acc;
  assign dc_st_req_o.paddr = {head_hi ? head_ent.paddr_hi2 : head_ent.paddr_hi, head_row,
                              {RowOffW{1'b0}}};
  assign dc_st_req_o.data = lsu_row_place2(head_ent.data, head_ent.vaddr[RowOffW-1:0], head_hi);
  assign dc_st_req_o.be = head_hi ? head_ent.mask2 : head_ent.mask;
  assign drain_evt_o.valid = drain;
  assign drain_evt_o.idx = head_q[PosW-1:0];
  assign sb_empty_o = !head_committed && dc_st_idle_i;

  // ---------------------------------------------------------------------------------------------
  // Kill: first killed entry becomes the tail
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] kill_first;
  logic [IdxW-1:0] kill_pos;
  logic kill_any;

  always_comb begin
    kill_pos = '0;
    for (int unsigned i = 0; i < N; i++) begin
      kill_first[i] = kill[i] &&
          ((PosW'(i) == cmt_q[PosW-1:0]) || !kill[(i == 0) ? (N - 1) : (i - 1)]);
      kill_pos = kill_pos | (kill_first[i] ? IdxW'(i) : '0);
    end
    kill_any = |kill;
  end

  // Drained stores stay forwarding sources in [keep, head) while the D-cache may still hold
  // them in its merge buffer, where it nacks loads to their rows instead of forwarding: a load
  // whose bytes all come from such a store takes them here without a replay. They are
  // released (keep moves to head) when the merge buffer is empty (every store it accepted is
  // in the array, so the cache answers for them), on a snoop invalidation (a line we wrote may
  // be written by another agent from then on, and a kept copy would be stale), on an A/D
  // update of the MMU accepted by the D-cache (its compare-and-swap writes a PTE word that a
  // kept store may hold, at least a cycle after the acceptance), on a flush
  // (fences, SFENCE.VMA and atomics flush or wait for the empty merge buffer), and one by one
  // beyond KeepMax. They hold queue entries (the free count includes them), so an entry is
  // never allocated while it is kept.
  always_comb begin
    keep_d = keep_q;
    if (flush_i || snoop_inv_i || ext_wr_i) begin
      keep_d = head_d;
    end else if (dc_st_idle_i) begin
      keep_d = head_q;
    end else if (drain && (ptr_dist(keep_q, head_q) == (PosW + 1)'(KeepMax))) begin
      keep_d = ptr_add(keep_q, 3'd1);
    end
  end

  always_comb begin
    head_d = ptr_add(head_q, {2'b00, drain});
    cmt_d = ptr_add(cmt_q, {2'b00, commit});
    tail_d = ptr_add(tail_q, alloc_cnt);
    if (flush_i) begin
      tail_d = cmt_d;
    end else if (kill_any) begin
      tail_d = (PosW'(kill_pos) >= cmt_q[PosW-1:0]) ? {cmt_q[PosW], PosW'(kill_pos)}
                                                    : {!cmt_q[PosW], PosW'(kill_pos)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q <= '0;
      head_q <= '0;
      cmt_q <= '0;
      tail_q <= '0;
    end else begin
      keep_q <= keep_d;
      head_q <= head_d;
      cmt_q <= cmt_d;
      tail_q <= tail_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Store data
  // ---------------------------------------------------------------------------------------------
  logic std_we;
  logic [PosW-1:0] std_pos;

  assign std_pos = std_issue_i.stq_idx[PosW-1:0];
  assign std_we = std_issue_i.valid && !flush_i &&
      !lsu_killed(std_issue_i.br_mask, br_i) && valid[std_pos[IdxW-1:0]] &&
      (ent_q[std_pos[IdxW-1:0]].rob_idx == std_issue_i.rob_idx);
  assign std_evt_o.valid = std_we;
  assign std_evt_o.idx = std_pos;

  // ---------------------------------------------------------------------------------------------
  // Completion pick: oldest store with address and data (or a fault) not yet completed
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] cmpl_req;
  logic [N-1:0] cmpl_gnt;
  lsu_sq_entry_t cmpl_ent;

  // Ordering hazard: a store must not reach the ROB before the refetch of a younger load
  // that its address check marks, or both could retire together. The check runs in the M3
  // cycle after the address is written and its marks are visible one cycle later; a marked
  // load that has already completed is then reported through the unit's port. So a store is
  // not picked in its M3 cycle, and elm_lsu takes no store completion while a refetch report
  // is pending (the report takes the port first and reaches the ROB no later than the store).
  // The pick reads registers only: it does not wait for the branch kill or the flush of the
  // cycle (a store killed in the cycle of its pick is dropped after the port's register, see
  // elm_lsu) nor for the report pick of the load queue.
  logic [N-1:0] chk_now;

  always_comb begin
    chk_now = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (st_chk_i[p].valid) begin
        chk_now[st_chk_i[p].idx[IdxW-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      cmpl_req[i] = valid[i] && !committed[i] && !ent_q[i].completed &&
          ent_q[i].addr_valid && !chk_now[i] &&
          (ent_q[i].exc_valid || (ent_q[i].device ? ent_q[i].dev_done : ent_q[i].data_valid));
    end
  end

  // Oldest requester: the queue is in program order, so it is the first requester from the
  // head (no older request in [head, i): one wide OR per position, as in the load queue's
  // picks, instead of a tree of ROB-age compares); its fields by a one-hot select.
  logic unused_cmpl_pad;

  always_comb begin
    lsu_qvec_t older;
    older = lsu_older_req(lsu_qvec_t'(cmpl_req), LsuQPosW'(head_q[PosW-1:0]));
    cmpl_gnt = cmpl_req & ~older[N-1:0];
    unused_cmpl_pad = ^older;
    cmpl_valid_o = cmpl_req != '0;
    cmpl_ent = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (cmpl_gnt[i]) begin
        cmpl_ent = cmpl_ent | ent_q[i];
      end
    end
  end
  assign cmpl_br_mask_o = cmpl_ent.br_mask;

  // Entry fields that the drain and completion outputs do not use.
  logic unused_fields;

  assign unused_fields = ^{head_ent, cmpl_ent, st_chk_i};

  always_comb begin
    cmpl_o = '0;
    cmpl_o.valid = cmpl_valid_o;
    cmpl_o.rob_idx = cmpl_ent.rob_idx;
    cmpl_o.exc_valid = cmpl_ent.exc_valid;
    cmpl_o.exc_cause = cmpl_ent.exc_cause;
    // A fault of the second page reports the address of that part of the access.
    cmpl_o.tval = cmpl_ent.exc_second ? lsu_next_row(cmpl_ent.vaddr[XLEN-1:RowOffW]) :
        cmpl_ent.vaddr;
  end

  // ---------------------------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      ent_d[i] = ent_q[i];
      ent_d[i].br_mask = lsu_mask_clear(ent_q[i].br_mask, br_i);
      for (int unsigned p = 0; p < NP; p++) begin
        if (pick_i[p].valid && pick_i[p].is_store && (pick_i[p].idx == PosW'(i))) begin
          ent_d[i].in_pipe = 1'b1;
          ent_d[i].addr_replay = 1'b0;
        end
        if (upd_i[p].valid && (upd_i[p].idx == PosW'(i)) && valid[i] &&
            (ent_q[i].rob_idx == upd_i[p].rob_idx)) begin
          ent_d[i].in_pipe = 1'b0;
          ent_d[i].addr_replay = upd_i[p].tlb_miss || upd_i[p].page2;
          ent_d[i].addr_valid = !upd_i[p].tlb_miss && !upd_i[p].page2;
          ent_d[i].exc_valid = upd_i[p].exc_valid;
          ent_d[i].exc_cause = upd_i[p].exc_cause;
          if (upd_i[p].pass2) begin
            // Second page of a page-crossing store: the first page's fields stay.
            ent_d[i].paddr_hi2 = upd_i[p].paddr_hi;
            ent_d[i].exc_second = upd_i[p].exc_valid;
          end else begin
            ent_d[i].second = upd_i[p].page2;
            ent_d[i].vaddr = upd_i[p].vaddr;
            ent_d[i].paddr_hi = upd_i[p].paddr_hi;
            ent_d[i].mask = upd_i[p].mask;
            ent_d[i].mask2 = upd_i[p].mask2;
            ent_d[i].split = upd_i[p].split;
            ent_d[i].paddr_hi2 = upd_i[p].paddr_hi2;
            ent_d[i].device = upd_i[p].device;
          end
        end
      end
      if (head_lo_acc && (head_q[PosW-1:0] == PosW'(i))) begin
        ent_d[i].drain_lo = 1'b1;
      end
      if (std_we && (std_pos == PosW'(i))) begin
        ent_d[i].data_valid = 1'b1;
        ent_d[i].data = std_issue_i.data;
      end
      if (dev_sent_i && (dev_idx_i == PosW'(i))) begin
        ent_d[i].dev_sent = 1'b1;
      end
      if (dev_done_i && (dev_idx_i == PosW'(i))) begin
        ent_d[i].dev_done = 1'b1;
        if (dev_err_i) begin
          ent_d[i].exc_valid = 1'b1;
          ent_d[i].exc_cause = ExcStoreAccess;
        end
      end
      if (cmpl_take_i && cmpl_gnt[i]) begin
        ent_d[i].completed = 1'b1;
      end
      for (int unsigned k = 0; k < DW; k++) begin
        if (alloc[k] && (alloc_idx[k][PosW-1:0] == PosW'(i))) begin
          ent_d[i] = '0;
          ent_d[i].rob_idx = dis_uop_i[k].rob_idx;
          ent_d[i].br_mask = lsu_mask_clear(dis_uop_i[k].br_mask, br_i);
          ent_d[i].size = dis_uop_i[k].mem_size;
          // An LR/SC/AMO entry only holds rs2 for the D-cache atomic port: the load queue
          // completes the uop, the entry commits with it and leaves without a D-cache write.
          ent_d[i].amo = dis_uop_i[k].fu == FuAmo;
          ent_d[i].ssit = lsu_ssit_hash(dis_uop_i[k].pc[2*SsitIdxW:1]);
          ent_d[i].completed = dis_uop_i[k].fu == FuAmo;
          // A store of x0 (source type RtNone) gets no store-data issue: its data, zero, is
          // known at dispatch.
          ent_d[i].data_valid = (dis_uop_i[k].rs2_type == RtNone);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      ent_we[i] = valid[i] && !kill[i];
      for (int unsigned k = 0; k < DW; k++) begin
        ent_we[i] = ent_we[i] || (alloc[k] && (alloc_idx[k][PosW-1:0] == PosW'(i)));
      end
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
  logic [StqIdxW:0] count;

  // Entries in use: the kept drained stores, the store buffer and the uncommitted stores.
  assign count = ptr_dist(keep_q, tail_q);
  assign free_o = (StqIdxW + 1)'(N) - count;
  assign tail_o = tail_q;
  assign head_o = head_q;
  assign cmt_o = cmt_q;
  assign entries_o = ent_q;
  assign valid_o = valid;
  assign fwd_valid_o = fwd_valid;
  assign keep_o = keep_q;

  for (genvar i = 0; i < N; i++) begin : gen_slot_req
    assign slot_req_o[i] = valid[i] && ent_q[i].addr_replay && !ent_q[i].in_pipe;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [2:0] commit_cnt;

  always_comb begin
    commit_cnt = '0;
    for (int unsigned k = 0; k < CW; k++) begin
      commit_cnt = commit_cnt + 3'(retire_i[k].valid && retire_i[k].is_store);
    end
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (StqIdxW + 1)'(alloc_cnt) <= free_o)
  else $error("elm_stq: dispatch allocates more stores than free entries");

  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_cnt <= 3'd1)
  else $error("elm_stq: more than one store committed in a cycle");

  a_commit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> ((cmt_q != tail_q) && ent_q[cmt_q[IdxW-1:0]].completed &&
                  !ent_q[cmt_q[IdxW-1:0]].exc_valid))
  else $error("elm_stq: commit of a store that is absent, incomplete or faulting");

  a_dc_st_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dc_st_valid_o && !dc_st_ready_i) |=> (dc_st_valid_o && $stable(
      dc_st_req_o
  )))
  else $error("elm_stq: D-cache store request dropped or changed while waiting");

  a_drain_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain |-> (head_ent.amo || (head_ent.addr_valid && !head_ent.exc_valid &&
                 (head_ent.device ? head_ent.dev_done : head_ent.data_valid))))
  else $error("elm_stq: store buffer drains an incomplete store");

  a_std_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (std_issue_i.valid && !flush_i && !lsu_killed(
      std_issue_i.br_mask, br_i
  )) |-> std_we)
  else $error("elm_stq: store data for a store not in the queue");

  a_kill_first_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(kill_first))
  else $error("elm_stq: killed entries are not one contiguous range");

  // The address pipes kill a store with its branch or a flush, so an address result always
  // belongs to the entry it names.
  for (genvar p = 0; p < NP; p++) begin : gen_sva_upd
    a_upd_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        upd_i[p].valid |-> (valid[upd_i[p].idx[IdxW-1:0]] &&
                            (ent_q[upd_i[p].idx[IdxW-1:0]].rob_idx == upd_i[p].rob_idx)))
    else $error("elm_stq: store address result for an entry the store does not own");
  end

  // Rename's index of each allocated store: the tail plus the stores allocated before it.
  elm_stq_idx_t [DW-1:0] cnt_idx;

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
        alloc[k] |-> (dis_uop_i[k].stq_idx == cnt_idx[k]))
    else $error("elm_stq: dispatch store-queue index differs from the queue tail");
  end

  logic [PosW:0] kept_cnt;

  assign kept_cnt = ptr_dist(keep_q, head_q);

  a_keep_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_cnt <= (PosW + 1)'(KeepMax))
  else $error("elm_stq: more drained stores kept than KeepMax");

  a_cmpl_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cmpl_gnt))
  else $error("elm_stq: completion pick not one-hot");

  a_cmpl_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_take_i |-> cmpl_valid_o)
  else $error("elm_stq: completion taken without a request");
`endif

endmodule
