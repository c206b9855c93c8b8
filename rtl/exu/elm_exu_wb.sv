// elm_exu_wb: write-back registers of the integer ports and the divider's write slot.
// E1 -> WB: each port registers its one-cycle result (ALU, link of a branch, CSR read data);
// the multiplier/divider port (the last one) takes instead, one at a time, the divider's,
// the multiplier's or the FP side's FP-to-integer result. The write-back register is the
// port's result bus of the next cycle (bus_o: register-file write, bypass) and its ROB
// completion (complete_o, with the illegal-CSR or JALR-target fault of port 0).
// Kill: the bus and the completion drop a uop killed by the registered branch resolution
// (br_kill_i, br_ckpt_i) or by flush_i; the checkpoint cleared by a correct branch leaves the
// masks on the way in (br_clear_mask_i). byp_o is the bus without that kill, for the operand
// bypasses: a killed result reaches only consumers that the same resolution or flush kills.
// Write slot: one request toward the issue unit, the divider's first, else the FP side's
// (div_wb_req_o). The issue unit may grant in consecutive cycles (a granted divider drops its
// request in the next cycle, the FP side's buffer moves to its next entry), so FP-to-integer
// results are written one per cycle. The grant (div_wb_gnt_i) goes to the FP side when the
// divider did not request.
// Latency: one cycle from E1 to the bus. Handshake: div_wb_req_o/div_wb_gnt_i, f2i_gnt_o.
module elm_exu_wb
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                   clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // E1 of the ports: live uops, ALU results, the link of port 0's branch, CSR read data
    input  logic            [Cfg.NumAlu-1:0]       e1_live_i,
    input  elm_uop_t        [Cfg.NumAlu-1:0]       e1_uop_i,
    input  logic            [Cfg.NumAlu-1:0][63:0] alu_res_i,
    input  elm_pc_t                                link_i,
    input  elm_csr_rsp_t                           csr_rsp_i,
    // JALR target fault of port 0 (E1) and its faulting address
    input  logic                                   tgt_bad_i,
    input  logic            [63:0]                 tgt_addr_i,
    // Multiplier result (last port)
    input  logic                                   mul_valid_i,
    input  logic            [63:0]                 mul_data_i,
    input  elm_preg_t                              mul_pdst_i,
    input  logic                                   mul_wen_i,
    input  elm_rob_idx_t                           mul_rob_i,
    input  elm_br_mask_t                           mul_brm_i,
    // Divider result (last port, granted slot) and its slot request
    input  logic                                   div_valid_i,
    input  logic            [63:0]                 div_data_i,
    input  elm_preg_t                              div_pdst_i,
    input  logic                                   div_wen_i,
    input  elm_rob_idx_t                           div_rob_i,
    input  elm_br_mask_t                           div_brm_i,
    input  logic                                   div_req_i,
    input  elm_preg_t                              div_req_pdst_i,
    // FP-to-integer results: slot request, grant and result (two cycles after the grant)
    input  elm_wakeup_t                            f2i_req_i,
    output logic                                   f2i_gnt_o,
    input  elm_f2i_res_t                           f2i_res_i,
    // Write slot toward the issue unit
    output elm_wakeup_t                            div_wb_req_o,
    input  logic                                   div_wb_gnt_i,
    // Registered branch resolution (kill, checkpoint, correct-branch clear) and flush
    input  logic                                   br_kill_i,
    input  elm_ckpt_t                              br_ckpt_i,
    input  elm_br_mask_t                           br_clear_mask_i,
    input  logic                                   flush_i,
    // Result buses of the ports and ROB completion
    output elm_wb_t         [Cfg.NumAlu-1:0]       bus_o,
    output elm_wb_t         [Cfg.NumAlu-1:0]       byp_o,  // bus_o without the kill (bypass)
    output elm_complete_t   [Cfg.NumAlu-1:0]       complete_o
);

  localparam int unsigned P = Cfg.NumAlu;
  localparam int unsigned MdPort = P - 1;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_exu_wb: configuration does not fit the shared struct widths");
  end

  function automatic logic killed(input elm_br_mask_t m, input logic kill, input elm_ckpt_t c,
                                  input logic flush);
    return flush || (kill && m[c]);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Write slot of the multiplier/divider port
  // ---------------------------------------------------------------------------------------
  assign div_wb_req_o = div_req_i ? '{valid: 1'b1, pdst: div_req_pdst_i, fp: 1'b0} :
      '{valid: f2i_req_i.valid, pdst: f2i_req_i.pdst, fp: 1'b0};
  assign f2i_gnt_o = div_wb_gnt_i && !div_req_i;

  // ---------------------------------------------------------------------------------------
  // Write-back registers (result bus and completion of the next cycle)
  // ---------------------------------------------------------------------------------------
  logic         [P-1:0]       one_cycle;
  logic         [P-1:0]       wb_valid_d;
  logic         [P-1:0]       wb_wen_d;
  elm_preg_t    [P-1:0]       wb_pdst_d;
  logic         [P-1:0][63:0] wb_data_d;
  elm_rob_idx_t [P-1:0]       wb_rob_d;
  elm_br_mask_t [P-1:0]       wb_brm_d;
  logic         [P-1:0]       wb_exc_d;
  logic         [P-1:0][4:0]  wb_fflags_d;
  logic         [P-1:0]       wb_valid_q;
  logic         [P-1:0]       wb_wen_q;
  elm_preg_t    [P-1:0]       wb_pdst_q;
  logic         [P-1:0][63:0] wb_data_q;
  elm_br_mask_t [P-1:0]       wb_brm_q;
  logic         [P-1:0][4:0]  wb_fflags_q;
  elm_rob_idx_t [P-1:0]       wb_rob_q;
  logic         [P-1:0]       wb_exc_q;
  logic         [P-1:0][31:0] wb_raw_q;
  logic                       wb_tgt_q;   // port 0: JALR target fault (else illegal CSR)
  logic         [63:0]        wb_tgt_addr_q;

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      one_cycle[k] = (e1_uop_i[k].fu == FuAlu) || (e1_uop_i[k].fu == FuBr) ||
          (e1_uop_i[k].fu == FuCsr);
      wb_valid_d[k] = e1_live_i[k] && one_cycle[k];
      wb_wen_d[k]   = e1_uop_i[k].rd_type == RtInt;
      wb_pdst_d[k]  = e1_uop_i[k].pdst;
      wb_rob_d[k]   = e1_uop_i[k].rob_idx;
      wb_brm_d[k]   = e1_uop_i[k].br_mask & ~br_clear_mask_i;
      wb_exc_d[k]   = 1'b0;
      wb_fflags_d[k] = '0;
      unique case (e1_uop_i[k].fu)
        FuBr:    wb_data_d[k] = elm_pc_sext(link_i);
        FuCsr:   wb_data_d[k] = csr_rsp_i.rdata;
        default: wb_data_d[k] = alu_res_i[k];
      endcase
      if ((k == 0) && (e1_uop_i[k].fu == FuCsr)) begin
        wb_exc_d[k] = csr_rsp_i.illegal;
        wb_wen_d[k] = (e1_uop_i[k].rd_type == RtInt) && !csr_rsp_i.illegal;
      end
      if ((k == 0) && (e1_uop_i[k].fu == FuBr)) begin
        wb_exc_d[k] = tgt_bad_i;
      end
      if (k == MdPort) begin
        if (div_valid_i) begin
          wb_valid_d[k] = 1'b1;
          wb_wen_d[k]   = div_wen_i;
          wb_pdst_d[k]  = div_pdst_i;
          wb_data_d[k]  = div_data_i;
          wb_rob_d[k]   = div_rob_i;
          wb_brm_d[k]   = div_brm_i;
          wb_exc_d[k]   = 1'b0;
        end else if (mul_valid_i) begin
          wb_valid_d[k] = 1'b1;
          wb_wen_d[k]   = mul_wen_i;
          wb_pdst_d[k]  = mul_pdst_i;
          wb_data_d[k]  = mul_data_i;
          wb_rob_d[k]   = mul_rob_i;
          wb_brm_d[k]   = mul_brm_i;
          wb_exc_d[k]   = 1'b0;
        end else if (f2i_res_i.valid) begin
          wb_valid_d[k]  = 1'b1;
          wb_wen_d[k]    = 1'b1;
          wb_pdst_d[k]   = f2i_res_i.pdst;
          wb_data_d[k]   = f2i_res_i.data;
          wb_rob_d[k]    = f2i_res_i.rob_idx;
          wb_brm_d[k]    = f2i_res_i.br_mask & ~br_clear_mask_i;
          wb_exc_d[k]    = 1'b0;
          wb_fflags_d[k] = f2i_res_i.fflags;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_brm_q   <= '0;
    end else begin
      wb_valid_q <= wb_valid_d;
      wb_brm_q   <= wb_brm_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < P; k++) begin
      if (wb_valid_d[k]) begin
        wb_wen_q[k]  <= wb_wen_d[k];
        wb_pdst_q[k] <= wb_pdst_d[k];
        wb_data_q[k] <= wb_data_d[k];
        wb_rob_q[k]  <= wb_rob_d[k];
        wb_exc_q[k]  <= wb_exc_d[k];
        wb_fflags_q[k] <= wb_fflags_d[k];
        wb_raw_q[k]  <= e1_uop_i[k].raw;
      end
    end
    if (wb_valid_d[0]) begin
      wb_tgt_q      <= (e1_uop_i[0].fu == FuBr);
      wb_tgt_addr_q <= tgt_addr_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Result buses and completion
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      byp_o[k].valid = wb_valid_q[k] && wb_wen_q[k] && (wb_pdst_q[k] != '0);
      byp_o[k].pdst  = wb_pdst_q[k];
      byp_o[k].fp    = 1'b0;
      byp_o[k].data  = wb_data_q[k];
      bus_o[k]       = byp_o[k];
      bus_o[k].valid = byp_o[k].valid && !killed(wb_brm_q[k], br_kill_i, br_ckpt_i, flush_i);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      complete_o[k]           = '0;
      complete_o[k].valid     = wb_valid_q[k] &&
          !killed(wb_brm_q[k], br_kill_i, br_ckpt_i, flush_i);
      complete_o[k].rob_idx   = wb_rob_q[k];
      complete_o[k].exc_valid = wb_exc_q[k];
      complete_o[k].exc_cause = elm_isa_pkg::ExcIllegalInstr;
      complete_o[k].tval      = wb_exc_q[k] ? {32'b0, wb_raw_q[k]} : '0;
      complete_o[k].fflags    = wb_fflags_q[k];
      if ((k == 0) && wb_tgt_q && wb_exc_q[k]) begin
        complete_o[k].exc_cause = elm_isa_pkg::ExcInstrAccess;
        complete_o[k].tval      = wb_tgt_addr_q;
      end
    end
  end

  // Fields of the uops and inputs that this stage does not use.
  logic unused_inputs;
  assign unused_inputs = (^e1_uop_i) ^ f2i_req_i.fp;

`ifndef SYNTHESIS
  a_md_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {div_valid_i, mul_valid_i, f2i_res_i.valid, e1_live_i[MdPort] && one_cycle[MdPort]}
  ))
  else $error("elm_exu_wb: two results for one write-back register");
  a_div_gnt_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (div_wb_gnt_i && div_req_i) |=> !div_req_i)
  else $error("elm_exu_wb: divider still requesting after its grant");
  a_slot_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2i_gnt_o |-> f2i_req_i.valid)
  else $error("elm_exu_wb: FP-to-integer grant without a request");
`endif

endmodule
