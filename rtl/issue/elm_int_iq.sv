// elm_int_iq: integer issue queue (Cfg.IntIqEntries entries, Cfg.NumAlu select ports).
// Allocation (D2): up to DecodeWidth uops into the lowest free entries; each uop gets its port
// here: branches and CSR uops port 0, multiplies and divides the last port (the same port 0
// with one ALU); ALU uops are bound to no port. Port 0 picks the oldest ready entry it may
// take through the age matrix (I0); with two ports, port 1 picks its oldest ready entry, or
// its second oldest when the oldest is the ALU uop port 0 picked in the same cycle, so the
// two oldest ready ALU uops issue together whatever their order of dispatch. An entry stays
// allocated after select until its load speculation resolves: it is freed when the mask ages
// out and returns to waiting when a load it depends on is cancelled. Serializing uops request
// only at the ROB head (one cycle after the ROB's head register names them). A mispredict
// kills entries by branch mask, a flush kills all.
// Latency: allocation in t, select from t+1; a wakeup in t allows select in t+1.
// Handshake: dispatch obeys free_o (a registered lower bound of the free entries).
module elm_int_iq
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg      = ElmCfgApplication,
    parameter int unsigned NumWb    = elm_int_wb_ports(Cfg),
    parameter int unsigned NumRc    = Cfg.NumAlu + 2 * Cfg.NumAddrPipes,
    localparam int unsigned SpecW = LdShadow * Cfg.NumAddrPipes,
    localparam int unsigned N     = Cfg.IntIqEntries,
    localparam int unsigned W     = Cfg.DecodeWidth,
    localparam int unsigned P     = Cfg.NumAlu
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
    // Registered load cancels
    input  logic           [Cfg.NumAddrPipes-1:0] ldc_i,
    // Busy-table withdrawals of the previous cycle, registered (late cancel of new entries)
    input  logic           [NumWb-1:0]            lc_valid_i,
    input  elm_preg_t      [NumWb-1:0]            lc_pdst_i,
    // Select conditions
    input  elm_rob_idx_t                          rob_head_i,
    input  logic           [P-1:0]                allow_1c_i,   // single-cycle uops
    input  logic           [P-1:0]                allow_mul_i,  // multiplies
    input  logic           [P-1:0]                allow_div_i,  // divides
    // Branch resolution and flush
    input  elm_br_update_t                        br_update_i,
    input  elm_flush_t                            flush_i,
    // Select (I0), combinational
    output logic           [P-1:0]                sel_valid_o,
    output elm_uop_t       [P-1:0]                sel_uop_o,
    output logic           [P-1:0][SpecW-1:0]     sel_spec_o,   // union of source masks
    output logic           [P-1:0]                sel_mul_o,
    output logic           [P-1:0]                sel_div_o
);

  if (N >= (1 << IqCntW)) begin : gen_chk_free_w
    $fatal(1, "elm_int_iq: the entry count does not fit the free count");
  end

  localparam int unsigned CntW = $clog2(N + 1);
  localparam int unsigned SlotCntW = $clog2(W + 1);
  localparam int unsigned PortW = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned MdPort = P - 1;  // multiplier and divider port

  if (N < 2 || N > 63) begin : gen_chk_n
    $fatal(1, "elm_int_iq: IntIqEntries must be 2 to 63");
  end
  if (P < 1 || P > 2) begin : gen_chk_p
    $fatal(1, "elm_int_iq: NumAlu must be 1 or 2");
  end

  typedef enum logic [1:0] {
    Cls1c  = 2'd0,  // ALU, branch, CSR: result one cycle after E1
    ClsMul = 2'd1,
    ClsDiv = 2'd2
  } cls_e;

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  elm_uop_t                  uop_q   [N];   // payload, written at allocation
  logic         [N-1:0]      valid_q;
  logic         [N-1:0]      issued_q;     // selected, load speculation not yet resolved
  logic         [SpecW-1:0]  iss_spec_q [N];
  elm_br_mask_t              brm_q   [N];
  logic         [PortW-1:0]  port_q  [N];   // port of a bound uop
  logic         [N-1:0]      any_q;        // ALU uop: either port
  cls_e                      cls_q   [N];

  logic         [N-1:0]      s1_rdy;
  logic         [N-1:0]      s2_rdy;
  logic         [SpecW-1:0]  s1_spec [N];
  logic         [SpecW-1:0]  s2_spec [N];

  // ---------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------
  logic [W-1:0][SlotCntW-1:0] rank;       // position of a slot among this cycle's uops
  logic [W-1:0][N-1:0]        nth_free;   // the r-th free entry
  logic [W-1:0][N-1:0]        alloc_vec;  // per slot, one-hot entry
  logic [N-1:0]               alloc_any;
  logic [N-1:0][W-1:0]        alloc_slot; // per entry, one-hot slot
  logic [W-1:0]               slot_rdy1;
  logic [W-1:0]               slot_rdy2;
  logic [W-1:0][SpecW-1:0]    slot_spec1;
  logic [W-1:0][SpecW-1:0]    slot_spec2;
  logic [W-1:0][PortW-1:0]    slot_port;
  logic [W-1:0]               slot_any;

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

  // Port of each incoming uop; ALU uops take whichever port selects them.
  always_comb begin
    for (int unsigned s = 0; s < W; s++) begin
      slot_port[s] = '0;
      slot_any[s]  = 1'b0;
      if (P > 1) begin
        if ((dis_uop_i[s].fu == FuMul) || (dis_uop_i[s].fu == FuDiv)) begin
          slot_port[s] = PortW'(MdPort);
        end else if (dis_uop_i[s].fu == FuAlu) begin
          slot_any[s] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < W; s++) begin : gen_alloc_src
    elm_iq_alloc_src #(
        .NumWb(NumWb),
        .NumRc(NumRc),
        .SpecW(SpecW)
    ) u_src1 (
        .needed_i  ((dis_uop_i[s].rs1_type == RtInt) && (dis_uop_i[s].prs1 != '0)),
        .preg_i    (dis_uop_i[s].prs1),
        .busy_i    (dis_uop_i[s].prs1_busy),
        .wk_valid_i(wk_valid_i),
        .wk_pdst_i (wk_pdst_i),
        .wk_spec_i (wk_spec_i),
        .rc_valid_i(rc_valid_i),
        .rc_pdst_i (rc_pdst_i),
        .rc_spec_i (rc_spec_i),
        .rc_dead_i (rc_dead_i),
        .rdy_o     (slot_rdy1[s]),
        .spec_o    (slot_spec1[s])
    );
    elm_iq_alloc_src #(
        .NumWb(NumWb),
        .NumRc(NumRc),
        .SpecW(SpecW)
    ) u_src2 (
        .needed_i  ((dis_uop_i[s].rs2_type == RtInt) && (dis_uop_i[s].prs2 != '0)),
        .preg_i    (dis_uop_i[s].prs2),
        .busy_i    (dis_uop_i[s].prs2_busy),
        .wk_valid_i(wk_valid_i),
        .wk_pdst_i (wk_pdst_i),
        .wk_spec_i (wk_spec_i),
        .rc_valid_i(rc_valid_i),
        .rc_pdst_i (rc_pdst_i),
        .rc_spec_i (rc_spec_i),
        .rc_dead_i (rc_dead_i),
        .rdy_o     (slot_rdy2[s]),
        .spec_o    (slot_spec2[s])
    );
  end

  // Per-entry view of the allocating slot (one-hot mux)
  elm_uop_t              ent_new_uop [N];
  logic     [N-1:0]      ent_new_rdy1;
  logic     [N-1:0]      ent_new_rdy2;
  logic     [SpecW-1:0]  ent_new_spec1 [N];
  logic     [SpecW-1:0]  ent_new_spec2 [N];
  logic     [PortW-1:0]  ent_new_port [N];
  logic     [N-1:0]      ent_new_any;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_new_uop[e]   = '0;
      ent_new_rdy1[e]  = 1'b0;
      ent_new_rdy2[e]  = 1'b0;
      ent_new_spec1[e] = '0;
      ent_new_spec2[e] = '0;
      ent_new_port[e]  = '0;
      ent_new_any[e]   = 1'b0;
      for (int unsigned s = 0; s < W; s++) begin
        if (alloc_slot[e][s]) begin
          ent_new_uop[e] |= dis_uop_i[s];
          ent_new_rdy1[e] |= slot_rdy1[s];
          ent_new_rdy2[e] |= slot_rdy2[s];
          ent_new_spec1[e] |= slot_spec1[s];
          ent_new_spec2[e] |= slot_spec2[s];
          ent_new_port[e] |= slot_port[s];
          ent_new_any[e] |= slot_any[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------------------
  for (genvar e = 0; e < N; e++) begin : gen_ent_src
    elm_iq_src #(
        .NumWb   (NumWb),
        .NumPipes(Cfg.NumAddrPipes),
        .NumLc   (NumWb)
    ) u_src1 (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .preg_i      (uop_q[e].prs1),
        .alloc_i     (alloc_any[e]),
        .alloc_rdy_i (ent_new_rdy1[e]),
        .alloc_spec_i(ent_new_spec1[e]),
        .wk_valid_i  (wk_valid_i),
        .wk_pdst_i   (wk_pdst_i),
        .wk_spec_i   (wk_spec_i),
        .ldc_i       (ldc_i),
        .lc_need_i   (uop_q[e].rs1_type == RtInt),
        .lc_valid_i  (lc_valid_i),
        .lc_pdst_i   (lc_pdst_i),
        .rdy_o       (s1_rdy[e]),
        .spec_o      (s1_spec[e])
    );
    elm_iq_src #(
        .NumWb   (NumWb),
        .NumPipes(Cfg.NumAddrPipes),
        .NumLc   (NumWb)
    ) u_src2 (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .preg_i      (uop_q[e].prs2),
        .alloc_i     (alloc_any[e]),
        .alloc_rdy_i (ent_new_rdy2[e]),
        .alloc_spec_i(ent_new_spec2[e]),
        .wk_valid_i  (wk_valid_i),
        .wk_pdst_i   (wk_pdst_i),
        .wk_spec_i   (wk_spec_i),
        .ldc_i       (ldc_i),
        .lc_need_i   (uop_q[e].rs2_type == RtInt),
        .lc_valid_i  (lc_valid_i),
        .lc_pdst_i   (lc_pdst_i),
        .rdy_o       (s2_rdy[e]),
        .spec_o      (s2_spec[e])
    );
  end

  // ---------------------------------------------------------------------------------------
  // ROB head: a serializing uop requests from the cycle after the head register of the ROB
  // names it (a registered compare, off the select path). Once at the head it stays there
  // until it issues and completes, so the flag is never stale while the entry waits.
  // ---------------------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------------------
  // Select (I0)
  // ---------------------------------------------------------------------------------------
  logic [P-1:0][N-1:0] req;
  logic [P-1:0][N-1:0] oldest;
  logic [P-1:0][N-1:0] second;
  logic [P-1:0][N-1:0] gnt;
  logic [N-1:0]        gnt_any;

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      for (int unsigned e = 0; e < N; e++) begin
        logic allowed;
        unique case (cls_q[e])
          ClsMul:  allowed = allow_mul_i[k];
          ClsDiv:  allowed = allow_div_i[k];
          default: allowed = allow_1c_i[k];
        endcase
        req[k][e] = valid_q[e] && !issued_q[e] && (any_q[e] || (port_q[e] == PortW'(k))) &&
            allowed &&
            s1_rdy[e] && s2_rdy[e] && (!uop_q[e].serialize || at_head_q[e]);
      end
    end
  end

  elm_iq_age_matrix #(
      .N     (N),
      .Slots (W),
      .NumReq(P)
  ) u_age (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .alloc_i   (alloc_vec),
      .occupied_i(valid_q),
      .req_i     (req),
      .oldest_o  (oldest),
      .second_o  (second)
  );

  // Port 0 takes its oldest requester. A later port takes its oldest unless that is the
  // entry port 0 took (an ALU uop requesting on both), then its second oldest; the two picks
  // and the compare are parallel, one AND-OR level and a 2:1 mux after the age matrix.
  // The second oldest of port 1 differs from the oldest of port 1, so never equals port 0's.
  always_comb begin
    gnt[0] = oldest[0];
    for (int unsigned k = 1; k < P; k++) begin
      gnt[k] = ((oldest[k] & oldest[0]) != '0) ? second[k] : oldest[k];
    end
  end

  // The second-oldest picks of port 0 are not used.
  logic unused_second0;
  assign unused_second0 = ^second[0];

  always_comb begin
    gnt_any = '0;
    for (int unsigned k = 0; k < P; k++) begin
      gnt_any |= gnt[k];
      sel_valid_o[k] = |gnt[k];
      sel_uop_o[k]   = '0;
      sel_spec_o[k]  = '0;
      sel_mul_o[k]   = 1'b0;
      sel_div_o[k]   = 1'b0;
      for (int unsigned e = 0; e < N; e++) begin
        if (gnt[k][e]) begin
          sel_uop_o[k] |= uop_q[e];
          sel_spec_o[k] |= s1_spec[e] | s2_spec[e];
          sel_mul_o[k] |= (cls_q[e] == ClsMul);
          sel_div_o[k] |= (cls_q[e] == ClsDiv);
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

  function automatic logic spec_hit(input logic [SpecW-1:0] m,
                                    input logic [Cfg.NumAddrPipes-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  logic [N-1:0] killed;
  logic         br_kill;
  logic         br_clear;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      issued_q     <= '0;
      any_q        <= '0;
      for (int unsigned e = 0; e < N; e++) begin
        iss_spec_q[e] <= '0;
        brm_q[e]      <= '0;
        port_q[e]     <= '0;
        cls_q[e]      <= Cls1c;
      end
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_any[e]) begin
          valid_q[e]    <= 1'b1;
          issued_q[e]   <= 1'b0;
          iss_spec_q[e] <= '0;
          brm_q[e]      <= ent_new_uop[e].br_mask &
              ~(br_clear ? (elm_br_mask_t'(1) << br_update_i.ckpt) : '0);
          port_q[e]     <= ent_new_port[e];
          any_q[e]      <= ent_new_any[e];
          cls_q[e]      <= (ent_new_uop[e].fu == FuMul) ? ClsMul :
                           (ent_new_uop[e].fu == FuDiv) ? ClsDiv : Cls1c;
        end else if (valid_q[e]) begin
          if (br_clear) begin
            brm_q[e][br_update_i.ckpt] <= 1'b0;
          end
          if (killed[e]) begin
            valid_q[e]  <= 1'b0;
            issued_q[e] <= 1'b0;
          end else if (gnt_any[e]) begin
            // Leaves at once when no source is speculative, else waits for resolution.
            iss_spec_q[e] <= spec_age(s1_spec[e] | s2_spec[e]);
            issued_q[e]   <= 1'b1;
            valid_q[e]    <= (spec_age(s1_spec[e] | s2_spec[e]) != '0);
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

  // Payload: datapath, written only at allocation
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_any[e]) begin
        uop_q[e] <= ent_new_uop[e];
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
  else $error("elm_int_iq: dispatch beyond the free entries");
  for (genvar s = 0; s < W; s++) begin : gen_sva_slot
    a_alloc_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dis_valid_i[s] |-> alloc_vec[s] != '0)
    else $error("elm_int_iq: allocation found no free entry");
  end
  for (genvar k = 0; k < P; k++) begin : gen_sva_port
    a_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt[k]))
    else $error("elm_int_iq: select not one-hot");
    a_gnt_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (gnt[k] & ~(valid_q & ~issued_q & s1_rdy & s2_rdy)) == '0)
    else $error("elm_int_iq: select of an entry without ready operands");
    for (genvar j = k + 1; j < P; j++) begin : gen_pair
      a_gnt_disjoint :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt[k] & gnt[j]) == '0)
      else $error("elm_int_iq: two grants of one entry");
    end
  end
`endif

endmodule
