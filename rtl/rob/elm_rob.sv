// elm_rob: reorder buffer. Cfg.RobEntries entries in a circular queue with wrap-bit indices
// (the index wraps by compare with RobEntries - 1, no modulo), split into Cfg.DecodeWidth
// banks by the low index bits so that a dispatch group and a retirement group each use one
// write or read port per bank.
// Dispatch (D2): valid slots are contiguous from 0 and take tail_o + slot; free_o is the free
// count at the start of the cycle (it does not include this cycle's dispatch or retirement),
// so a group of n uops may dispatch when n <= free_o.
// Completion: complete_i[p] is accepted only for an allocated entry (head <= idx < tail) not
// killed by this cycle's mispredict; it is visible on head_o from the next cycle.
// Head: head_o/head_valid_o show the CommitWidth oldest entries combinationally from the
// registers; retire_cnt_i of them leave at the end of the cycle. tval is kept once, for the
// oldest excepting entry, and shown on every head slot.
// Mispredict (br_update_i): the tail moves behind the branch and the entries younger than the
// branch are hidden from head_o in the same cycle. Flush (flush_i): the ROB is empty in the
// next cycle; a dispatch in a flush or mispredict cycle is dropped.
module elm_rob
  import elm_isa_pkg::*;
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg         = ElmCfgApplication,
    parameter int unsigned NumComplete = elm_complete_ports(Cfg)
) (
    // Clock and reset
    input  logic                                   clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Dispatch: valid slots are contiguous from 0 and take tail_o, tail_o + 1, ...
    input  elm_uop_t       [Cfg.DecodeWidth-1:0]   dis_uop_i,
    input  logic           [Cfg.DecodeWidth-1:0]   dis_valid_i,
    output elm_rob_idx_t                           tail_o,
    output logic           [RobIdxW:0]             free_o,
    // Completion
    input  elm_complete_t  [NumComplete-1:0]       complete_i,
    // Head entries to the commit unit; retire_cnt_i oldest entries leave this cycle
    output elm_rob_entry_t [Cfg.CommitWidth-1:0]   head_o,
    output logic           [Cfg.CommitWidth-1:0]   head_valid_o,
    output elm_rob_idx_t                           head_idx_o,
    input  logic           [2:0]                   retire_cnt_i,
    // Mispredict (tail rolls back behind the branch) and commit flush (empties the ROB)
    input  elm_br_update_t                         br_update_i,
    input  elm_flush_t                             flush_i
);

  localparam int unsigned NumBanks = Cfg.DecodeWidth;
  localparam int unsigned CommitW = Cfg.CommitWidth;
  localparam int unsigned Entries = Cfg.RobEntries;
  localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned Rows = Entries / NumBanks;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned DisCntW = $clog2(NumBanks + 1);
  localparam logic [RobIdxW:0] NumEntries = (RobIdxW + 1)'(Entries);
  localparam logic [RowW-1:0] LastRow = RowW'(Rows - 1);

  // ---------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------
  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_rob: configuration does not fit the shared struct widths");
  end
  if ((NumBanks < 2) || ((NumBanks & (NumBanks - 1)) != 0)) begin : gen_chk_width
    $fatal(1, "elm_rob: DecodeWidth must be a power of two, at least 2");
  end
  if (CommitW > NumBanks) begin : gen_chk_commit
    $fatal(1, "elm_rob: CommitWidth must not exceed DecodeWidth (one read port per bank)");
  end
  if ((Entries % NumBanks) != 0) begin : gen_chk_entries
    $fatal(1, "elm_rob: RobEntries must be a multiple of DecodeWidth");
  end
  if (RowW + BankW > RobIdxW) begin : gen_chk_idx
    $fatal(1, "elm_rob: RobEntries exceeds the index width");
  end

  // ---------------------------------------------------------------------------------------
  // Index arithmetic on wrap-bit indices; n is at most 4, so one compare corrects the wrap.
  // ---------------------------------------------------------------------------------------
  function automatic elm_rob_idx_t rob_add(elm_rob_idx_t a, logic [2:0] n);
    logic [RobIdxW:0] sum;
    sum = {1'b0, a[RobIdxW-1:0]} + (RobIdxW + 1)'(n);
    if (sum >= NumEntries) begin
      sum = sum - NumEntries;
      return {~a[RobIdxW], sum[RobIdxW-1:0]};
    end
    return {a[RobIdxW], sum[RobIdxW-1:0]};
  endfunction

  // Number of entries from a (included) to b (excluded), b not older than a.
  function automatic logic [RobIdxW:0] rob_dist(elm_rob_idx_t a, elm_rob_idx_t b);
    logic [RobIdxW:0] d;
    d = {1'b0, b[RobIdxW-1:0]} - {1'b0, a[RobIdxW-1:0]};
    if (a[RobIdxW] != b[RobIdxW]) begin
      d = d + NumEntries;
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------------------
  elm_rob_idx_t                  head_q;
  elm_rob_idx_t                  head_d;
  elm_rob_idx_t                  tail_q;
  elm_rob_idx_t                  tail_d;
  logic         [RobIdxW:0]      count;
  logic         [DisCntW-1:0]    dis_cnt;
  logic                          mispredict;
  logic                          dis_accept;
  logic         [BankW-1:0]      head_bank;
  logic         [RowW-1:0]       head_row;
  logic         [RowW-1:0]       head_row_inc;
  logic         [BankW-1:0]      tail_bank;
  logic         [RowW-1:0]       tail_row;
  logic         [RowW-1:0]       tail_row_inc;

  assign mispredict = br_update_i.valid && br_update_i.mispredict;

  // Only the valid bit of the flush and the kill fields of the branch update are used here.
  logic unused_inputs;
  assign unused_inputs = ^{flush_i.pc, br_update_i.ckpt, br_update_i.taken,
                           br_update_i.target, br_update_i.pc, br_update_i.is_rvc,
                           br_update_i.cf};
  // Every uop dispatched in a mispredict cycle is younger than the branch: drop the group.
  assign dis_accept = !flush_i.valid && !mispredict;

  elm_popcount #(
      .Width(NumBanks)
  ) u_dis_cnt (
      .in_i (dis_valid_i),
      .cnt_o(dis_cnt)
  );

  assign count  = rob_dist(head_q, tail_q);
  assign free_o = NumEntries - count;

  assign tail_o     = tail_q;
  assign head_idx_o = head_q;

  always_comb begin
    head_d = rob_add(head_q, retire_cnt_i);
    tail_d = tail_q;
    if (flush_i.valid) begin
      tail_d = head_d;
    end else if (mispredict) begin
      tail_d = rob_add(br_update_i.rob_idx, 3'd1);
    end else if (dis_accept) begin
      tail_d = rob_add(tail_q, 3'(dis_cnt));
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

  // Bank and row of the head and tail; the row after the last one wraps to row 0.
  assign head_bank    = head_q[BankW-1:0];
  assign head_row     = head_q[RowW+BankW-1:BankW];
  assign head_row_inc = (head_row == LastRow) ? '0 : head_row + RowW'(1);
  assign tail_bank    = tail_q[BankW-1:0];
  assign tail_row     = tail_q[RowW+BankW-1:BankW];
  assign tail_row_inc = (tail_row == LastRow) ? '0 : tail_row + RowW'(1);

  // ---------------------------------------------------------------------------------------
  // Completion acceptance: only allocated entries that this cycle's mispredict does not kill
  // (a killed uop may still complete in the cycle after the mispredict).
  // ---------------------------------------------------------------------------------------
  logic [NumComplete-1:0] cpl_accept;

  for (genvar p = 0; p < NumComplete; p++) begin : gen_cpl
    elm_rob_idx_t idx;
    assign idx = complete_i[p].rob_idx;
    // An allocated entry is at distance 0 .. count-1 from the head; a distance compare (not
    // an age compare with the tail) also accepts the head of a full ROB, whose index equals
    // the tail's but for the wrap bit.
    assign cpl_accept[p] = complete_i[p].valid && !flush_i.valid &&
        (rob_dist(head_q, idx) < count) &&
        !(mispredict && elm_rob_older(br_update_i.rob_idx, idx));
  end

  // ---------------------------------------------------------------------------------------
  // Banks: bank b takes dispatch slot (b - tail_bank) mod W and serves head slot
  // (b - head_bank) mod W; that entry is in the head (tail) row when b is not below the head
  // (tail) bank, else in the next row.
  // ---------------------------------------------------------------------------------------
  elm_rob_entry_t [NumBanks-1:0] bank_entry;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic [BankW-1:0] dis_slot;
    logic [RowW-1:0]  dis_row;
    logic [RowW-1:0]  rd_row;

    assign dis_slot = BankW'(b) - tail_bank;
    // The last bank is never below the head or tail bank.
    if (b == NumBanks - 1) begin : gen_last
      assign dis_row = tail_row;
      assign rd_row  = head_row;
    end else begin : gen_other
      assign dis_row = (tail_bank > BankW'(b)) ? tail_row_inc : tail_row;
      assign rd_row  = (head_bank > BankW'(b)) ? head_row_inc : head_row;
    end

    elm_rob_bank #(
        .Rows       (Rows),
        .NumBanks   (NumBanks),
        .Bank       (b),
        .NumComplete(NumComplete)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .dis_we_i    (dis_accept && dis_valid_i[dis_slot]),
        .dis_row_i   (dis_row),
        .dis_uop_i   (dis_uop_i[dis_slot]),
        .cpl_accept_i(cpl_accept),
        .complete_i  (complete_i),
        .rd_row_i    (rd_row),
        .rd_entry_o  (bank_entry[b])
    );
  end

  // ---------------------------------------------------------------------------------------
  // tval of the oldest excepting entry
  // ---------------------------------------------------------------------------------------
  logic                    tval_valid_q;
  logic                    tval_valid_d;
  elm_rob_idx_t            tval_idx_q;
  elm_rob_idx_t            tval_idx_d;
  logic         [63:0]     tval_q;
  logic         [63:0]     tval_d;
  logic                    tval_alive;
  logic                    cpl_exc_v;
  elm_rob_idx_t            cpl_exc_idx;
  logic         [63:0]     cpl_exc_tval;
  logic                    dis_exc_v;
  elm_rob_idx_t            dis_exc_idx;
  logic         [63:0]     dis_exc_tval;

  // Oldest accepted completion with an exception (ports in any order; on equal indices the
  // lower port). The age order of every pair of ports comes from the indices alone, in
  // parallel with the acceptance, and so does each port's order against the holder: the
  // selection is one AND across the ports and a one-hot select, not a chain of compares.
  logic [NumComplete-1:0]                  cpl_exc_cand;
  logic [NumComplete-1:0]                  cpl_exc_win;
  logic [NumComplete-1:0]                  cpl_older_holder;
  logic [NumComplete-1:0][NumComplete-1:0] cpl_before;  // [p][q]: port p goes before port q
  logic                                    cpl_exc_older;

  for (genvar p = 0; p < NumComplete; p++) begin : gen_cpl_exc
    for (genvar q = 0; q < NumComplete; q++) begin : gen_pair
      if (p == q) begin : gen_self
        assign cpl_before[p][q] = 1'b1;
      end else if (p < q) begin : gen_lower
        assign cpl_before[p][q] = !elm_rob_older(complete_i[q].rob_idx, complete_i[p].rob_idx);
      end else begin : gen_higher
        assign cpl_before[p][q] = elm_rob_older(complete_i[p].rob_idx, complete_i[q].rob_idx);
      end
    end
    assign cpl_exc_cand[p]     = cpl_accept[p] && complete_i[p].exc_valid;
    assign cpl_exc_win[p]      = cpl_exc_cand[p] && (&(~cpl_exc_cand | cpl_before[p]));
    assign cpl_older_holder[p] = elm_rob_older(complete_i[p].rob_idx, tval_idx_q);
  end

  always_comb begin
    cpl_exc_idx  = '0;
    cpl_exc_tval = '0;
    for (int p = 0; p < NumComplete; p++) begin
      cpl_exc_idx  = cpl_exc_idx | ({$bits(elm_rob_idx_t){cpl_exc_win[p]}} &
          complete_i[p].rob_idx);
      cpl_exc_tval = cpl_exc_tval | ({64{cpl_exc_win[p]}} & complete_i[p].tval);
    end
  end

  assign cpl_exc_v     = |cpl_exc_cand;
  assign cpl_exc_older = |(cpl_exc_win & cpl_older_holder);

  // Oldest dispatch slot with a decode-time exception and its tval: the faulting fetch
  // address (pc, or pc + 2 when the second parcel faulted), the instruction for an illegal
  // instruction, pc for a breakpoint, zero otherwise (environment calls).
  always_comb begin
    dis_exc_v    = 1'b0;
    dis_exc_idx  = '0;
    dis_exc_tval = '0;
    for (int s = NumBanks - 1; s >= 0; s--) begin
      if (dis_valid_i[s] && dis_uop_i[s].exc_valid) begin
        dis_exc_v   = 1'b1;
        dis_exc_idx = rob_add(tail_q, 3'(s));
        unique case (dis_uop_i[s].exc_cause)
          ExcInstrMisaligned, ExcInstrAccess, ExcInstrPage: begin
            dis_exc_tval =
                elm_pc_sext(dis_uop_i[s].exc_hi ? dis_uop_i[s].pc + PcW'(2) : dis_uop_i[s].pc);
          end
          ExcIllegalInstr: dis_exc_tval = {32'd0, dis_uop_i[s].raw};
          ExcBreakpoint:   dis_exc_tval = elm_pc_sext(dis_uop_i[s].pc);
          default:         dis_exc_tval = '0;
        endcase
      end
    end
  end

  // The holder dies with a mispredict older than it; an older completion replaces it; a
  // dispatch is younger than every allocated entry, so it only fills an empty holder.
  assign tval_alive = tval_valid_q && !(mispredict && elm_rob_older(
      br_update_i.rob_idx, tval_idx_q
  ));

  always_comb begin
    tval_valid_d = tval_alive;
    tval_idx_d   = tval_idx_q;
    tval_d       = tval_q;
    if (flush_i.valid) begin
      tval_valid_d = 1'b0;
    end else if (cpl_exc_v && (!tval_alive || cpl_exc_older)) begin
      tval_valid_d = 1'b1;
      tval_idx_d   = cpl_exc_idx;
      tval_d       = cpl_exc_tval;
    end else if (!tval_alive && dis_accept && dis_exc_v) begin
      tval_valid_d = 1'b1;
      tval_idx_d   = dis_exc_idx;
      tval_d       = dis_exc_tval;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tval_valid_q <= 1'b0;
    end else begin
      tval_valid_q <= tval_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tval_valid_d && ((tval_idx_d != tval_idx_q) || !tval_valid_q)) begin
      tval_idx_q <= tval_idx_d;
      tval_q     <= tval_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Head window: slot k reads bank (head_bank + k) mod W. Entries younger than a mispredict
  // of this cycle are hidden, so the commit unit never retires a killed entry.
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < CommitW; k++) begin : gen_head
    logic [BankW-1:0] bank;
    elm_rob_idx_t     idx;

    assign bank = head_bank + BankW'(k);
    assign idx  = rob_add(head_q, 3'(k));

    always_comb begin
      head_o[k]      = bank_entry[bank];
      head_o[k].tval = tval_q;
    end

    assign head_valid_o[k] = (count > (RobIdxW + 1)'(k)) && !flush_i.valid &&
        !(mispredict && elm_rob_older(
        br_update_i.rob_idx, idx
    ));
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [2:0] head_valid_cnt;

  always_comb begin
    head_valid_cnt = '0;
    for (int k = 0; k < CommitW; k++) begin
      head_valid_cnt = head_valid_cnt + 3'(head_valid_o[k]);
    end
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= NumEntries)
  else $error("elm_rob: occupancy out of range");

  a_dis_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dis_accept |-> ((RobIdxW + 1)'(dis_cnt) <= free_o))
  else $error("elm_rob: dispatch beyond the free count");

  a_dis_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((dis_valid_i & (dis_valid_i + NumBanks'(1))) == '0))
  else $error("elm_rob: dispatch slots not contiguous from slot 0");

  a_retire_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_cnt_i <= head_valid_cnt)
  else $error("elm_rob: retirement beyond the valid head entries");

  a_retire_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |-> retire_cnt_i == '0)
  else $error("elm_rob: retirement in a flush cycle");

  a_empty_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |=> count == '0)
  else $error("elm_rob: not empty after a flush");

  a_mispredict_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mispredict && !flush_i.valid |->
      !elm_rob_older(
      br_update_i.rob_idx, head_q
  ) && elm_rob_older(
      br_update_i.rob_idx, tail_q
  ))
  else $error("elm_rob: mispredicting branch not in the ROB");

  a_cpl_exc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      cpl_exc_win
  ) && (cpl_exc_v == (cpl_exc_win != '0)))
  else $error("elm_rob: oldest excepting completion not selected exactly once");

  for (genvar s = 0; s < NumBanks; s++) begin : gen_chk_dis_idx
    a_dis_idx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dis_accept && dis_valid_i[s] |-> dis_uop_i[s].rob_idx == rob_add(
        tail_q, 3'(s)
    ))
    else $error("elm_rob: dispatch slot %0d with a wrong rob_idx", s);
  end
`endif

endmodule
