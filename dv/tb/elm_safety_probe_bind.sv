// elm_safety_probe_bind: binds elm_safety_probe into every elm_core instance, on the
// free-running clock, the safety unit's error inputs, the fault outputs, the uncorrected
// acknowledge, the injection registers and their done pulses, the ECC completions and branch
// kills of u_exu and u_fp_exu and the core clock enable.
// Testbench only.
module elm_safety_probe_bind;
  bind elm_core elm_safety_probe u_safety_probe (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .err_i              (safety_err),
      .fault_corrected_i  (fault_corrected_o),
      .fault_uncorrected_i(fault_uncorrected_o),
      .fault_uncorrected_ack_i(fault_uncorrected_ack_i),
      .fault_fatal_i      (fault_fatal_o),
      .inj_i              (safety_inj),
      .race_i             (u_exu.u_ecc.ecc_cpl_v_q && u_exu.br_kill),
      .race_fp_i          (u_fp_exu.u_ecc.ecc_cpl_v_q && u_fp_exu.br_kill),
      .inj_done_i         (safety_inj_done),
      .core_clk_en_i      (core_clk_en)
  );
endmodule
