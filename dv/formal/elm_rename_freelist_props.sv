// elm_rename_freelist_props: properties of the rename free list, bound into
// elm_rename_freelist (elm_rename_freelist_props_bind.sv) to see its buffer and pointers.
// With FORMAL (SymbiYosys, elm_rename_freelist.sby) each property is an immediate assertion
// and the rules of the rename unit are assumptions; otherwise (Verilator) both are concurrent
// assertions, so a simulation also checks that the rename unit keeps the rules.
// Rules of the environment (the rename unit):
//   r_push_held  a pushed old_pdst is held by the committed map: it is not in the buffer,
//                except at a position an earlier push of the same cycle retires
//   r_push_uniq  the registers pushed in one cycle differ
//   r_push_cnt   no more pushes than registers in flight (popped, not retired)
//   r_pop_cnt    no more pops than free registers; no pop with a restore or flush
//   r_restore    a restored checkpoint head lies between the committed head and the head
// Properties:
//   p_distinct   no physical register is twice in the buffer, so none is allocated twice
//   p_range      every buffer entry is a register number below FirstPreg + Entries
//   p_count      free count + registers in flight == Entries, and the tail equals the
//                committed head with the wrap bit inverted (free count consistent)
//   p_idx        every pointer index is below Entries
module elm_rename_freelist_props
  import elm_pkg::*;
#(
    parameter int unsigned Entries = 96,
    parameter int unsigned FirstPreg = 32,
    parameter int unsigned NumPop = 4,
    parameter int unsigned NumPush = 4,
    parameter int unsigned NumCkpt = 8,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned PtrW = IdxW + 1,
    localparam int unsigned CntW = $clog2(Entries + 1),
    localparam int unsigned PopCntW = $clog2(NumPop + 1),
    localparam int unsigned CkptIdxW = (NumCkpt > 1) ? $clog2(NumCkpt) : 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // ports of the free list
    input logic      [       CntW-1:0]   free_cnt_o,
    input logic      [    PopCntW-1:0]   pop_cnt_i,
    input logic                          ckpt_take_i,
    input logic                          restore_i,
    input logic      [   CkptIdxW-1:0]   restore_idx_i,
    input logic                          flush_i,
    input logic      [    NumPush-1:0]   push_en_i,
    input elm_preg_t [    NumPush-1:0]   push_preg_i,
    // state of the free list
    input elm_preg_t [    Entries-1:0]   entry_q,
    input logic      [       PtrW-1:0]   head_q,
    input logic      [       PtrW-1:0]   commit_head_q,
    input logic      [       PtrW-1:0]   tail_q,
    input logic      [NumCkpt-1:0][PtrW-1:0] ckpt_head_q
);

  typedef logic [PtrW-1:0] ptr_t;
  localparam int unsigned DistW = PtrW + 1;

  // Entries from a to b (b not older than a), on wrap-bit pointers
  function automatic logic [DistW-1:0] ptr_dist(ptr_t a, ptr_t b);
    if (a[IdxW] == b[IdxW]) return DistW'(b[IdxW-1:0]) - DistW'(a[IdxW-1:0]);
    return DistW'(Entries) - DistW'(a[IdxW-1:0]) + DistW'(b[IdxW-1:0]);
  endfunction

  // Buffer position of the committed head plus o
  function automatic int unsigned pos(int unsigned o);
    int unsigned p = int'(commit_head_q[IdxW-1:0]) + o;
    return (p >= Entries) ? p - Entries : p;
  endfunction

  // Push offsets (compacted) and count
  int unsigned push_ofs[NumPush];
  int unsigned push_cnt;
  always_comb begin
    push_cnt = 0;
    for (int unsigned p = 0; p < NumPush; p++) begin
      push_ofs[p] = push_cnt;
      push_cnt += 32'(push_en_i[p]);
    end
  end

  logic r_push_held, r_push_uniq, r_push_cnt, r_pop_cnt, r_restore;
  logic p_distinct, p_range, p_count, p_idx;

  // position e already holds the register of an earlier push of this cycle (its offset is
  // below ofs): positions pos(0) .. pos(ofs - 1)
  function automatic logic retired_before(int unsigned e, int unsigned ofs);
    logic r = 1'b0;
    for (int unsigned o = 0; o < NumPush; o++) begin
      if (o < ofs && pos(o) == e) r = 1'b1;
    end
    return r;
  endfunction

  always_comb begin
    r_push_held = 1'b1;
    r_push_uniq = 1'b1;
    for (int unsigned p = 0; p < NumPush; p++) begin
      if (push_en_i[p]) begin
        if (32'(push_preg_i[p]) >= FirstPreg + Entries) r_push_held = 1'b0;
        for (int unsigned e = 0; e < Entries; e++) begin
          if (!retired_before(e, push_ofs[p]) && entry_q[e] == push_preg_i[p]) begin
            r_push_held = 1'b0;
          end
        end
        for (int unsigned q = 0; q < p; q++) begin
          if (push_en_i[q] && push_preg_i[q] == push_preg_i[p]) r_push_uniq = 1'b0;
        end
      end
    end
  end

  assign r_push_cnt = push_cnt <= 32'(ptr_dist(commit_head_q, head_q));
  assign r_pop_cnt = (32'(pop_cnt_i) <= 32'(free_cnt_o)) &&
      (!(restore_i || flush_i) || (pop_cnt_i == '0 && !ckpt_take_i));
  // the restored head: not older than the committed head after this cycle's retirements
  assign r_restore = !restore_i || flush_i ||
      (32'(ptr_dist(commit_head_q, ckpt_head_q[restore_idx_i])) >= push_cnt &&
       ptr_dist(commit_head_q, ckpt_head_q[restore_idx_i]) <= ptr_dist(commit_head_q, head_q) &&
       32'(ckpt_head_q[restore_idx_i][IdxW-1:0]) < Entries);

  always_comb begin
    p_distinct = 1'b1;
    p_range = 1'b1;
    for (int unsigned a = 0; a < Entries; a++) begin
      if (32'(entry_q[a]) >= FirstPreg + Entries) p_range = 1'b0;
      for (int unsigned b = a + 1; b < Entries; b++) begin
        if (entry_q[a] == entry_q[b]) p_distinct = 1'b0;
      end
    end
  end

  assign p_count = (32'(free_cnt_o) + 32'(ptr_dist(commit_head_q, head_q)) == Entries) &&
      (tail_q == {~commit_head_q[IdxW], commit_head_q[IdxW-1:0]});
  assign p_idx = (32'(head_q[IdxW-1:0]) < Entries) && (32'(tail_q[IdxW-1:0]) < Entries) &&
      (32'(commit_head_q[IdxW-1:0]) < Entries);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (r_push_held);
      assume (r_push_uniq);
      assume (r_push_cnt);
      assume (r_pop_cnt);
      assume (r_restore);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_distinct);
      assert (p_range);
      assert (p_count);
      assert (p_idx);
    end
  end
`else
  r_push_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_push_held)
  else $error("elm_rename_freelist_props: a pushed register is already free or in flight");
  r_push_uniq_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_push_uniq)
  else $error("elm_rename_freelist_props: one register pushed twice in a cycle");
  r_push_cnt_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_push_cnt)
  else $error("elm_rename_freelist_props: more pushes than registers in flight");
  r_pop_cnt_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_pop_cnt)
  else $error("elm_rename_freelist_props: pops beyond the free count or with a restore");
  r_restore_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_restore)
  else $error("elm_rename_freelist_props: restore to a head outside the in-flight window");
  p_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_distinct)
  else $error("elm_rename_freelist_props: a register is twice in the free list");
  p_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_range)
  else $error("elm_rename_freelist_props: a free-list entry is out of range");
  p_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count)
  else $error("elm_rename_freelist_props: free count inconsistent with the pointers");
  p_idx_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_idx)
  else $error("elm_rename_freelist_props: pointer index out of range");
`endif

endmodule
