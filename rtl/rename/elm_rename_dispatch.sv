// elm_rename_dispatch: D2 dispatch decision and index assignment for the group held in the
// D1/D2 register.
// The group (contiguous from slot 0) dispatches whole when the ROB, each issue queue (uops
// counted by their iq), the load queue (FuLd, FuAmo) and the store queue (FuSt, FuAmo) all
// have room, and no mispredict or flush kills it in this cycle. Slot s gets
// rob_idx = rob_tail + s; loads and stores get ldq_idx/stq_idx in program order from the
// tails (a load's stq_idx is the store-queue tail after the older stores of the group, a
// store's ldq_idx the load-queue tail after the older loads). All indices wrap by compare
// with the queue size, which need not be a power of two. Uops with fu FuNone or an
// exception go to the ROB only (complete at dispatch). The busy bits are the registered
// busy tables (the issue queues apply this cycle's wakeups and, a cycle later, its cancels).
// Latency: combinational; the receivers write at the clock edge of the dispatch cycle.
// The clock and reset serve the assertions only.
module elm_rename_dispatch
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned Width = Cfg.DecodeWidth
) (
    // Clock and reset (assertions only)
    input  logic                       clk_i,
    input  logic                       rst_ni,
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
    input  logic         [IqCntW-1:0]  int_iq_free_i,
    input  logic         [IqCntW-1:0]  mem_iq_free_i,
    input  logic         [IqCntW-1:0]  fp_iq_free_i,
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
    output logic         [Width-1:0]   dis_fp_valid_o,
    // Stall reasons of a waiting group (performance events)
    output logic                       stall_rob_o,  // the ROB lacks room
    output logic                       stall_iq_o    // an issue queue lacks room
);

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_rename_dispatch: configuration does not fit the shared struct widths");
  end
  if ((Cfg.RobEntries > (1 << RobIdxW)) || (Cfg.LdqEntries > (1 << LdqIdxW)) ||
      (Cfg.StqEntries > (1 << StqIdxW))) begin : gen_chk_idx
    $fatal(1, "elm_rename_dispatch: a queue has more entries than its index can address");
  end
  if ((Width > Cfg.LdqEntries) || (Width > Cfg.StqEntries)) begin : gen_chk_group
    $fatal(1, "elm_rename_dispatch: a group must fit the load and store queues");
  end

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

  assign stall_rob_o = valid_i[0] && !kill_i && (32'(count(valid_i)) > 32'(rob_free_i));
  assign stall_iq_o = valid_i[0] && !kill_i && ((32'(count(to_int)) > 32'(int_iq_free_i)) ||
      (32'(count(to_mem)) > 32'(mem_iq_free_i)) || (32'(count(to_fp)) > 32'(fp_iq_free_i)));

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

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A group dispatches only within the free counts of every receiver (independent count).
  a_rob_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> ($countones(
      dis_rob_valid_o
  ) <= 32'(rob_free_i)))
  else $error("elm_rename_dispatch: dispatch beyond the free ROB entries");

  a_int_iq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> ($countones(
      dis_int_valid_o
  ) <= 32'(int_iq_free_i)))
  else $error("elm_rename_dispatch: dispatch beyond the free integer issue queue entries");

  a_mem_iq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> ($countones(
      dis_mem_valid_o
  ) <= 32'(mem_iq_free_i)))
  else $error("elm_rename_dispatch: dispatch beyond the free memory issue queue entries");

  a_fp_iq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> ($countones(
      dis_fp_valid_o
  ) <= 32'(fp_iq_free_i)))
  else $error("elm_rename_dispatch: dispatch beyond the free FP issue queue entries");

  a_ldq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> ($countones(
      to_ldq
  ) <= 32'(ldq_free_i)))
  else $error("elm_rename_dispatch: dispatch beyond the free load queue entries");

  a_stq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> ($countones(
      to_stq
  ) <= 32'(stq_free_i)))
  else $error("elm_rename_dispatch: dispatch beyond the free store queue entries");

  a_kill_no_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i |-> !fire_o)
  else $error("elm_rename_dispatch: dispatch in a kill cycle");

  for (genvar s = 0; s < Width; s++) begin : gen_sva_slot
    // Each dispatched uop goes to at most one issue queue, and only with its ROB entry.
    a_one_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {dis_int_valid_o[s], dis_mem_valid_o[s], dis_fp_valid_o[s]}
    ))
    else $error("elm_rename_dispatch: uop sent to more than one issue queue");

    a_queue_with_rob :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dis_int_valid_o[s] || dis_mem_valid_o[s] || dis_fp_valid_o[s]) |->
        dis_rob_valid_o[s])
    else $error("elm_rename_dispatch: issue queue write without a ROB entry");

    // A uop that needs execution names an issue queue.
    a_iq_named :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fire_o && to_iq[s]) |-> (to_int[s] || to_mem[s] || to_fp[s]))
    else $error("elm_rename_dispatch: uop with a functional unit but no issue queue");

    if (s > 0) begin : gen_contig
      a_group_contiguous :
      assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i[s] |-> valid_i[s-1])
      else $error("elm_rename_dispatch: group not contiguous from slot 0");
    end
  end
`endif

endmodule
