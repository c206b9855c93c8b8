// elm_lsu_forward: M1 store-queue search of one load (combinational).
// Compares the load's untranslated row (address bits [11:4]) and byte mask with every store
// that is older than the load (in [head_i, load stq_idx): the queue's keep pointer, so that
// the drained stores it keeps are candidates too) and has its address: in the queue,
// or being written by an address pipe in this cycle (bypass, so that a store whose address
// arrives while the load is in M1 is not missed). Device and faulting stores never forward.
// Finds the youngest such store by parallel priority (the highest position below the load's
// store tail, else the highest position above it), and whether another candidate exists or
// covers bytes the youngest does not (bytes from two stores). M2 confirms the youngest with
// the full physical compare. A store that crosses into the next row is also compared with
// that row (its first row one below the load's row) and reports which of its rows matched.
// Latency: combinational, two 8-bit compares, a mask AND and two leading-zero counts.
module elm_lsu_forward
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned N = Cfg.StqEntries,
    localparam int unsigned NP = Cfg.NumAddrPipes
) (
    // Store queue
    input  lsu_sq_entry_t [N-1:0]          entries_i,
    input  logic          [N-1:0]          valid_i,
    input  elm_stq_idx_t                   head_i,
    input  lsu_sq_upd_t   [NP-1:0]         bypass_i,    // store addresses written this cycle
    // Load
    input  elm_stq_idx_t                   ld_stq_idx_i,
    input  logic          [RowIdxW-1:0]    ld_row_i,
    input  lsu_mask_t                      ld_mask_i,
    // Result
    output lsu_fwd_t                       fwd_o
);

  localparam int unsigned PosW = StqIdxW;
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  function automatic logic in_range(logic [PosW-1:0] pos, elm_stq_idx_t lo, elm_stq_idx_t hi);
    logic ge_lo;
    logic lt_hi;
    ge_lo = pos >= lo[PosW-1:0];
    lt_hi = pos < hi[PosW-1:0];
    return (lo[PosW] == hi[PosW]) ? (ge_lo && lt_hi) : (ge_lo || lt_hi);
  endfunction

  logic [N-1:0] cand;
  logic [N-1:0] below;       // position below the load's store tail
  logic [N-1:0] half2;       // the candidate overlaps with its second row
  lsu_mask_t [N-1:0] cmask;  // candidate byte mask in the load's row
  logic [RowIdxW-1:0] ld_row_m1;

  assign ld_row_m1 = ld_row_i - RowIdxW'(1);

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      logic q_ok;
      logic q_h1;
      logic q_h2;
      logic b_h1;
      logic b_h2;
      logic b_sel;
      lsu_mask_t b_mask;
      lsu_mask_t b_mask2;
      q_ok = entries_i[i].addr_valid && !entries_i[i].device && !entries_i[i].exc_valid;
      q_h1 = q_ok && (entries_i[i].vaddr[PageOffW-1:RowOffW] == ld_row_i) &&
          ((entries_i[i].mask & ld_mask_i) != '0);
      q_h2 = q_ok && entries_i[i].split &&
          (entries_i[i].vaddr[PageOffW-1:RowOffW] == ld_row_m1) &&
          ((entries_i[i].mask2 & ld_mask_i) != '0);
      b_h1 = 1'b0;
      b_h2 = 1'b0;
      b_sel = 1'b0;
      b_mask = '0;
      b_mask2 = '0;
      for (int unsigned p = 0; p < NP; p++) begin
        // A page-crossing store's first pass leaves its address incomplete (no candidate).
        if (bypass_i[p].valid && !bypass_i[p].tlb_miss && !bypass_i[p].page2 &&
            (bypass_i[p].idx == PosW'(i))) begin
          // Same exclusions as the queue path: M2 would drop such a youngest candidate and the
          // load would skip an older overlapping store.
          b_sel = 1'b1;
          b_mask = bypass_i[p].mask;
          b_mask2 = bypass_i[p].mask2;
          b_h1 = !bypass_i[p].device && !bypass_i[p].exc_valid &&
              (bypass_i[p].vaddr[PageOffW-1:RowOffW] == ld_row_i) &&
              ((bypass_i[p].mask & ld_mask_i) != '0);
          b_h2 = !bypass_i[p].device && !bypass_i[p].exc_valid && bypass_i[p].split &&
              (bypass_i[p].vaddr[PageOffW-1:RowOffW] == ld_row_m1) &&
              ((bypass_i[p].mask2 & ld_mask_i) != '0);
        end
      end
      half2[i] = b_sel ? b_h2 : q_h2;
      cmask[i] = half2[i] ? (b_sel ? b_mask2 : entries_i[i].mask2)
                          : (b_sel ? b_mask : entries_i[i].mask);
      cand[i] = valid_i[i] && in_range(PosW'(i), head_i, ld_stq_idx_i) &&
          (q_h1 || q_h2 || b_h1 || b_h2);
      below[i] = PosW'(i) < ld_stq_idx_i[PosW-1:0];
    end
  end

  // Youngest candidate: highest set position below the tail, else highest overall.
  logic [N-1:0] cand_lo;
  logic [IdxW-1:0] lzc_lo;
  logic [IdxW-1:0] lzc_all;
  logic empty_lo;
  logic empty_all;
  logic [IdxW-1:0] young;
  logic [N-1:0] young_oh;
  lsu_mask_t cover_all;

  assign cand_lo = cand & below;

  elm_lzc #(
      .Width   (N),
      .Trailing(1'b0)
  ) u_lzc_lo (
      .in_i   (cand_lo),
      .cnt_o  (lzc_lo),
      .empty_o(empty_lo)
  );

  elm_lzc #(
      .Width   (N),
      .Trailing(1'b0)
  ) u_lzc_all (
      .in_i   (cand),
      .cnt_o  (lzc_all),
      .empty_o(empty_all)
  );

  assign young = empty_lo ? IdxW'(N - 1 - lzc_all) : IdxW'(N - 1 - lzc_lo);

  always_comb begin
    cover_all = '0;
    for (int unsigned i = 0; i < N; i++) begin
      young_oh[i] = !empty_all && (young == IdxW'(i));
      cover_all = cover_all | (cand[i] ? cmask[i] : '0);
    end
  end

  assign fwd_o.valid = !empty_all;
  assign fwd_o.idx = PosW'(young);
  assign fwd_o.half2 = half2[young];
  assign fwd_o.others_any = (cand & ~young_oh) != '0;
  assign fwd_o.others_only = (cover_all & ~cmask[young] & ld_mask_i) != '0;

endmodule
