// elm_rename_dispatch: D2 dispatch decision and index assignment for the group held in the
// D1/D2 register.
// The group (contiguous from slot 0) dispatches whole when the ROB, each issue queue (uops
// counted by their iq), the load queue (FuLd, FuAmo) and the store queue (FuSt, FuAmo) all
// have room, and no mispredict or flush kills it in this cycle. Slot s gets
// rob_idx = rob_tail + s; loads and stores get ldq_idx/stq_idx in program order from the
// tails (a load's stq_idx is the store-queue tail after the older stores of the group, a
// store's ldq_idx the load-queue tail after the older loads). All indices wrap by compare
// with the queue size, which need not be a power of two. Uops with fu FuNone or an
// exception go to the ROB only (complete at dispatch). The busy bits come from the busy
// tables with this cycle's wakeups and cancels applied.
// Latency: combinational; the receivers write at the clock edge of the dispatch cycle.
module elm_rename_dispatch
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned Width = Cfg.DecodeWidth
) (
    // D1/D2 register content
    input  logic         [Width-1:0]   valid_i,
    input  elm_uop_t     [Width-1:0]   uop_i,
    input  logic         [Width-1:0]   prs1_busy_i,
    input  logic         [Width-1:0]   prs2_busy_i,
    input  logic         [Width-1:0]   prs3_busy_i,
    // Mispredict or flush of this cycle: nothing dispatches
    input  logic                       kill_i,
    // Free resources
    input  elm_rob_idx_t               rob_tail_i,
    input  logic         [RobIdxW:0]   rob_free_i,
    input  logic         [5:0]         int_iq_free_i,
    input  logic         [5:0]         mem_iq_free_i,
    input  logic         [5:0]         fp_iq_free_i,
    input  elm_ldq_idx_t               ldq_tail_i,
    input  logic         [LdqIdxW:0]   ldq_free_i,
    input  elm_stq_idx_t               stq_tail_i,
    input  logic         [StqIdxW:0]   stq_free_i,
    // Dispatch
    output logic                       fire_o,
    output elm_uop_t     [Width-1:0]   dis_uop_o,
    output logic         [Width-1:0]   dis_rob_valid_o,
    output logic         [Width-1:0]   dis_int_valid_o,
    output logic         [Width-1:0]   dis_mem_valid_o,
    output logic         [Width-1:0]   dis_fp_valid_o
);

  localparam int unsigned CntW = $clog2(Width + 1);

  // -----------------------------------------------------------------------------------------
  // Per-slot destinations
  // -----------------------------------------------------------------------------------------
  logic [Width-1:0] to_iq;
  logic [Width-1:0] to_int;
  logic [Width-1:0] to_mem;
  logic [Width-1:0] to_fp;
  logic [Width-1:0] to_ldq;
  logic [Width-1:0] to_stq;

  for (genvar s = 0; s < Width; s++) begin : gen_class
    assign to_iq[s] = valid_i[s] && (uop_i[s].fu != FuNone) && !uop_i[s].exc_valid;
    assign to_int[s] = to_iq[s] && (uop_i[s].iq == IqInt);
    assign to_mem[s] = to_iq[s] && (uop_i[s].iq == IqMem);
    assign to_fp[s] = to_iq[s] && (uop_i[s].iq == IqFp);
    assign to_ldq[s] = to_iq[s] && ((uop_i[s].fu == FuLd) || (uop_i[s].fu == FuAmo));
    assign to_stq[s] = to_iq[s] && ((uop_i[s].fu == FuSt) || (uop_i[s].fu == FuAmo));
  end

  function automatic logic [CntW-1:0] count(logic [Width-1:0] v);
    logic [CntW-1:0] c;
    c = '0;
    for (int unsigned s = 0; s < Width; s++) begin
      c = c + CntW'(v[s]);
    end
    return c;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Room check
  // -----------------------------------------------------------------------------------------
  logic room;

  assign room = (32'(count(valid_i)) <= 32'(rob_free_i)) &&
      (32'(count(to_int)) <= 32'(int_iq_free_i)) && (32'(count(to_mem)) <= 32'(mem_iq_free_i)) &&
      (32'(count(to_fp)) <= 32'(fp_iq_free_i)) && (32'(count(to_ldq)) <= 32'(ldq_free_i)) &&
      (32'(count(to_stq)) <= 32'(stq_free_i));

  assign fire_o = valid_i[0] && room && !kill_i;

  // -----------------------------------------------------------------------------------------
  // Index assignment
  // -----------------------------------------------------------------------------------------
  function automatic elm_rob_idx_t rob_add(elm_rob_idx_t p, logic [CntW-1:0] n);
    logic [RobIdxW:0] sum;
    elm_rob_idx_t r;
    sum = {1'b0, p[RobIdxW-1:0]} + (RobIdxW + 1)'(n);
    if (sum >= (RobIdxW + 1)'(Cfg.RobEntries)) begin
      r = {~p[RobIdxW], RobIdxW'(sum - (RobIdxW + 1)'(Cfg.RobEntries))};
    end else begin
      r = {p[RobIdxW], sum[RobIdxW-1:0]};
    end
    return r;
  endfunction

  function automatic elm_ldq_idx_t ldq_add(elm_ldq_idx_t p, logic [CntW-1:0] n);
    logic [LdqIdxW:0] sum;
    elm_ldq_idx_t r;
    sum = {1'b0, p[LdqIdxW-1:0]} + (LdqIdxW + 1)'(n);
    if (sum >= (LdqIdxW + 1)'(Cfg.LdqEntries)) begin
      r = {~p[LdqIdxW], LdqIdxW'(sum - (LdqIdxW + 1)'(Cfg.LdqEntries))};
    end else begin
      r = {p[LdqIdxW], sum[LdqIdxW-1:0]};
    end
    return r;
  endfunction

  function automatic elm_stq_idx_t stq_add(elm_stq_idx_t p, logic [CntW-1:0] n);
    logic [StqIdxW:0] sum;
    elm_stq_idx_t r;
    sum = {1'b0, p[StqIdxW-1:0]} + (StqIdxW + 1)'(n);
    if (sum >= (StqIdxW + 1)'(Cfg.StqEntries)) begin
      r = {~p[StqIdxW], StqIdxW'(sum - (StqIdxW + 1)'(Cfg.StqEntries))};
    end else begin
      r = {p[StqIdxW], sum[StqIdxW-1:0]};
    end
    return r;
  endfunction

  logic [Width-1:0][CntW-1:0] ld_before;  // loads older than the slot in the group
  logic [Width-1:0][CntW-1:0] st_before;  // stores older than the slot in the group

  always_comb begin
    logic [CntW-1:0] nld;
    logic [CntW-1:0] nst;
    nld = '0;
    nst = '0;
    for (int unsigned s = 0; s < Width; s++) begin
      ld_before[s] = nld;
      st_before[s] = nst;
      nld = nld + CntW'(to_ldq[s]);
      nst = nst + CntW'(to_stq[s]);
    end
  end

  for (genvar s = 0; s < Width; s++) begin : gen_uop
    always_comb begin
      dis_uop_o[s] = uop_i[s];
      dis_uop_o[s].rob_idx = rob_add(rob_tail_i, CntW'(s));
      dis_uop_o[s].ldq_idx = ldq_add(ldq_tail_i, ld_before[s]);
      dis_uop_o[s].stq_idx = stq_add(stq_tail_i, st_before[s]);
      dis_uop_o[s].prs1_busy = prs1_busy_i[s];
      dis_uop_o[s].prs2_busy = prs2_busy_i[s];
      dis_uop_o[s].prs3_busy = prs3_busy_i[s];
    end
  end

  assign dis_rob_valid_o = fire_o ? valid_i : '0;
  assign dis_int_valid_o = fire_o ? to_int : '0;
  assign dis_mem_valid_o = fire_o ? to_mem : '0;
  assign dis_fp_valid_o = fire_o ? to_fp : '0;

endmodule
