// elm_mem_iq: memory issue queue (Cfg.MemIqEntries entries) for loads, stores and AMOs.
// Every entry has an address part (waits for prs1, issues to an address pipe) and, for
// store data (stores, SC and AMOs with an integer rs2, FP stores), a data part (waits for
// prs2, issues to the store-data port); the entry leaves when both parts are issued and
// their load speculation is resolved. Age order is kept by an age matrix: the address pipes
// take the oldest and second-oldest ready address parts, the store-data port the oldest
// ready data part. mem_block_i[p] keeps pipe p free for the LSU in the next cycle's select;
// the other pipe then takes the oldest. Serializing uops request only at the ROB head (one
// cycle after the ROB's head register names them); a load or store predicted dependent on a
// store of its store set requests only after that store's address select (elm_mem_iq_ssdep).
// Source readiness (elm_mem_iq_src): FP store data waits for an FP wakeup of prs2 and, as an
// FP load's wakeup is speculative, carries a load-speculation mask and replays on a cancel.
// Kill by branch mask and flush as in the integer queue.
// Latency: allocation in t, select from t+1; a wakeup in t allows select in t+1.
// Handshake: dispatch obeys free_o (a registered lower bound of the free entries).
module elm_mem_iq
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg      = ElmCfgApplication,
    parameter int unsigned NumWb    = elm_int_wb_ports(Cfg),
    parameter int unsigned NumRc    = Cfg.NumAlu + 2 * Cfg.NumAddrPipes,
    parameter int unsigned NumFpWk  = elm_fp_wb_ports(Cfg),
    parameter int unsigned NumFpRc  = 2 * Cfg.NumAddrPipes,
    localparam int unsigned SpecW = LdShadow * Cfg.NumAddrPipes,
    localparam int unsigned N     = Cfg.MemIqEntries,
    localparam int unsigned W     = Cfg.DecodeWidth,
    localparam int unsigned A     = Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Dispatch
    input  elm_uop_t       [W-1:0]                dis_uop_i,
    input  logic           [W-1:0]                dis_valid_i,
    output logic           [IqCntW-1:0]           free_o,
    // Wakeups of this cycle and recent speculative wakeups
    input  logic           [NumWb-1:0]            wk_valid_i,
    input  elm_preg_t      [NumWb-1:0]            wk_pdst_i,
    input  logic           [NumWb-1:0][SpecW-1:0] wk_spec_i,
    input  logic           [NumRc-1:0]            rc_valid_i,
    input  elm_preg_t      [NumRc-1:0]            rc_pdst_i,
    input  logic           [NumRc-1:0][SpecW-1:0] rc_spec_i,
    input  logic           [NumRc-1:0]            rc_dead_i,
    // FP wakeups of this cycle and recent FP load wakeups (FP store data)
    input  logic           [NumFpWk-1:0]          fp_wk_valid_i,
    input  elm_preg_t      [NumFpWk-1:0]          fp_wk_pdst_i,
    input  logic           [NumFpWk-1:0][SpecW-1:0] fp_wk_spec_i,
    input  logic           [NumFpRc-1:0]          fp_rc_valid_i,
    input  elm_preg_t      [NumFpRc-1:0]          fp_rc_pdst_i,
    input  logic           [NumFpRc-1:0][SpecW-1:0] fp_rc_spec_i,
    // Registered load cancels
    input  logic           [A-1:0]                ldc_i,
    // Busy-table withdrawals of the previous cycle, registered (late cancel of new entries):
    // integer ones and FP ones (FP store data)
    input  logic           [NumWb-1:0]            lc_valid_i,
    input  elm_preg_t      [NumWb-1:0]            lc_pdst_i,
    input  logic           [A-1:0]                fp_lc_valid_i,  // FP load withdrawals
    input  elm_preg_t      [A-1:0]                fp_lc_pdst_i,
    // Select conditions
    input  elm_rob_idx_t                          rob_head_i,
    input  logic           [A-1:0]                mem_block_i,
    // Store-set prediction of the slots dispatched in the previous cycle
    input  elm_ssp_iq_pred_t [W-1:0]              ssp_pred_i,
    // Branch resolution and flush
    input  elm_br_update_t                        br_update_i,
    input  elm_flush_t                            flush_i,
    // Select (I0), combinational
    output logic           [A-1:0]                addr_valid_o,
    output elm_uop_t       [A-1:0]                addr_uop_o,
    output logic           [A-1:0][SpecW-1:0]     addr_spec_o,
    output logic                                  std_valid_o,
    output elm_uop_t                              std_uop_o,
    output logic           [SpecW-1:0]            std_spec_o
);

  if (N >= (1 << IqCntW)) begin : gen_chk_free_w
    $fatal(1, "elm_mem_iq: the entry count does not fit the free count");
  end

  localparam int unsigned CntW = $clog2(N + 1);
  localparam int unsigned SlotCntW = $clog2(W + 1);
  localparam int unsigned ReqAddr = 0;
  localparam int unsigned ReqData = 1;

  if (N < 2 || N > 63) begin : gen_chk_n
    $fatal(1, "elm_mem_iq: MemIqEntries must be 2 to 63");
  end
  if (A < 1 || A > 2) begin : gen_chk_a
    $fatal(1, "elm_mem_iq: NumAddrPipes must be 1 or 2");
  end

  // Load-speculation mask helpers of elm_pkg at this module's mask width
  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    return SpecW'(elm_spec_age(elm_spec_t'(m)));
  endfunction

  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  function automatic logic has_data(input elm_rtype_e rs2_type, input elm_fu_e fu);
    return (rs2_type == RtInt) && ((fu == FuSt) || (fu == FuAmo));
  endfunction

  function automatic logic has_fp_data(input elm_rtype_e rs2_type, input elm_fu_e fu);
    return (rs2_type == RtFp) && (fu == FuSt);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  elm_uop_t                 uop_q   [N];
  logic         [N-1:0]     valid_q;
  logic         [N-1:0]     a_iss_q;     // address part selected, speculation pending
  logic         [N-1:0]     a_done_q;    // address part issued for good
  logic         [SpecW-1:0] a_spec_q [N];
  logic         [N-1:0]     d_iss_q;
  logic         [N-1:0]     d_done_q;
  logic         [SpecW-1:0] d_spec_q [N];
  elm_br_mask_t             brm_q   [N];

  logic         [N-1:0]            s1_rdy;
  logic         [N-1:0]            s2_rdy;
  logic         [N-1:0]            fpd_rdy;
  logic         [N-1:0][SpecW-1:0] s1_spec;
  logic         [N-1:0][SpecW-1:0] s2_spec;
  logic         [N-1:0][SpecW-1:0] fpd_spec;

  // ---------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------
  logic [W-1:0][SlotCntW-1:0] rank;
  logic [W-1:0][N-1:0]        nth_free;
  logic [W-1:0][N-1:0]        alloc_vec;
  logic [N-1:0]               alloc_any;
  logic [N-1:0][W-1:0]        alloc_slot;

  always_comb begin
    logic [SlotCntW-1:0] acc;
    acc = '0;
    for (int unsigned s = 0; s < W; s++) begin
      rank[s] = acc;
      acc = acc + SlotCntW'(dis_valid_i[s]);
    end
  end

  always_comb begin
    logic [CntW-1:0] cnt;
    nth_free = '0;
    cnt = '0;
    for (int unsigned e = 0; e < N; e++) begin
      for (int unsigned r = 0; r < W; r++) begin
        if (!valid_q[e] && (cnt == CntW'(r))) begin
          nth_free[r][e] = 1'b1;
        end
      end
      cnt = cnt + CntW'(!valid_q[e]);
    end
  end

  always_comb begin
    alloc_any = '0;
    alloc_slot = '0;
    for (int unsigned s = 0; s < W; s++) begin
      alloc_vec[s] = dis_valid_i[s] ? nth_free[rank[s]] : '0;
      alloc_any |= alloc_vec[s];
      for (int unsigned e = 0; e < N; e++) begin
        alloc_slot[e][s] = alloc_vec[s][e];
      end
    end
  end

  elm_uop_t ent_new_uop[N];

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_new_uop[e] = '0;
      for (int unsigned s = 0; s < W; s++) begin
        if (alloc_slot[e][s]) begin
          ent_new_uop[e] |= dis_uop_i[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sources: prs1 for the address, prs2 for store data (integer or FP), elm_mem_iq_src
  // ---------------------------------------------------------------------------------------
  elm_preg_t [N-1:0] ent_prs1;
  elm_preg_t [N-1:0] ent_prs2;
  logic      [N-1:0] ent_need1;
  logic      [N-1:0] ent_need2;
  logic      [N-1:0] ent_need_fpd;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_prs1[e]     = uop_q[e].prs1;
      ent_prs2[e]     = uop_q[e].prs2;
      ent_need1[e]    = uop_q[e].rs1_type == RtInt;
      ent_need2[e]    = has_data(uop_q[e].rs2_type, uop_q[e].fu);
      ent_need_fpd[e] = has_fp_data(uop_q[e].rs2_type, uop_q[e].fu);
    end
  end

  elm_mem_iq_src #(
      .Cfg    (Cfg),
      .NumWb  (NumWb),
      .NumRc  (NumRc),
      .NumFpWk(NumFpWk),
      .NumFpRc(NumFpRc)
  ) u_src (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dis_uop_i     (dis_uop_i),
      .alloc_slot_i  (alloc_slot),
      .alloc_any_i   (alloc_any),
      .ent_prs1_i    (ent_prs1),
      .ent_prs2_i    (ent_prs2),
      .ent_need1_i   (ent_need1),
      .ent_need2_i   (ent_need2),
      .ent_need_fpd_i(ent_need_fpd),
      .wk_valid_i    (wk_valid_i),
      .wk_pdst_i     (wk_pdst_i),
      .wk_spec_i     (wk_spec_i),
      .rc_valid_i    (rc_valid_i),
      .rc_pdst_i     (rc_pdst_i),
      .rc_spec_i     (rc_spec_i),
      .rc_dead_i     (rc_dead_i),
      .fp_wk_valid_i (fp_wk_valid_i),
      .fp_wk_pdst_i  (fp_wk_pdst_i),
      .fp_wk_spec_i  (fp_wk_spec_i),
      .fp_rc_valid_i (fp_rc_valid_i),
      .fp_rc_pdst_i  (fp_rc_pdst_i),
      .fp_rc_spec_i  (fp_rc_spec_i),
      .ldc_i         (ldc_i),
      .lc_valid_i    (lc_valid_i),
      .lc_pdst_i     (lc_pdst_i),
      .fp_lc_valid_i (fp_lc_valid_i),
      .fp_lc_pdst_i  (fp_lc_pdst_i),
      .s1_rdy_o      (s1_rdy),
      .s1_spec_o     (s1_spec),
      .s2_rdy_o      (s2_rdy),
      .s2_spec_o     (s2_spec),
      .fpd_rdy_o     (fpd_rdy),
      .fpd_spec_o    (fpd_spec)
  );

  // ---------------------------------------------------------------------------------------
  // Select (I0)
  // ---------------------------------------------------------------------------------------
  logic [1:0][N-1:0] req;
  logic [1:0][N-1:0] oldest;
  logic [1:0][N-1:0] second;
  logic [A-1:0][N-1:0] a_gnt;
  logic [N-1:0]      a_gnt_any;
  logic [N-1:0]      d_gnt;

  // ROB head: a serializing uop requests from the cycle after the ROB's head register names
  // it (a registered compare, off the select path); once at the head it stays there until
  // it issues and completes.
  logic [N-1:0] at_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_head_q <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        at_head_q[e] <= (alloc_any[e] ? ent_new_uop[e].rob_idx : uop_q[e].rob_idx) == rob_head_i;
      end
    end
  end

  // Store-set wait: a predicted load or store waits for the address select of its set's
  // last fetched store (elm_mem_iq_ssdep), as for a source operand.
  logic         [N-1:0] ss_block;
  logic         [N-1:0] ent_is_store;
  elm_stq_idx_t [N-1:0] ent_stq_idx;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_is_store[e] = uop_q[e].fu == FuSt;
      ent_stq_idx[e]  = uop_q[e].stq_idx;
    end
  end

  elm_mem_iq_ssdep #(
      .N(N),
      .W(W)
  ) u_ssdep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_vec_i   (alloc_vec),
      .valid_i       (valid_q),
      .is_store_i    (ent_is_store),
      .stq_idx_i     (ent_stq_idx),
      .addr_wait_i   (valid_q & ~a_iss_q & ~a_done_q),
      .addr_pending_i(valid_q & ~a_done_q),
      .pred_i        (ssp_pred_i),
      .block_o       (ss_block)
  );

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      req[ReqAddr][e] = valid_q[e] && !a_iss_q[e] && !a_done_q[e] && s1_rdy[e] &&
          !ss_block[e] && (!uop_q[e].serialize || at_head_q[e]);
      req[ReqData][e] = valid_q[e] && !d_iss_q[e] && !d_done_q[e] && s2_rdy[e] && fpd_rdy[e];
    end
  end

  elm_iq_age_matrix #(
      .N     (N),
      .Slots (W),
      .NumReq(2)
  ) u_age (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .alloc_i   (alloc_vec),
      .occupied_i(valid_q),
      .req_i     (req),
      .oldest_o  (oldest),
      .second_o  (second)
  );

  // The LSU reserves a pipe one cycle ahead: mem_block_i[p] in cycle t keeps select of t+1
  // off pipe p (its slot reaches M0 in t+3). The register keeps the LSU's reservation logic
  // off the select path.
  logic [A-1:0] mem_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_block_q <= '0;
    end else begin
      mem_block_q <= mem_block_i;
    end
  end

  // Unblocked pipes take the oldest, then the second oldest, in pipe order.
  if (A == 1) begin : gen_pick_one
    assign a_gnt[0] = mem_block_q[0] ? '0 : oldest[ReqAddr];
    logic unused_second_addr;
    assign unused_second_addr = ^second[ReqAddr];
  end else begin : gen_pick_two
    always_comb begin
      a_gnt = '0;
      unique case (mem_block_q)
        2'b00: begin
          a_gnt[0] = oldest[ReqAddr];
          a_gnt[1] = second[ReqAddr];
        end
        2'b01: a_gnt[1] = oldest[ReqAddr];
        2'b10: a_gnt[0] = oldest[ReqAddr];
        default: a_gnt = '0;
      endcase
    end
  end

  assign d_gnt = oldest[ReqData];

  always_comb begin
    a_gnt_any = '0;
    for (int unsigned p = 0; p < A; p++) begin
      a_gnt_any |= a_gnt[p];
      addr_valid_o[p] = |a_gnt[p];
      addr_uop_o[p]   = '0;
      addr_spec_o[p]  = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (a_gnt[p][e]) begin
          addr_uop_o[p] |= uop_q[e];
          addr_spec_o[p] |= s1_spec[e];
        end
      end
      addr_uop_o[p].br_mask = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (a_gnt[p][e]) begin
          addr_uop_o[p].br_mask |= brm_q[e];
        end
      end
    end
  end

  always_comb begin
    std_valid_o = |d_gnt;
    std_uop_o   = '0;
    std_spec_o  = '0;
    for (int unsigned e = 0; e < N; e++) begin
      if (d_gnt[e]) begin
        std_uop_o |= uop_q[e];
        std_spec_o |= s2_spec[e] | fpd_spec[e];
      end
    end
    std_uop_o.br_mask = '0;
    for (int unsigned e = 0; e < N; e++) begin
      if (d_gnt[e]) begin
        std_uop_o.br_mask |= brm_q[e];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------------------
  logic [N-1:0]     killed;
  logic             br_kill;
  logic             br_clear;
  logic [N-1:0]     a_iss_d;
  logic [N-1:0]     a_done_d;
  logic [SpecW-1:0] a_spec_d [N];
  logic [N-1:0]     d_iss_d;
  logic [N-1:0]     d_done_d;
  logic [SpecW-1:0] d_spec_d [N];

  // Only the kill fields of the update and the flush are used here.
  logic unused_br_fields;
  assign unused_br_fields = ^{br_update_i.rob_idx, br_update_i.taken, br_update_i.target,
                              br_update_i.pc, br_update_i.is_rvc, br_update_i.cf, flush_i.pc};
  assign br_kill  = br_update_i.valid && br_update_i.mispredict;
  assign br_clear = br_update_i.valid && !br_update_i.mispredict;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      killed[e] = flush_i.valid || (br_kill && brm_q[e][br_update_i.ckpt]);
    end
  end

  // Address part
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      a_iss_d[e]  = a_iss_q[e];
      a_done_d[e] = a_done_q[e];
      a_spec_d[e] = a_spec_q[e];
      if (a_gnt_any[e]) begin
        a_spec_d[e] = spec_age(s1_spec[e]);
        a_iss_d[e]  = (a_spec_d[e] != '0);
        a_done_d[e] = (a_spec_d[e] == '0);
      end else if (a_iss_q[e]) begin
        if (spec_hit(a_spec_q[e], ldc_i)) begin
          a_iss_d[e]  = 1'b0;
          a_spec_d[e] = '0;
        end else begin
          a_spec_d[e] = spec_age(a_spec_q[e]);
          a_iss_d[e]  = (a_spec_d[e] != '0);
          a_done_d[e] = (a_spec_d[e] == '0);
        end
      end
    end
  end

  // Data part
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      d_iss_d[e]  = d_iss_q[e];
      d_done_d[e] = d_done_q[e];
      d_spec_d[e] = d_spec_q[e];
      if (d_gnt[e]) begin
        d_spec_d[e] = spec_age(s2_spec[e] | fpd_spec[e]);
        d_iss_d[e]  = (d_spec_d[e] != '0);
        d_done_d[e] = (d_spec_d[e] == '0);
      end else if (d_iss_q[e]) begin
        if (spec_hit(d_spec_q[e], ldc_i)) begin
          d_iss_d[e]  = 1'b0;
          d_spec_d[e] = '0;
        end else begin
          d_spec_d[e] = spec_age(d_spec_q[e]);
          d_iss_d[e]  = (d_spec_d[e] != '0);
          d_done_d[e] = (d_spec_d[e] == '0);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      a_iss_q  <= '0;
      a_done_q <= '0;
      d_iss_q  <= '0;
      d_done_q <= '0;
      for (int unsigned e = 0; e < N; e++) begin
        a_spec_q[e] <= '0;
        d_spec_q[e] <= '0;
        brm_q[e]    <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_any[e]) begin
          valid_q[e]  <= 1'b1;
          a_iss_q[e]  <= 1'b0;
          a_done_q[e] <= 1'b0;
          d_iss_q[e]  <= 1'b0;
          d_done_q[e] <= !has_data(ent_new_uop[e].rs2_type, ent_new_uop[e].fu) &&
              !has_fp_data(ent_new_uop[e].rs2_type, ent_new_uop[e].fu);
          a_spec_q[e] <= '0;
          d_spec_q[e] <= '0;
          brm_q[e]    <= ent_new_uop[e].br_mask &
              ~(br_clear ? (elm_br_mask_t'(1) << br_update_i.ckpt) : '0);
        end else if (valid_q[e]) begin
          if (br_clear) begin
            brm_q[e][br_update_i.ckpt] <= 1'b0;
          end
          if (killed[e]) begin
            valid_q[e] <= 1'b0;
            a_iss_q[e] <= 1'b0;
            d_iss_q[e] <= 1'b0;
          end else begin
            valid_q[e]  <= !(a_done_d[e] && d_done_d[e]);
            a_iss_q[e]  <= a_iss_d[e];
            a_done_q[e] <= a_done_d[e];
            a_spec_q[e] <= a_spec_d[e];
            d_iss_q[e]  <= d_iss_d[e];
            d_done_q[e] <= d_done_d[e];
            d_spec_q[e] <= d_spec_d[e];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_any[e]) begin
        uop_q[e] <= ent_new_uop[e];
      end
    end
  end

  // Free entries for the next dispatch (lower bound, as in the integer queue)
  logic [CntW-1:0]     used_cnt;
  logic [SlotCntW-1:0] alloc_cnt;
  logic [IqCntW-1:0]   free_q;

  elm_popcount #(
      .Width(N)
  ) u_used_cnt (
      .in_i (valid_q),
      .cnt_o(used_cnt)
  );

  elm_popcount #(
      .Width(W)
  ) u_alloc_cnt (
      .in_i (dis_valid_i),
      .cnt_o(alloc_cnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= IqCntW'(N);
    end else begin
      free_q <= IqCntW'(N) - IqCntW'(used_cnt) - IqCntW'(alloc_cnt);
    end
  end

  assign free_o = free_q;

  // The second pick of the data request is not used (one store-data port).
  logic unused_second;
  assign unused_second = ^second[ReqData];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) IqCntW'(alloc_cnt) <= free_q)
  else $error("elm_mem_iq: dispatch beyond the free entries");
  for (genvar s = 0; s < W; s++) begin : gen_sva_slot
    a_alloc_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dis_valid_i[s] |-> alloc_vec[s] != '0)
    else $error("elm_mem_iq: allocation found no free entry");
  end
  for (genvar p = 0; p < A; p++) begin : gen_sva_pipe
    a_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(a_gnt[p]))
    else $error("elm_mem_iq: address select not one-hot");
    a_gnt_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (a_gnt[p] & ~(valid_q & ~a_iss_q & ~a_done_q & s1_rdy)) == '0)
    else $error("elm_mem_iq: address select without a ready base");
    a_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mem_block_q[p] |-> a_gnt[p] == '0)
    else $error("elm_mem_iq: select on a blocked address pipe");
  end
  if (A > 1) begin : gen_sva_two
    a_pipes_disjoint :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (a_gnt[0] & a_gnt[1]) == '0)
    else $error("elm_mem_iq: two grants of one entry");
  end
  a_std_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(d_gnt))
  else $error("elm_mem_iq: store-data select not one-hot");
  a_std_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (d_gnt & ~(valid_q & ~d_iss_q & ~d_done_q & s2_rdy & fpd_rdy)) == '0)
  else $error("elm_mem_iq: store-data select without ready data");
`endif

endmodule
