// elm_fp_iq: FP issue queue (Cfg.FpIqEntries entries, two select ports).
// Allocation (D2): up to DecodeWidth uops into the lowest free entries. Port P0 takes FMA-class
// uops (FMADD family, FMUL), port P1 the misc class (add, subtract, conversions, compares,
// min/max, sign injection, classify, moves) and divide/square root. Each port picks its oldest
// ready entry through the age matrix (I0). An entry has up to three sources, each in the FP or
// the integer file (integer rs1 of FCVT.*.X and FMV.*.X); a source waits for a wakeup of its
// own class (elm_iq_src). Integer wakeups come from the integer result buses and are final;
// FP wakeups carry a load-speculation mask: an FP load wakes its consumers speculatively in
// M0, the other FP wakeups are final. An entry selected on a speculative source stays
// allocated until the mask ages out (freed) or a registered load cancel (ldc_i) hits it: the
// entry and its source return to waiting and the uop issues again on the load's next wakeup.
// allow_div_i holds divides off while the divide/square-root unit is busy; allow_f2i_i holds
// off uops with an integer destination while their result buffer has no room.
// A mispredict kills entries by branch mask, a flush kills all.
// Latency: allocation in t, select from t+1; a wakeup in t allows select in t+1.
// Handshake: dispatch obeys free_o (a registered lower bound of the free entries).
module elm_fp_iq
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg     = ElmCfgApplication,
    parameter int unsigned NumFpWk = elm_fp_wb_ports(Cfg),
    parameter int unsigned NumIntWk = elm_int_wb_ports(Cfg),
    localparam int unsigned N      = Cfg.FpIqEntries,
    localparam int unsigned W      = Cfg.DecodeWidth,
    localparam int unsigned A      = Cfg.NumAddrPipes,
    localparam int unsigned SpecW  = LdShadow * Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Dispatch: uops, valid mask, per-source readiness and load-speculation mask at dispatch
    input  elm_uop_t     [W-1:0]          dis_uop_i,
    input  logic         [W-1:0]          dis_valid_i,
    input  logic         [W-1:0][2:0]     dis_rdy_i,
    input  logic         [W-1:0][2:0][SpecW-1:0] dis_spec_i,
    output logic         [IqCntW-1:0]     free_o,
    // Wakeups of this cycle: FP (with the consumer's next-cycle mask) and integer (result buses)
    input  logic         [NumFpWk-1:0]    fp_wk_valid_i,
    input  elm_preg_t    [NumFpWk-1:0]    fp_wk_pdst_i,
    input  logic         [NumFpWk-1:0][SpecW-1:0] fp_wk_spec_i,
    input  logic         [NumIntWk-1:0]   int_wk_valid_i,
    input  elm_preg_t    [NumIntWk-1:0]   int_wk_pdst_i,
    // Registered load cancels, one per address pipe
    input  logic         [A-1:0]          ldc_i,
    // FP busy-table withdrawals of the previous cycle, registered (late cancel of new entries)
    input  logic         [NumFpWk-1:0]    lc_valid_i,
    input  elm_preg_t    [NumFpWk-1:0]    lc_pdst_i,
    // Select conditions of port P1
    input  logic                          allow_div_i,
    input  logic                          allow_f2i_i,
    // Branch resolution and flush
    input  elm_br_update_t                br_update_i,
    input  elm_flush_t                    flush_i,
    // Select (I0), combinational: port 0 FMA, port 1 misc and divide
    output logic         [1:0]            sel_valid_o,
    output elm_uop_t     [1:0]            sel_uop_o,
    output logic         [1:0][SpecW-1:0] sel_spec_o  // union of the source masks
);

  localparam int unsigned CntW = $clog2(N + 1);
  localparam int unsigned SlotCntW = $clog2(W + 1);
  localparam int unsigned NumSrc = 3;
  localparam int unsigned PortFma = 0;
  localparam int unsigned PortMisc = 1;
  localparam int unsigned NumWk = NumFpWk + NumIntWk;  // wakeups seen by one source

  if (N < 2 || N >= (1 << IqCntW)) begin : gen_chk_n
    $fatal(1, "elm_fp_iq: FpIqEntries must be 2 to 63");
  end

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  elm_uop_t                     uop_q [N];  // payload, written at allocation
  logic         [N-1:0]         valid_q;
  logic         [N-1:0]         issued_q;   // selected, load speculation not yet resolved
  logic         [SpecW-1:0]     iss_spec_q [N];
  elm_br_mask_t                 brm_q [N];
  logic         [N-1:0][2:0]    rdy;        // per source: value available in this cycle
  logic         [SpecW-1:0]     src_spec [N][NumSrc];
  logic         [N-1:0][2:0]    src_fp_q;   // per source: FP file (else integer file)
  elm_preg_t    [N-1:0][2:0]    src_preg_q;


  // ---------------------------------------------------------------------------------------
  // Allocation into the lowest free entries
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

  // Per-entry view of the allocating slot (one-hot mux)
  elm_uop_t                ent_new_uop [N];
  logic     [N-1:0][2:0]   ent_new_rdy;
  logic     [SpecW-1:0]    ent_new_spec [N][NumSrc];
  logic     [N-1:0][2:0]   ent_new_fp;
  elm_preg_t [N-1:0][2:0]  ent_new_preg;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_new_uop[e] = '0;
      ent_new_rdy[e] = '0;
      for (int unsigned k = 0; k < NumSrc; k++) begin
        ent_new_spec[e][k] = '0;
      end
      for (int unsigned s = 0; s < W; s++) begin
        if (alloc_slot[e][s]) begin
          ent_new_uop[e] |= dis_uop_i[s];
          ent_new_rdy[e] |= dis_rdy_i[s];
          for (int unsigned k = 0; k < NumSrc; k++) begin
            ent_new_spec[e][k] |= dis_spec_i[s][k];
          end
        end
      end
      ent_new_fp[e]   = {ent_new_uop[e].rs3_type == RtFp, ent_new_uop[e].rs2_type == RtFp,
                         ent_new_uop[e].rs1_type == RtFp};
      ent_new_preg[e] = {ent_new_uop[e].prs3, ent_new_uop[e].prs2, ent_new_uop[e].prs1};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sources: each compares its tag with the wakeups of its own class
  // ---------------------------------------------------------------------------------------
  for (genvar e = 0; e < N; e++) begin : gen_ent_src
    for (genvar k = 0; k < NumSrc; k++) begin : gen_src
      logic      [NumWk-1:0]            wk_valid;
      elm_preg_t [NumWk-1:0]            wk_pdst;
      logic      [NumWk-1:0][SpecW-1:0] wk_spec;

      always_comb begin
        for (int unsigned w = 0; w < NumFpWk; w++) begin
          wk_valid[w] = fp_wk_valid_i[w] && src_fp_q[e][k];
          wk_pdst[w]  = fp_wk_pdst_i[w];
          wk_spec[w]  = fp_wk_spec_i[w];
        end
        for (int unsigned w = 0; w < NumIntWk; w++) begin
          wk_valid[NumFpWk+w] = int_wk_valid_i[w] && !src_fp_q[e][k];
          wk_pdst[NumFpWk+w]  = int_wk_pdst_i[w];
          wk_spec[NumFpWk+w]  = '0;
        end
      end

      elm_iq_src #(
          .NumWb   (NumWk),
          .NumPipes(A),
          .NumLc   (NumFpWk)
      ) u_src (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .preg_i      (src_preg_q[e][k]),
          .alloc_i     (alloc_any[e]),
          .alloc_rdy_i (ent_new_rdy[e][k]),
          .alloc_spec_i(ent_new_spec[e][k]),
          .wk_valid_i  (wk_valid),
          .wk_pdst_i   (wk_pdst),
          .wk_spec_i   (wk_spec),
          .ldc_i       (ldc_i),
          .lc_need_i   (src_fp_q[e][k]),
          .lc_valid_i  (lc_valid_i),
          .lc_pdst_i   (lc_pdst_i),
          .rdy_o       (rdy[e][k]),
          .spec_o      (src_spec[e][k])
      );
    end
  end

  // ---------------------------------------------------------------------------------------
  // Select (I0)
  // ---------------------------------------------------------------------------------------
  logic [1:0][N-1:0] req;
  logic [1:0][N-1:0] oldest;
  logic [1:0][N-1:0] unused_second;
  logic [1:0][N-1:0] gnt;
  logic [N-1:0]      gnt_any;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      logic ready;
      ready = valid_q[e] && !issued_q[e] && (rdy[e] == 3'b111);
      req[PortFma][e] = ready && (uop_q[e].fu == FuFma);
      req[PortMisc][e] = ready && (((uop_q[e].fu == FuFmisc) &&
          ((uop_q[e].rd_type == RtFp) || allow_f2i_i)) ||
          ((uop_q[e].fu == FuFdiv) && allow_div_i));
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
      .second_o  (unused_second)
  );

  // The two ports take disjoint classes: each takes its oldest requester.
  assign gnt = oldest;

  always_comb begin
    gnt_any = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      gnt_any |= gnt[k];
      sel_valid_o[k] = |gnt[k];
      sel_uop_o[k]   = '0;
      sel_spec_o[k]  = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (gnt[k][e]) begin
          sel_uop_o[k] |= uop_q[e];
          sel_spec_o[k] |= src_spec[e][0] | src_spec[e][1] | src_spec[e][2];
        end
      end
      sel_uop_o[k].br_mask = '0;
      for (int unsigned e = 0; e < N; e++) begin
        if (gnt[k][e]) begin
          sel_uop_o[k].br_mask |= brm_q[e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------------------
  // Load-speculation mask helpers of elm_pkg at this module's mask width
  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    return SpecW'(elm_spec_age(elm_spec_t'(m)));
  endfunction

  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  logic         [N-1:0] killed;
  logic         [SpecW-1:0] ent_spec [N];  // union of the source masks of each entry
  logic                 br_kill;
  logic                 br_clear;
  elm_br_mask_t         clear_bit;

  // Only the kill fields of the update and the flush are used here.
  logic unused_br_fields;
  assign unused_br_fields = ^{br_update_i.rob_idx, br_update_i.taken, br_update_i.target,
                              br_update_i.pc, br_update_i.is_rvc, br_update_i.cf, flush_i.pc};
  assign br_kill   = br_update_i.valid && br_update_i.mispredict;
  assign br_clear  = br_update_i.valid && !br_update_i.mispredict;
  assign clear_bit = br_clear ? (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      killed[e] = flush_i.valid || (br_kill && brm_q[e][br_update_i.ckpt]);
      ent_spec[e] = src_spec[e][0] | src_spec[e][1] | src_spec[e][2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      issued_q <= '0;
      for (int unsigned e = 0; e < N; e++) begin
        brm_q[e]      <= '0;
        iss_spec_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_any[e]) begin
          valid_q[e]    <= 1'b1;
          issued_q[e]   <= 1'b0;
          iss_spec_q[e] <= '0;
          brm_q[e]      <= ent_new_uop[e].br_mask & ~clear_bit;
        end else if (valid_q[e]) begin
          brm_q[e] <= brm_q[e] & ~clear_bit;
          if (killed[e]) begin
            valid_q[e]  <= 1'b0;
            issued_q[e] <= 1'b0;
          end else if (gnt_any[e]) begin
            // Leaves at once when no source is speculative, else waits for resolution.
            iss_spec_q[e] <= spec_age(ent_spec[e]);
            issued_q[e]   <= 1'b1;
            valid_q[e]    <= (spec_age(ent_spec[e]) != '0);
          end else if (issued_q[e]) begin
            if (spec_hit(iss_spec_q[e], ldc_i)) begin
              issued_q[e]   <= 1'b0;
              iss_spec_q[e] <= '0;
            end else begin
              iss_spec_q[e] <= spec_age(iss_spec_q[e]);
              valid_q[e]    <= (spec_age(iss_spec_q[e]) != '0);
            end
          end
        end
      end
    end
  end

  // Payload and source tags: datapath, written only at allocation
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_any[e]) begin
        uop_q[e]      <= ent_new_uop[e];
        src_fp_q[e]   <= ent_new_fp[e];
        src_preg_q[e] <= ent_new_preg[e];
      end
    end
  end

  // Free entries for the next dispatch: entries of this cycle and its allocations count as
  // used; frees of this cycle show one cycle later.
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

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) IqCntW'(alloc_cnt) <= free_q)
  else $error("elm_fp_iq: dispatch beyond the free entries");
  for (genvar s = 0; s < W; s++) begin : gen_sva_slot
    a_alloc_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dis_valid_i[s] |-> alloc_vec[s] != '0)
    else $error("elm_fp_iq: allocation found no free entry");
    a_alloc_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dis_valid_i[s] |-> (dis_uop_i[s].fu inside {FuFma, FuFmisc, FuFdiv}))
    else $error("elm_fp_iq: uop of another unit dispatched to the FP queue");
  end
  for (genvar k = 0; k < 2; k++) begin : gen_sva_port
    a_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt[k]))
    else $error("elm_fp_iq: select not one-hot");
    a_gnt_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt[k] & ~(valid_q & ~issued_q)) == '0)
    else $error("elm_fp_iq: select of an empty or issued entry");
  end
  a_gnt_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt[0] & gnt[1]) == '0)
  else $error("elm_fp_iq: two grants of one entry");
  // An entry selected on a speculative FP load wakeup returns to waiting on the load's cancel.
  logic [N-1:0] sva_replay;
  logic [N-1:0] sva_has_spec;
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      sva_replay[e] = valid_q[e] && issued_q[e] && !killed[e] && spec_hit(iss_spec_q[e], ldc_i);
      sva_has_spec[e] = (iss_spec_q[e] != '0);
    end
  end
  c_spec_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sva_replay != '0);
  a_issued_spec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q & issued_q & ~sva_has_spec) == '0)
  else $error("elm_fp_iq: issued entry without pending load speculation");
`endif

endmodule
