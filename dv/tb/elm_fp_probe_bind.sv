// elm_fp_probe_bind: binds elm_fp_probe into every elm_core instance, on the memory queue's
// address and store-data selects of u_issue, the FP queue's selects of u_fp_issue, the LSU
// load cancels, the FP queue's replay and pending-speculation state (u_fp_issue.u_fp_iq), the
// FP-to-integer result and the flush and branch kill. Testbench only.
module elm_fp_probe_bind;
  bind elm_core elm_fp_probe #(
      .NA(Cfg.NumAddrPipes),
      .NF(Cfg.FpIqEntries)
  ) u_fp_probe (
      .clk_i          (clk_core),
      .rst_ni         (rst_ni),
      .mem_sel_valid_i(u_issue.mem_sel_valid),
      .mem_sel_uop_i  (u_issue.mem_sel_uop),
      .std_sel_valid_i(u_issue.std_sel_valid),
      .std_sel_uop_i  (u_issue.std_sel_uop),
      .fp_sel_valid_i (u_fp_issue.sel_valid),
      .fp_sel_uop_i   (u_fp_issue.sel_uop),
      .ld_cancel_i    (ld_cancel),
      .fp_replay_i    (u_fp_issue.u_fp_iq.sva_replay),
      .fp_pending_i   (u_fp_issue.u_fp_iq.valid_q & u_fp_issue.u_fp_iq.issued_q),
      .f2i_res_valid_i(f2i_res.valid),
      .flush_i        (flush.valid),
      .br_kill_i      (br_update.valid && br_update.mispredict)
  );
endmodule
