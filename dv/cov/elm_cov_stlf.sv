// elm_cov_stlf: functional coverage of store-to-load forwarding outcomes (testbench only).
// Bound into every elm_lsu_pipe instance by elm_cov_bind (the outcome is not visible on
// elm_core's wires): samples each cacheable load that leaves M2 with its translated address
// (no fault, no DTLB miss, not a device load), classified from the pipe's M2 forwarding
// confirmation:
//   none        no older store overlaps (the bytes come from the D-cache)
//   full        the youngest older overlapping store supplies every byte
//   partial     it supplies some bytes, the D-cache row the rest
//   wait_data   it has its address but not its data: the load waits for the data
//   two_stores  bytes the youngest does not cover come from another older store: wait drain
//   alias       an older store matches on address bits [11:0] only (another page)
// and whether an older store (between the store-queue head and the load's store tail) had
// no address yet in that cycle (the load goes ahead of it; an overlap is caught later by the
// store's ordering check and refetches).
// Latency: sampled in the load's M2 cycle.
module elm_cov_stlf #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned NS = Cfg.StqEntries
) (
    // clock and core-domain reset
    input logic                                         clk_i,
    input logic                                         rst_ni,
    // M2 load with its translated cacheable address
    input logic                                         ld_i,
    input elm_pkg::elm_stq_idx_t                        ld_stq_idx_i,
    // M2 forwarding confirmation of the pipe
    input logic                                         s_live_i,
    input logic                                         s_full_i,
    input logic                                         stall_data_i,
    input logic                                         stall_drain_i,
    input logic                                         need_cache_i,
    input logic                                         others_only_i,
    // store queue
    input elm_lsu_pkg::lsu_sq_entry_t [NS-1:0]          sq_entries_i,
    input logic                       [NS-1:0]          sq_valid_i,
    input elm_pkg::elm_stq_idx_t                        sq_head_i
);
  import elm_pkg::*;

  localparam int unsigned PosW = StqIdxW;

  typedef enum logic [2:0] {
    FwdNone      = 3'd0,
    FwdFull      = 3'd1,
    FwdPartial   = 3'd2,
    FwdWaitData  = 3'd3,
    FwdTwoStores = 3'd4,
    FwdAlias     = 3'd5
  } fwd_e;

  // The 5.052 linter sees the sample arguments and unused members (option, __Vint)
  // inside the generated covergroup class: not signals of this module.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_stlf with function sample (fwd_e s_fwd, bit s_unknown);
    cp_outcome: coverpoint s_fwd {
      bins none = {FwdNone};
      bins full = {FwdFull};
      bins partial = {FwdPartial};
      bins wait_data = {FwdWaitData};
      bins two_stores = {FwdTwoStores};
      bins alias_page = {FwdAlias};
    }
    cp_older_addr_unknown: coverpoint s_unknown {bins known = {1'b0}; bins unknown = {1'b1};}
    x_outcome_unknown: cross cp_outcome, cp_older_addr_unknown;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  cg_stlf cg = new();

  // Position pos is in [lo, hi) of the circular store queue (wrap bits decide the order).
  function automatic bit in_range(int unsigned pos, elm_stq_idx_t lo, elm_stq_idx_t hi);
    bit ge_lo;
    bit lt_hi;
    ge_lo = pos >= int'(lo[PosW-1:0]);
    lt_hi = pos < int'(hi[PosW-1:0]);
    return (lo[PosW] == hi[PosW]) ? (ge_lo && lt_hi) : (ge_lo || lt_hi);
  endfunction

  function automatic fwd_e outcome();
    if (stall_data_i) return FwdWaitData;
    if (s_full_i && others_only_i) return FwdTwoStores;
    if (s_live_i && !s_full_i) return FwdAlias;
    if (s_full_i && !stall_drain_i) return need_cache_i ? FwdPartial : FwdFull;
    return FwdNone;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && ld_i) begin
      automatic bit unknown = 1'b0;
      for (int unsigned i = 0; i < NS; i++) begin
        if (sq_valid_i[i] && !sq_entries_i[i].addr_valid && in_range(
                i, sq_head_i, ld_stq_idx_i
            )) begin
          unknown = 1'b1;
        end
      end
      cg.sample(outcome(), unknown);
    end
  end
endmodule
