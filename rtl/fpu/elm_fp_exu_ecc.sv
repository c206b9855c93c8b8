// elm_fp_exu_ecc: register-file ECC recovery of the FP execution unit.
// I1: the single- and double-bit flags of each FP read whose operand the uop uses, and of the
// integer operand of port 1, are registered and travel with the uop. EX (M0 for the store
// data): a flag counts when the uop is live and the operand was not bypassed from an FP
// result bus of the cycle (the integer operand is never bypassed in EX). The oldest flagged
// uop completes in the next cycle (complete_o): refetch on a single-bit error, cause 19 on a
// double (a double-bit flag wins over a single-bit flag of the same uop). err_o reports the
// lowest counting flag, except the integer operand's single-bit error, which the integer
// execution unit reports with its scrub of the integer file. scrub_go_o writes the FP file's
// held word (scrub_sel_i names its read) only when the report of the cycle is that read's:
// every correction of the FP file has its corrected record.
// Kill: by the registered kill of the previous cycle (kill_mask_i one-hot, kill_all_i).
// Latency: err_o and scrub_go_o one cycle after the read, complete_o one cycle after that.
// Handshake: none.
module elm_fp_exu_ecc
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg     = ElmCfgApplication,
    parameter int unsigned NumRd   = 6,  // FP read ports
    parameter int unsigned NumFpWb = elm_fp_wb_ports(Cfg),
    localparam int unsigned NumChk = NumRd + 1  // FP reads and the integer operand
) (
    // Clock and reset
    input  logic                            clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // I1: checks of the FP reads, whether the uop uses each, and the integer operand's check
    input  logic         [NumRd-1:0]        rd_used_i,
    input  logic         [NumRd-1:0]        rd_checked_i,
    input  logic         [NumRd-1:0]        rd_single_i,
    input  logic         [NumRd-1:0]        rd_double_i,
    input  logic         [NumRd-1:0][7:0]   rd_syndrome_i,
    input  logic                            int_used_i,
    input  elm_rf_check_t                   int_check_i,
    // EX (M0 for store data): register, liveness, ROB index and branch mask of each consumer
    input  elm_preg_t    [NumChk-1:0]       use_preg_i,
    input  logic         [NumChk-1:0]       use_live_i,
    input  elm_rob_idx_t [NumChk-1:0]       use_rob_i,
    input  elm_br_mask_t [NumChk-1:0]       use_br_mask_i,  // resolved bits clear
    // FP result buses of the consumer cycle
    input  elm_wb_t      [NumFpWb-1:0]      bus_i,
    // Scrub of the FP file: port of its held word, and the write of it
    input  logic         [NumRd-1:0]        scrub_sel_i,
    output logic                            scrub_go_o,
    // Registered kill of the previous cycle, correct-branch clear
    input  elm_br_mask_t                    kill_mask_i,
    input  logic                            kill_all_i,
    input  elm_br_mask_t                    clear_bit_i,
    // Error report of the cycle and the ECC completion (refetch or cause 19)
    output elm_err_event_t                  err_o,
    output elm_complete_t                   complete_o
);

  localparam int unsigned ChkInt = NumRd;  // the integer operand of port 1

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_fp_exu_ecc: configuration does not fit the shared struct widths");
  end
  if (NumRd < 1) begin : gen_chk_rd
    $fatal(1, "elm_fp_exu_ecc: NumRd must be at least 1");
  end

  function automatic logic dead(input elm_br_mask_t m, input elm_br_mask_t km, input logic ka);
    return ka || ((m & km) != '0);
  endfunction

  logic         [NumChk-1:0]      chk_single;
  logic         [NumChk-1:0]      chk_double;
  logic         [NumChk-1:0][7:0] chk_syndrome;
  logic         [NumChk-1:0]      ecc_s_q;
  logic         [NumChk-1:0]      ecc_d_q;
  logic         [NumChk-1:0][7:0] ecc_syn_q;
  logic         [NumChk-1:0]      ecc_flag;
  logic                           ecc_sel_v;
  elm_rob_idx_t                   ecc_sel_rob;
  elm_br_mask_t                   ecc_sel_brm;
  logic                           ecc_sel_dbl;
  logic                           ecc_cpl_v_q;
  elm_rob_idx_t                   ecc_cpl_rob_q;
  elm_br_mask_t                   ecc_cpl_brm_q;
  logic                           ecc_cpl_dbl_q;

  // I1: the checks of the reads whose operand the uop uses
  always_comb begin
    for (int unsigned r = 0; r < NumRd; r++) begin
      chk_single[r]   = rd_used_i[r] && rd_checked_i[r] && rd_single_i[r];
      chk_double[r]   = rd_used_i[r] && rd_checked_i[r] && rd_double_i[r];
      chk_syndrome[r] = rd_syndrome_i[r];
    end
    chk_single[ChkInt]   = int_used_i && int_check_i.checked && int_check_i.single;
    chk_double[ChkInt]   = int_used_i && int_check_i.checked && int_check_i.dbl;
    chk_syndrome[ChkInt] = int_check_i.syndrome;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_s_q <= '0;
      ecc_d_q <= '0;
    end else begin
      ecc_s_q <= chk_single;
      ecc_d_q <= chk_double;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NumChk; r++) begin
      if (chk_single[r] || chk_double[r]) begin
        ecc_syn_q[r] <= chk_syndrome[r];
      end
    end
  end

  // EX (M0 for the store data): a flag counts for a live uop whose operand was not bypassed.
  always_comb begin
    for (int unsigned r = 0; r < NumChk; r++) begin
      ecc_flag[r] = (ecc_s_q[r] || ecc_d_q[r]) && use_live_i[r];
      if (r != ChkInt) begin
        for (int unsigned w = 0; w < NumFpWb; w++) begin
          if (bus_i[w].valid && (bus_i[w].pdst == use_preg_i[r])) begin
            ecc_flag[r] = 1'b0;
          end
        end
      end
    end
  end

  // Error report of the cycle: the lowest slot whose flag counts, one cycle after the read.
  // The register file scrubs its held word only when its read is the reported one; an
  // unreported error is found again by a later read.
  logic [NumChk-1:0] ecc_rep;
  logic [NumRd-1:0]  ecc_rep_fp;   // the reported slots of FP reads
  logic [NumRd-1:0]  ecc_rep_low;  // the lowest of them (one-hot)

  always_comb begin
    ecc_rep = ecc_flag;
    ecc_rep[ChkInt] = ecc_flag[ChkInt] && ecc_d_q[ChkInt];
    ecc_rep_fp = ecc_rep[NumRd-1:0];
    ecc_rep_low = ecc_rep_fp & ~(ecc_rep_fp - 1'b1);
    scrub_go_o = (ecc_rep_low & scrub_sel_i) != '0;
  end

  always_comb begin
    err_o = '0;
    for (int r = NumChk - 1; r >= 0; r--) begin
      if (ecc_rep[r]) begin
        err_o.valid    = 1'b1;
        err_o.src      = (r == ChkInt) ? ErrSrcIntRf : ErrSrcFpRf;
        err_o.sev      = ecc_d_q[r] ? SevUncorrected : SevCorrected;
        err_o.addr     = PaddrW'(use_preg_i[r]);
        err_o.syndrome = 16'(ecc_syn_q[r]);
      end
    end
  end

  // Oldest flagged uop (a double-bit flag wins over a single-bit flag of the same uop)
  always_comb begin
    ecc_sel_v   = 1'b0;
    ecc_sel_rob = '0;
    ecc_sel_brm = '0;
    ecc_sel_dbl = 1'b0;
    for (int unsigned r = 0; r < NumChk; r++) begin
      if (ecc_flag[r]) begin
        if (!ecc_sel_v || elm_rob_older(use_rob_i[r], ecc_sel_rob)) begin
          ecc_sel_v   = 1'b1;
          ecc_sel_rob = use_rob_i[r];
          ecc_sel_brm = use_br_mask_i[r];
          ecc_sel_dbl = ecc_d_q[r];
        end else if (use_rob_i[r] == ecc_sel_rob) begin
          ecc_sel_dbl = ecc_sel_dbl || ecc_d_q[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_cpl_v_q   <= 1'b0;
      ecc_cpl_brm_q <= '0;
    end else begin
      ecc_cpl_v_q   <= ecc_sel_v && !dead(ecc_sel_brm, kill_mask_i, kill_all_i);
      ecc_cpl_brm_q <= ecc_sel_brm & ~clear_bit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ecc_sel_v) begin
      ecc_cpl_rob_q <= ecc_sel_rob;
      ecc_cpl_dbl_q <= ecc_sel_dbl;
    end
  end

  always_comb begin
    complete_o           = '0;
    complete_o.valid     = ecc_cpl_v_q && !dead(ecc_cpl_brm_q, kill_mask_i, kill_all_i);
    complete_o.rob_idx   = ecc_cpl_rob_q;
    complete_o.exc_valid = ecc_cpl_dbl_q;
    complete_o.exc_cause = elm_isa_pkg::ExcHwError;
    complete_o.refetch   = !ecc_cpl_dbl_q;
  end

`ifndef SYNTHESIS
  // A scrub write is always a reported single-bit error of an FP read.
  a_scrub_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_go_o |-> err_o.valid && (err_o.src == ErrSrcFpRf) && (err_o.sev == SevCorrected))
  else $error("elm_fp_exu_ecc: FP register-file scrub without a corrected error report");
  a_scrub_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(scrub_sel_i))
  else $error("elm_fp_exu_ecc: scrub held for two read ports");
`endif

endmodule
