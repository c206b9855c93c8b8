// elm_rename_d2: the D1/D2 register and D2 dispatch of rename (elm_rename).
// The D1/D2 register takes the renamed group when D1 fires (sel_i: its uops) and holds it
// until the group dispatches; a kill empties it, a correct branch resolution clears its bit
// from the held masks (and from the uops leaving in that cycle). D2 reads the busy tables of
// both classes (elm_rename_busy) for every source: the registered tables, so that no wakeup
// or cancel of the issue units reaches dispatch in its cycle (the queues match this cycle's
// wakeups and apply its cancels one cycle later). The busy tables take the allocations of
// D1, the wakeups and cancels and the flush. elm_rename_dispatch decides the dispatch.
// Latency: a group written in t dispatches in t+1 at the earliest. Handshake: accept_o (the
// register is empty or dispatches in this cycle) lets D1 fire; the dispatch has no ready.
module elm_rename_d2
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg     = ElmCfgApplication,
    parameter int unsigned NumWb   = elm_int_wb_ports(Cfg),
    parameter int unsigned NumFpWb = elm_fp_wb_ports(Cfg),
    localparam int unsigned Width  = Cfg.DecodeWidth
) (
    // Clock and reset
    input  logic                                  clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // D1: the renamed group, its allocations (integer and FP destinations) and registers
    input  logic                                  d1_fire_i,
    input  logic          [Width-1:0]             sel_i,
    input  elm_uop_t      [Width-1:0]             ren_uop_i,
    input  logic          [Width-1:0]             int_alloc_i,
    input  logic          [Width-1:0]             fp_alloc_i,
    input  elm_preg_t     [Width-1:0]             pdst_i,
    output logic                                  accept_o,
    // Kill (mispredict or flush), correct resolution, flush; checkpoint state for the checks
    input  logic                                  kill_i,
    input  logic                                  resolve_i,
    input  elm_ckpt_t                             resolve_ckpt_i,
    input  logic                                  flush_i,
    input  logic                                  mispredict_i,
    input  elm_ckpt_t                             mispredict_ckpt_i,
    input  logic                                  br_valid_i,
    input  elm_br_mask_t                          active_mask_i,
    // Busy tables: wakeups and cancels of this cycle
    input  elm_wakeup_t   [NumWb-1:0]             wakeup_i,
    input  elm_wakeup_t   [NumWb-1:0]             cancel_i,
    input  elm_wakeup_t   [NumFpWb-1:0]           fp_wakeup_i,
    input  elm_wakeup_t   [NumFpWb-1:0]           fp_cancel_i,
    // Free resources seen by dispatch
    input  elm_rob_idx_t                          rob_tail_i,
    input  logic          [RobIdxW:0]             rob_free_i,
    input  logic          [IqCntW-1:0]            int_iq_free_i,
    input  logic          [IqCntW-1:0]            mem_iq_free_i,
    input  logic          [IqCntW-1:0]            fp_iq_free_i,
    input  elm_ldq_idx_t                          ldq_tail_i,
    input  logic          [LdqIdxW:0]             ldq_free_i,
    input  elm_stq_idx_t                          stq_tail_i,
    input  logic          [StqIdxW:0]             stq_free_i,
    // Dispatch (D2)
    output elm_uop_t      [Width-1:0]             dis_uop_o,
    output logic          [Width-1:0]             dis_rob_valid_o,
    output logic          [Width-1:0]             dis_int_valid_o,
    output logic          [Width-1:0]             dis_mem_valid_o,
    output logic          [Width-1:0]             dis_fp_valid_o,
    output logic                                  stall_rob_o,
    output logic                                  stall_iq_o
);

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_rename_d2: configuration does not fit the elm_pkg widths");
  end

  logic d2_fire;

  // -----------------------------------------------------------------------------------------
  // D1/D2 register
  // -----------------------------------------------------------------------------------------
  logic         [Width-1:0] d2_valid_q;
  elm_uop_t     [Width-1:0] d2_uop_q;
  elm_br_mask_t [Width-1:0] d2_mask_q;  // kept apart: updated by branch resolutions
  logic         [Width-1:0] d2_valid_d;
  elm_br_mask_t             resolve_bit;

  assign resolve_bit = resolve_i ? (elm_br_mask_t'(1) << resolve_ckpt_i) : '0;

  always_comb begin
    d2_valid_d = d2_valid_q;
    if (kill_i) begin
      d2_valid_d = '0;
    end else if (d1_fire_i) begin
      d2_valid_d = sel_i;
    end else if (d2_fire) begin
      d2_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q <= '0;
    end else begin
      d2_valid_q <= d2_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_fire_i) begin
      d2_uop_q <= ren_uop_i;
    end
  end

  // active_mask already excludes a checkpoint resolved in this cycle
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Width; s++) begin
      if (d1_fire_i) begin
        d2_mask_q[s] <= ren_uop_i[s].br_mask;
      end else if (resolve_i) begin
        d2_mask_q[s] <= d2_mask_q[s] & ~resolve_bit;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // D2: busy-table reads and dispatch
  // -----------------------------------------------------------------------------------------
  elm_uop_t  [Width-1:0]   d2_uop;  // register content with the current mask
  elm_preg_t [3*Width-1:0] busy_rd_preg;
  logic      [3*Width-1:0] int_busy;
  logic      [3*Width-1:0] fp_busy;
  logic      [Width-1:0]   prs1_busy;
  logic      [Width-1:0]   prs2_busy;
  logic      [Width-1:0]   prs3_busy;

  function automatic logic busy_sel(elm_rtype_e t, logic int_b, logic fp_b);
    return ((t == RtInt) && int_b) || ((t == RtFp) && fp_b);
  endfunction

  for (genvar s = 0; s < Width; s++) begin : gen_d2
    always_comb begin
      d2_uop[s] = d2_uop_q[s];
      d2_uop[s].br_mask = d2_mask_q[s] & ~resolve_bit;
    end
    assign busy_rd_preg[3*s] = d2_uop_q[s].prs1;
    assign busy_rd_preg[3*s+1] = d2_uop_q[s].prs2;
    assign busy_rd_preg[3*s+2] = d2_uop_q[s].prs3;
    assign prs1_busy[s] = busy_sel(d2_uop_q[s].rs1_type, int_busy[3*s], fp_busy[3*s]);
    assign prs2_busy[s] = busy_sel(d2_uop_q[s].rs2_type, int_busy[3*s+1], fp_busy[3*s+1]);
    assign prs3_busy[s] = busy_sel(d2_uop_q[s].rs3_type, int_busy[3*s+2], fp_busy[3*s+2]);
  end

  logic      [Width-1:0] int_alloc_en;
  logic      [Width-1:0] fp_alloc_en;

  assign int_alloc_en = d1_fire_i ? int_alloc_i : '0;
  assign fp_alloc_en = d1_fire_i ? fp_alloc_i : '0;

  elm_rename_busy #(
      .NumPregs(Cfg.IntPhysRegs),
      .NumRead (3 * Width),
      .NumAlloc(Width),
      .NumWb   (NumWb),
      .IsFp    (1'b0),
      .ZeroReg (1'b1)
  ) u_int_busy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_en_i  (int_alloc_en),
      .alloc_preg_i(pdst_i),
      .wakeup_i    (wakeup_i),
      .cancel_i    (cancel_i),
      .flush_i     (flush_i),
      .rd_preg_i   (busy_rd_preg),
      .rd_busy_o   (int_busy)
  );

  elm_rename_busy #(
      .NumPregs(Cfg.FpPhysRegs),
      .NumRead (3 * Width),
      .NumAlloc(Width),
      .NumWb   (NumFpWb),
      .IsFp    (1'b1),
      .ZeroReg (1'b0)
  ) u_fp_busy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_en_i  (fp_alloc_en),
      .alloc_preg_i(pdst_i),
      .wakeup_i    (fp_wakeup_i),
      .cancel_i    (fp_cancel_i),
      .flush_i     (flush_i),
      .rd_preg_i   (busy_rd_preg),
      .rd_busy_o   (fp_busy)
  );

  elm_rename_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (d2_valid_q),
      .uop_i          (d2_uop),
      .prs1_busy_i    (prs1_busy),
      .prs2_busy_i    (prs2_busy),
      .prs3_busy_i    (prs3_busy),
      .kill_i         (kill_i),
      .rob_tail_i     (rob_tail_i),
      .rob_free_i     (rob_free_i),
      .int_iq_free_i  (int_iq_free_i),
      .mem_iq_free_i  (mem_iq_free_i),
      .fp_iq_free_i   (fp_iq_free_i),
      .ldq_tail_i     (ldq_tail_i),
      .ldq_free_i     (ldq_free_i),
      .stq_tail_i     (stq_tail_i),
      .stq_free_i     (stq_free_i),
      .fire_o         (d2_fire),
      .dis_uop_o      (dis_uop_o),
      .dis_rob_valid_o(dis_rob_valid_o),
      .dis_int_valid_o(dis_int_valid_o),
      .dis_mem_valid_o(dis_mem_valid_o),
      .dis_fp_valid_o (dis_fp_valid_o),
      .stall_rob_o    (stall_rob_o),
      .stall_iq_o     (stall_iq_o)
  );

  // -----------------------------------------------------------------------------------------

  assign accept_o = !d2_valid_q[0] || d2_fire;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_dis_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((dis_rob_valid_o & (dis_rob_valid_o + 1'b1)) == '0) &&
      (((dis_int_valid_o | dis_mem_valid_o | dis_fp_valid_o) & ~dis_rob_valid_o) == '0))
  else $error("elm_rename: dispatch slots not contiguous or queue slot without ROB slot");

  a_no_dispatch_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i |-> (dis_rob_valid_o == '0))
  else $error("elm_rename: dispatch in a mispredict or flush cycle");

  for (genvar s = 0; s < Width; s++) begin : gen_chk_slot
    // Every uop held here is younger than every executing branch: it carries all
    // unresolved checkpoints, so a mispredict kills all of D1/D2
    a_mask_has_ckpt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mispredict_i && d2_valid_q[s] |-> d2_mask_q[s][mispredict_ckpt_i])
    else $error("elm_rename: uop in D2 does not depend on the mispredicted branch");

    a_mask_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        d2_valid_q[s] && !br_valid_i |-> ((d2_mask_q[s] & ~active_mask_i) == '0))
    else $error("elm_rename: uop in D2 names a free checkpoint");

    // Dispatch index uniqueness within the group
    for (genvar t = s + 1; t < Width; t++) begin : gen_pair
      a_rob_idx_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dis_rob_valid_o[t] |-> (dis_uop_o[s].rob_idx != dis_uop_o[t].rob_idx))
      else $error("elm_rename: two uops dispatched with the same ROB index");

      a_ldq_idx_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dis_mem_valid_o[s] && dis_mem_valid_o[t] &&
          (dis_uop_o[s].fu inside {FuLd, FuAmo}) && (dis_uop_o[t].fu inside {FuLd, FuAmo}) |->
          (dis_uop_o[s].ldq_idx != dis_uop_o[t].ldq_idx))
      else $error("elm_rename: two loads dispatched with the same load-queue index");

      a_stq_idx_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dis_mem_valid_o[s] && dis_mem_valid_o[t] &&
          (dis_uop_o[s].fu inside {FuSt, FuAmo}) && (dis_uop_o[t].fu inside {FuSt, FuAmo}) |->
          (dis_uop_o[s].stq_idx != dis_uop_o[t].stq_idx))
      else $error("elm_rename: two stores dispatched with the same store-queue index");
    end
  end
`else
  logic unused_sva_inputs;
  assign unused_sva_inputs = ^{mispredict_i, mispredict_ckpt_i, br_valid_i, active_mask_i};
`endif

endmodule
