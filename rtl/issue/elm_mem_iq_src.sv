// elm_mem_iq_src: source readiness of the memory issue queue's entries (elm_mem_iq).
// Per dispatch slot, the readiness and load-speculation mask of the address source (prs1),
// the integer store data (prs2 of stores, SC and AMOs) and the FP store data (prs2 in the FP
// file) at allocation (elm_iq_alloc_src: rename busy bit, wakeups of the cycle, recent
// speculative wakeups); per entry, the source state (elm_iq_src): wakeups, the registered
// load cancel and the late cancel of the first cycle after allocation (integer withdrawals
// for the integer sources, FP load withdrawals for the FP store data). A source the entry
// does not read is ready from its allocation on.
// Latency: rdy and spec of an entry from the cycle after its allocation; a wakeup in t gives
// rdy in t+1. Handshake: none.
module elm_mem_iq_src
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg     = ElmCfgApplication,
    parameter int unsigned NumWb   = elm_int_wb_ports(Cfg),
    parameter int unsigned NumRc   = Cfg.NumAlu + 2 * Cfg.NumAddrPipes,
    parameter int unsigned NumFpWk = elm_fp_wb_ports(Cfg),
    parameter int unsigned NumFpRc = 2 * Cfg.NumAddrPipes,
    localparam int unsigned SpecW = LdShadow * Cfg.NumAddrPipes,
    localparam int unsigned N     = Cfg.MemIqEntries,
    localparam int unsigned W     = Cfg.DecodeWidth,
    localparam int unsigned A     = Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Dispatch and allocation: per entry its slot (one-hot) and whether it allocates
    input  elm_uop_t       [W-1:0]                dis_uop_i,
    input  logic           [N-1:0][W-1:0]         alloc_slot_i,
    input  logic           [N-1:0]                alloc_any_i,
    // Entry registers and which of its sources the entry reads
    input  elm_preg_t      [N-1:0]                ent_prs1_i,
    input  elm_preg_t      [N-1:0]                ent_prs2_i,
    input  logic           [N-1:0]                ent_need1_i,
    input  logic           [N-1:0]                ent_need2_i,
    input  logic           [N-1:0]                ent_need_fpd_i,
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
    // Registered load cancels and the withdrawals of the previous cycle (late cancel)
    input  logic           [A-1:0]                ldc_i,
    input  logic           [NumWb-1:0]            lc_valid_i,
    input  elm_preg_t      [NumWb-1:0]            lc_pdst_i,
    input  logic           [A-1:0]                fp_lc_valid_i,
    input  elm_preg_t      [A-1:0]                fp_lc_pdst_i,
    // Source state of each entry in this cycle
    output logic           [N-1:0]                s1_rdy_o,
    output logic           [N-1:0][SpecW-1:0]     s1_spec_o,
    output logic           [N-1:0]                s2_rdy_o,
    output logic           [N-1:0][SpecW-1:0]     s2_spec_o,
    output logic           [N-1:0]                fpd_rdy_o,
    output logic           [N-1:0][SpecW-1:0]     fpd_spec_o
);

  function automatic logic has_data(input elm_rtype_e rs2_type, input elm_fu_e fu);
    return (rs2_type == RtInt) && ((fu == FuSt) || (fu == FuAmo));
  endfunction

  function automatic logic has_fp_data(input elm_rtype_e rs2_type, input elm_fu_e fu);
    return (rs2_type == RtFp) && (fu == FuSt);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Allocation: per slot, then the per-entry view (one-hot mux)
  // ---------------------------------------------------------------------------------------
  logic [W-1:0]            slot_rdy1;
  logic [W-1:0]            slot_rdy2;
  logic [W-1:0][SpecW-1:0] slot_spec1;
  logic [W-1:0][SpecW-1:0] slot_spec2;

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
        .needed_i  (has_data(dis_uop_i[s].rs2_type, dis_uop_i[s].fu) && (dis_uop_i[s].prs2 != '0)),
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

  logic [N-1:0]            ent_new_rdy1;
  logic [N-1:0]            ent_new_rdy2;
  logic [SpecW-1:0]        ent_new_spec1 [N];
  logic [SpecW-1:0]        ent_new_spec2 [N];

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_new_rdy1[e]  = 1'b0;
      ent_new_rdy2[e]  = 1'b0;
      ent_new_spec1[e] = '0;
      ent_new_spec2[e] = '0;
      for (int unsigned s = 0; s < W; s++) begin
        if (alloc_slot_i[e][s]) begin
          ent_new_rdy1[e] |= slot_rdy1[s];
          ent_new_rdy2[e] |= slot_rdy2[s];
          ent_new_spec1[e] |= slot_spec1[s];
          ent_new_spec2[e] |= slot_spec2[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sources: prs1 for the address, prs2 for store data
  // ---------------------------------------------------------------------------------------
  for (genvar e = 0; e < N; e++) begin : gen_ent_src
    elm_iq_src #(
        .NumWb   (NumWb),
        .NumPipes(A),
        .NumLc   (NumWb)
    ) u_src1 (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .preg_i      (ent_prs1_i[e]),
        .alloc_i     (alloc_any_i[e]),
        .alloc_rdy_i (ent_new_rdy1[e]),
        .alloc_spec_i(ent_new_spec1[e]),
        .wk_valid_i  (wk_valid_i),
        .wk_pdst_i   (wk_pdst_i),
        .wk_spec_i   (wk_spec_i),
        .ldc_i       (ldc_i),
        .lc_need_i   (ent_need1_i[e]),
        .lc_valid_i  (lc_valid_i),
        .lc_pdst_i   (lc_pdst_i),
        .rdy_o       (s1_rdy_o[e]),
        .spec_o      (s1_spec_o[e])
    );
    elm_iq_src #(
        .NumWb   (NumWb),
        .NumPipes(A),
        .NumLc   (NumWb)
    ) u_src2 (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .preg_i      (ent_prs2_i[e]),
        .alloc_i     (alloc_any_i[e]),
        .alloc_rdy_i (ent_new_rdy2[e]),
        .alloc_spec_i(ent_new_spec2[e]),
        .wk_valid_i  (wk_valid_i),
        .wk_pdst_i   (wk_pdst_i),
        .wk_spec_i   (wk_spec_i),
        .ldc_i       (ldc_i),
        .lc_need_i   (ent_need2_i[e]),
        .lc_valid_i  (lc_valid_i),
        .lc_pdst_i   (lc_pdst_i),
        .rdy_o       (s2_rdy_o[e]),
        .spec_o      (s2_spec_o[e])
    );
  end

  // ---------------------------------------------------------------------------------------
  // FP store data: prs2 in the FP file, woken by the FP wakeups (an FP load's speculatively);
  // at dispatch the busy bit and the recent FP load wakeups give its state. Integer data parts
  // are always FP-ready.
  // ---------------------------------------------------------------------------------------
  logic [W-1:0]            slot_fpd_rdy;
  logic [W-1:0][SpecW-1:0] slot_fpd_spec;
  logic [N-1:0]            ent_new_fpd_rdy;
  logic [SpecW-1:0]        ent_new_fpd_spec [N];

  for (genvar s = 0; s < W; s++) begin : gen_alloc_fpd
    elm_iq_alloc_src #(
        .NumWb(NumFpWk),
        .NumRc(NumFpRc),
        .SpecW(SpecW)
    ) u_fpd (
        .needed_i  (has_fp_data(dis_uop_i[s].rs2_type, dis_uop_i[s].fu)),
        .preg_i    (dis_uop_i[s].prs2),
        .busy_i    (dis_uop_i[s].prs2_busy),
        .wk_valid_i(fp_wk_valid_i),
        .wk_pdst_i (fp_wk_pdst_i),
        .wk_spec_i (fp_wk_spec_i),
        .rc_valid_i(fp_rc_valid_i),
        .rc_pdst_i (fp_rc_pdst_i),
        .rc_spec_i (fp_rc_spec_i),
        .rc_dead_i ('0),
        .rdy_o     (slot_fpd_rdy[s]),
        .spec_o    (slot_fpd_spec[s])
    );
  end

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ent_new_fpd_rdy[e]  = 1'b0;
      ent_new_fpd_spec[e] = '0;
      for (int unsigned s = 0; s < W; s++) begin
        if (alloc_slot_i[e][s]) begin
          ent_new_fpd_rdy[e] |= slot_fpd_rdy[s];
          ent_new_fpd_spec[e] |= slot_fpd_spec[s];
        end
      end
    end
  end

  for (genvar e = 0; e < N; e++) begin : gen_ent_fpd
    elm_iq_src #(
        .NumWb   (NumFpWk),
        .NumPipes(A),
        .NumLc   (A)
    ) u_fpd (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .preg_i      (ent_prs2_i[e]),
        .alloc_i     (alloc_any_i[e]),
        .alloc_rdy_i (ent_new_fpd_rdy[e]),
        .alloc_spec_i(ent_new_fpd_spec[e]),
        .wk_valid_i  (fp_wk_valid_i),
        .wk_pdst_i   (fp_wk_pdst_i),
        .wk_spec_i   (fp_wk_spec_i),
        .ldc_i       (ldc_i),
        .lc_need_i   (ent_need_fpd_i[e]),
        .lc_valid_i  (fp_lc_valid_i),
        .lc_pdst_i   (fp_lc_pdst_i),
        .rdy_o       (fpd_rdy_o[e]),
        .spec_o      (fpd_spec_o[e])
    );
  end


endmodule
