// elm_exu_ecc: register-file ECC recovery of the integer execution unit.
// The single- and double-bit flags of each I1 read are registered and travel with the uop
// to its consumer stage (E1 for the integer ports, M0 for the address pipes and the store
// data). There a flag counts when the uop is live and the operand was not bypassed from a
// result bus of the cycle (a bypassed operand never used the array word).
// The oldest flagged uop of the cycle gets a completion in the next cycle: refetch for a
// single-bit error in a data bit (the register file has scrubbed the register), cause 19 for
// a double-bit error; a younger flagged uop of the same cycle is flushed by the older one. A
// single-bit error in a check bit (syndrome of weight one) left the data as read correct: it
// is reported and scrubbed, with no completion (no refetch, the uop's timing unchanged).
// err_o reports the lowest read port whose flag counts, in the consumer cycle; a port in
// scrub_rep_i (the FP side's read, whose uop this unit does not see) is reported, as a
// corrected error, when the register file holds its word for the scrub. scrub_go_o writes
// the held word when the report of the cycle is its read's: every scrub is reported.
// Latency: flag_o and err_o one cycle after the read (combinational from the consumer stage);
// complete_o one cycle after that. Handshake: none; complete_o is dropped when its uop is
// killed by a mispredict or a flush.
module elm_exu_ecc
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    // Read ports: two per integer port, one per address pipe, store data, the FP side's
    localparam int unsigned NumRd = 2 * Cfg.NumAlu + Cfg.NumAddrPipes + 2,
    // Result buses: one per integer port, one per load pipe
    localparam int unsigned NumWb = Cfg.NumAlu + Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // I1: flags of the register-file reads
    input  logic         [NumRd-1:0]       rd_used_i,      // the uop reads an integer operand
    input  logic         [NumRd-1:0]       rd_checked_i,   // the read was checked
    input  logic         [NumRd-1:0]       rd_single_i,    // single-bit error found
    input  logic         [NumRd-1:0]       rd_double_i,    // double-bit error found
    input  logic         [NumRd-1:0][7:0]  rd_syndrome_i,
    // Consumer stage of each read port (one cycle after the read)
    input  elm_preg_t    [NumRd-1:0]       use_preg_i,     // register that was read
    input  logic         [NumRd-1:0]       use_live_i,     // its uop is live in this stage
    input  elm_rob_idx_t [NumRd-1:0]       use_rob_i,
    input  elm_br_mask_t [NumRd-1:0]       use_br_mask_i,  // branch mask, resolved bits clear
    // Result buses of the consumer cycle
    input  elm_wb_t      [NumWb-1:0]       bus_i,
    // Scrub: port of the word the register file holds (reads of the last cycle), ports
    // reported on the scrub alone, and the write of the held word
    input  logic         [NumRd-1:0]       scrub_sel_i,
    input  logic         [NumRd-1:0]       scrub_rep_i,
    output logic                           scrub_go_o,
    // Kill: mispredict of the registered branch update, commit flush
    input  logic                           br_kill_i,
    input  elm_ckpt_t                      br_ckpt_i,
    input  logic                           flush_i,
    // Flags that count, error report and ECC completion
    output logic         [NumRd-1:0]       flag_o,         // flags that ask for a completion
    output elm_err_event_t                 err_o,
    output elm_complete_t                  complete_o
);

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_exu_ecc: configuration does not fit the shared struct widths");
  end

  logic         [NumRd-1:0]      ecc_s_q;
  logic         [NumRd-1:0]      ecc_d_q;
  logic         [NumRd-1:0]      ecc_chk_q;  // single-bit error in a check bit
  logic         [NumRd-1:0]      chk_only;
  logic         [NumRd-1:0]      flag;       // flags that count (error report)
  logic         [NumRd-1:0]      flag_cpl;   // flags that ask for a completion
  logic         [NumRd-1:0][7:0] ecc_syn_q;
  logic                          ecc_sel_v;
  elm_rob_idx_t                  ecc_sel_rob;
  elm_br_mask_t                  ecc_sel_brm;
  logic                          ecc_sel_dbl;
  logic                          ecc_cpl_v_q;
  elm_rob_idx_t                  ecc_cpl_rob_q;
  elm_br_mask_t                  ecc_cpl_brm_q;
  logic                          ecc_cpl_dbl_q;

  // A check-bit column of the code has weight one: a single error with a one-hot syndrome
  // flipped a check bit, and the data bits as read are the stored data.
  always_comb begin
    for (int unsigned r = 0; r < NumRd; r++) begin
      chk_only[r] = (rd_syndrome_i[r] & (rd_syndrome_i[r] - 8'd1)) == 8'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_s_q   <= '0;
      ecc_d_q   <= '0;
      ecc_chk_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRd; r++) begin
        ecc_s_q[r]   <= rd_used_i[r] && rd_checked_i[r] && rd_single_i[r];
        ecc_d_q[r]   <= rd_used_i[r] && rd_checked_i[r] && rd_double_i[r];
        ecc_chk_q[r] <= rd_used_i[r] && rd_checked_i[r] && rd_single_i[r] && chk_only[r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NumRd; r++) begin
      if (rd_checked_i[r]) begin
        ecc_syn_q[r] <= rd_syndrome_i[r];
      end
    end
  end

  // A flag counts for a live uop whose operand no result bus of the cycle replaced.
  always_comb begin
    for (int unsigned r = 0; r < NumRd; r++) begin
      flag[r] = (ecc_s_q[r] || ecc_d_q[r]) && use_live_i[r];
      for (int unsigned w = 0; w < NumWb; w++) begin
        if (bus_i[w].valid && (bus_i[w].pdst == use_preg_i[r])) begin
          flag[r] = 1'b0;
        end
      end
    end
  end

  // Error report of the cycle (the safety unit's record and fault level): the lowest port
  // whose flag counts, i.e. one cycle after the array read that found the error. A read that
  // a bypass replaced or whose uop was killed reports nothing and is not scrubbed (its
  // register is read again, or overwritten, later). The register file scrubs the held word
  // only when its port is the reported one.
  logic [NumRd-1:0] rep;      // reads reported in this cycle if lowest
  logic [NumRd-1:0] rep_low;  // the reported read (one-hot)

  always_comb begin
    rep = flag | (scrub_rep_i & scrub_sel_i);
    rep_low = rep & ~(rep - 1'b1);
    scrub_go_o = (rep_low & scrub_sel_i) != '0;
  end

  always_comb begin
    err_o = '0;
    for (int r = NumRd - 1; r >= 0; r--) begin
      if (rep[r]) begin
        err_o.valid    = 1'b1;
        err_o.src      = ErrSrcIntRf;
        err_o.sev      = ecc_d_q[r] ? SevUncorrected : SevCorrected;
        err_o.addr     = PaddrW'(use_preg_i[r]);
        err_o.syndrome = 16'(ecc_syn_q[r]);
      end
    end
  end

  // Oldest flagged uop (a double-bit flag wins over a single-bit flag of the same uop); a
  // check-bit error asks for no completion. flag_o is flag_cpl: a consumer that holds back its
  // uop's effect for the refetch (the CSR write) must not do so for a check-bit error.
  assign flag_cpl = flag & ~ecc_chk_q;
  assign flag_o   = flag_cpl;

  always_comb begin
    ecc_sel_v   = 1'b0;
    ecc_sel_rob = '0;
    ecc_sel_brm = '0;
    ecc_sel_dbl = 1'b0;
    for (int unsigned r = 0; r < NumRd; r++) begin
      if (flag_cpl[r]) begin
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
      ecc_cpl_v_q   <= ecc_sel_v;
      ecc_cpl_brm_q <= ecc_sel_brm;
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
    complete_o.valid     = ecc_cpl_v_q && !flush_i && !(br_kill_i && ecc_cpl_brm_q[br_ckpt_i]);
    complete_o.rob_idx   = ecc_cpl_rob_q;
    complete_o.exc_valid = ecc_cpl_dbl_q;
    complete_o.exc_cause = elm_isa_pkg::ExcHwError;
    complete_o.refetch   = !ecc_cpl_dbl_q;
  end

`ifndef SYNTHESIS
  // The race of the test plan: a mispredict resolves in the cycle of an ECC completion.
  c_ecc_mispredict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ecc_cpl_v_q && br_kill_i);
  // A completion is only ever raised for a flag of the previous cycle.
  a_cpl_from_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_cpl_v_q |-> $past(|flag_cpl))
  else $error("elm_exu_ecc: ECC completion without a flag");
  // A held scrub is always a single-bit error of a checked read; its report is corrected.
  a_scrub_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_go_o |-> err_o.valid && (err_o.sev == SevCorrected))
  else $error("elm_exu_ecc: scrub without a corrected error report");
  a_scrub_rep_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flag & scrub_rep_i) == '0)
  else $error("elm_exu_ecc: a port reported on the scrub alone has a counting flag");
  // A check-bit error is a single-bit error.
  a_chk_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ecc_chk_q & ~ecc_s_q) == '0)
  else $error("elm_exu_ecc: check-bit error without a single-bit flag");
`endif

endmodule
