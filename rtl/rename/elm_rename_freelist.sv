// elm_rename_freelist: circular free list of the physical registers of one class.
// Entries = physical registers - 32: every register not held by the committed map table is
// in the buffer. Three pointers with a wrap bit: head (next register rename pops), the
// committed head (the oldest register popped by a uop that has not retired) and the tail
// (where retirement pushes each old_pdst). Pops and retirements both run in program order,
// so the committed head passes exactly the registers the retiring uops took and
// tail - committed head stays equal to Entries: a commit flush restores the head to the
// committed head and a checkpoint restore to the head saved with the checkpoint, with no
// search. Latency: pop data is read combinationally from head .. head + NumPop - 1 in D1;
// pointer updates at the clock edge. Free count is registered state (tail - head).
module elm_rename_freelist
  import elm_pkg::*;
#(
    parameter int unsigned Entries = 96,
    parameter int unsigned FirstPreg = 32,  // reset contents FirstPreg .. FirstPreg+Entries-1
    parameter int unsigned NumPop = 4,
    parameter int unsigned NumPush = 4,
    parameter int unsigned NumCkpt = 8,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned PtrW = IdxW + 1,  // [IdxW] is the wrap bit
    localparam int unsigned CntW = $clog2(Entries + 1),
    localparam int unsigned PopCntW = $clog2(NumPop + 1),
    localparam int unsigned CkptIdxW = (NumCkpt > 1) ? $clog2(NumCkpt) : 1
) (
    // Clock and reset
    input  logic                                clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // D1 allocation: the next NumPop free registers in order, pop_cnt_i of them taken
    output elm_preg_t [NumPop-1:0]              pop_preg_o,
    output logic      [CntW-1:0]                free_cnt_o,
    input  logic      [PopCntW-1:0]             pop_cnt_i,
    // Checkpoint take: save the head after the first ckpt_pop_cnt_i pops of this cycle
    input  logic                                ckpt_take_i,
    input  logic      [CkptIdxW-1:0]            ckpt_idx_i,
    input  logic      [PopCntW-1:0]             ckpt_pop_cnt_i,
    // Mispredict: head back to a checkpoint; commit flush: head back to the committed head
    input  logic                                restore_i,
    input  logic      [CkptIdxW-1:0]            restore_idx_i,
    input  logic                                flush_i,
    // Retirement: old_pdst of each retiring allocation, in program order (any slots)
    input  logic      [NumPush-1:0]             push_en_i,
    input  elm_preg_t [NumPush-1:0]             push_preg_i
);

  if (Entries < NumPop) begin : gen_chk_entries
    $fatal(1, "elm_rename_freelist: Entries must be at least NumPop");
  end
  if (FirstPreg + Entries > MaxPhysRegs) begin : gen_chk_range
    $fatal(1, "elm_rename_freelist: register numbers exceed MaxPhysRegs");
  end

  typedef logic [PtrW-1:0] ptr_t;

  // Pointer plus a small count, wrapping by compare (Entries need not be a power of two)
  function automatic ptr_t ptr_add(ptr_t p, logic [IdxW:0] n);
    logic [IdxW+1:0] sum;
    ptr_t r;
    sum = {2'b00, p[IdxW-1:0]} + {1'b0, n};
    if (sum >= (IdxW + 2)'(Entries)) begin
      r = {~p[IdxW], IdxW'(sum - (IdxW + 2)'(Entries))};
    end else begin
      r = {p[IdxW], sum[IdxW-1:0]};
    end
    return r;
  endfunction

  // Number of entries from a to b (b not older than a)
  function automatic logic [CntW-1:0] ptr_dist(ptr_t a, ptr_t b);
    logic [CntW-1:0] d;
    if (a[IdxW] == b[IdxW]) begin
      d = CntW'({2'b00, b[IdxW-1:0]} - {2'b00, a[IdxW-1:0]});
    end else begin
      d = CntW'((IdxW + 2)'(Entries) - {2'b00, a[IdxW-1:0]} + {2'b00, b[IdxW-1:0]});
    end
    return d;
  endfunction

  // Entry index of a pointer plus a small count
  function automatic logic [IdxW-1:0] idx_add(logic [IdxW-1:0] i, logic [IdxW:0] n);
    logic [IdxW+1:0] sum;
    sum = {2'b00, i} + {1'b0, n};
    if (sum >= (IdxW + 2)'(Entries)) begin
      sum = sum - (IdxW + 2)'(Entries);
    end
    return sum[IdxW-1:0];
  endfunction

  elm_preg_t [Entries-1:0] entry_q;
  ptr_t                    head_q;
  ptr_t                    commit_head_q;
  ptr_t                    tail_q;
  ptr_t    [NumCkpt-1:0]   ckpt_head_q;

  // -----------------------------------------------------------------------------------------
  // Pop side
  // -----------------------------------------------------------------------------------------
  for (genvar k = 0; k < NumPop; k++) begin : gen_pop
    assign pop_preg_o[k] = entry_q[idx_add(head_q[IdxW-1:0], (IdxW+1)'(k))];
  end

  assign free_cnt_o = ptr_dist(head_q, tail_q);

  // -----------------------------------------------------------------------------------------
  // Push side: compacted to consecutive positions from the tail
  // -----------------------------------------------------------------------------------------
  localparam int unsigned PushCntW = $clog2(NumPush + 1);

  logic [NumPush-1:0][PushCntW-1:0] push_ofs;  // enabled pushes before this one
  logic [PushCntW-1:0]              push_cnt;
  logic [NumPush-1:0][IdxW-1:0]     push_idx;

  always_comb begin
    push_cnt = '0;
    for (int unsigned p = 0; p < NumPush; p++) begin
      push_ofs[p] = push_cnt;
      push_cnt = push_cnt + PushCntW'(push_en_i[p]);
    end
  end

  for (genvar p = 0; p < NumPush; p++) begin : gen_push
    assign push_idx[p] = idx_add(tail_q[IdxW-1:0], (IdxW + 1)'(push_ofs[p]));
  end

  // Each entry takes the push aimed at it (at most one per entry per cycle)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        entry_q[e] <= PregW'(FirstPreg + e);
      end
    end else begin
      for (int unsigned p = 0; p < NumPush; p++) begin
        if (push_en_i[p]) begin
          entry_q[push_idx[p]] <= push_preg_i[p];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Pointers
  // -----------------------------------------------------------------------------------------
  ptr_t commit_head_d;
  ptr_t head_d;
  ptr_t tail_d;

  // A retiring uop frees its old_pdst and commits the register it popped: both pointers
  // move by the same count
  assign commit_head_d = ptr_add(commit_head_q, (IdxW + 1)'(push_cnt));
  assign tail_d = ptr_add(tail_q, (IdxW + 1)'(push_cnt));

  always_comb begin
    if (flush_i) begin
      head_d = commit_head_d;
    end else if (restore_i) begin
      head_d = ckpt_head_q[restore_idx_i];
    end else begin
      head_d = ptr_add(head_q, (IdxW + 1)'(pop_cnt_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      commit_head_q <= '0;
      tail_q <= {1'b1, IdxW'(0)};
    end else begin
      head_q <= head_d;
      commit_head_q <= commit_head_d;
      tail_q <= tail_d;
    end
  end

  // Checkpointed heads: datapath, valid only while the checkpoint is allocated
  always_ff @(posedge clk_i) begin
    if (ckpt_take_i) begin
      ckpt_head_q[ckpt_idx_i] <= ptr_add(head_q, (IdxW + 1)'(ckpt_pop_cnt_i));
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Conservation: free (tail - head) plus in flight (head - committed head) is always the
  // whole buffer; with the committed map that accounts for every physical register
  a_conservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(ptr_dist(
      commit_head_q, head_q
  )) + 32'(ptr_dist(
      head_q, tail_q
  )) == Entries) && (tail_q == {~commit_head_q[IdxW], commit_head_q[IdxW-1:0]}))
  else $error("elm_rename_freelist: free + in-flight count is not Entries");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_i && !restore_i |-> (32'(pop_cnt_i) <= 32'(free_cnt_o)))
  else $error("elm_rename_freelist: more registers popped than free");

  a_ckpt_pop_le_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ckpt_take_i |-> (ckpt_pop_cnt_i <= pop_cnt_i))
  else $error("elm_rename_freelist: checkpoint head beyond this cycle's pops");

  a_no_pop_on_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flush_i || restore_i) |-> (pop_cnt_i == '0) && !ckpt_take_i)
  else $error("elm_rename_freelist: pop in a restore cycle");

  a_idx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(head_q[IdxW-1:0]) < Entries) && (32'(tail_q[IdxW-1:0]) < Entries) &&
      (32'(commit_head_q[IdxW-1:0]) < Entries))
  else $error("elm_rename_freelist: pointer index out of range");
`endif

endmodule
