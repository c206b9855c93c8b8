// elm_cov_bind: binds the functional-coverage modules of dv/cov into every elm_core instance
// (and elm_cov_stlf into every elm_lsu_pipe instance). Only the coverage build of the
// top-level model compiles this file (dv/cov/cov.mk, --coverage-user). Hierarchical
// references: u_frontend.fq_count (fetch-queue packets), u_commit.u_trap_ctrl.cmd_o (the
// commit decision; with elm_core's retire count and WFI sleep) and the signals of
// u_dcache.u_mshr, u_dcache.u_snoop (op_valid_o, op_o, line_o), u_dcache.u_wbbuf.valid_q;
// in elm_lsu_pipe its M2 forwarding signals. Each covergroup is named once
// in coverage.dat, so instances add up.
module elm_cov_bind;
  bind elm_core elm_cov_occupancy #(
      .Cfg(Cfg)
  ) u_cov_occupancy (
      .clk_i        (clk_core),
      .rst_ni       (rst_core_n),
      .rob_free_i   (rob_free),
      .int_iq_free_i(int_iq_free),
      .mem_iq_free_i(mem_iq_free),
      .ldq_free_i   (ldq_free),
      .stq_free_i   (stq_free),
      .fq_count_i   (u_frontend.fq_count),
      .fe_valid_i   (fe_valid),
      .fp_iq_free_i (fp_iq_free),
      .mshr_valid_i (u_dcache.u_mshr.valid_q),
      .wb_valid_i   (u_dcache.u_wbbuf.valid_q)
  );

  bind elm_core elm_cov_hazard #(
      .Cfg(Cfg)
  ) u_cov_hazard (
      .clk_i          (clk_core),
      .rst_ni         (rst_core_n),
      .wakeup_i       (wakeup),
      .iss_int_valid_i(iss_int_valid),
      .iss_int_uop_i  (iss_int_uop),
      .iss_mem_valid_i(iss_mem_valid),
      .iss_mem_uop_i  (iss_mem_uop),
      .iss_std_valid_i(iss_std_valid),
      .iss_std_uop_i  (iss_std_uop)
  );

  bind elm_core elm_cov_fp_hazard #(
      .Cfg(Cfg)
  ) u_cov_fp_hazard (
      .clk_i          (clk_core),
      .rst_ni         (rst_core_n),
      .iss_fp_valid_i (iss_fp_valid),
      .iss_fp_uop_i   (iss_fp_uop),
      .iss_mem_valid_i(iss_mem_valid),
      .iss_mem_uop_i  (iss_mem_uop),
      .iss_std_valid_i(iss_std_valid),
      .iss_std_uop_i  (iss_std_uop)
  );

  bind elm_core elm_cov_trap u_cov_trap (
      .clk_i       (clk_core),
      .rst_ni      (rst_core_n),
      .cmd_i       (u_commit.u_trap_ctrl.cmd_o),
      .priv_i      (csr_ctrl.priv),
      .head0_i     (rob_head[0]),
      .flush_i     (flush),
      .retire_cnt_i(rob_retire_cnt),
      .wfi_sleep_i (wfi_sleep)
  );

  bind elm_core elm_cov_mshr #(
      .Cfg(Cfg)
  ) u_cov_mshr (
      .clk_i      (clk_core),
      .rst_ni     (rst_core_n),
      .ld_rsp_i   (dc_ld_rsp),
      .alloc_req_i(u_dcache.u_mshr.alloc_req_i),
      .alloc_gnt_i(u_dcache.u_mshr.alloc_gnt_o),
      .lk_hit_i   (u_dcache.u_mshr.lk_hit_o),
      .valid_i    (u_dcache.u_mshr.valid_q),
      .sent_i     (u_dcache.u_mshr.sent_q),
      .beat_i     (u_dcache.u_mshr.beat_q),
      .line_i     (u_dcache.u_mshr.line_q),
      .wb_valid_i (u_dcache.u_mshr.wb_valid_i),
      .wb_line_i  (u_dcache.u_mshr.wb_line_i),
      .req_fire_i (u_dcache.u_mshr.req_valid_o && u_dcache.u_mshr.req_ready_i),
      .req_id_i   (u_dcache.u_mshr.req_id),
      .rsp_i      (u_dcache.u_mshr.rsp_i),
      .snoop_op_valid_i(u_dcache.u_snoop.op_valid_o),
      .snoop_op_i      (u_dcache.u_snoop.op_o),
      .snoop_line_i    (u_dcache.u_snoop.line_o)
  );

  bind elm_lsu_pipe elm_cov_stlf #(
      .Cfg(Cfg)
  ) u_cov_stlf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ld_i         (m2_live && is_ld && tlb_ok && !fault &&
                     !tlb_rsp_i.pma.device),
      .ld_stq_idx_i (m2_q.stq_idx),
      .s_live_i     (s_live),
      .s_full_i     (s_full),
      .stall_data_i (stall_data),
      .stall_drain_i(stall_drain),
      .need_cache_i (need_cache),
      .others_only_i(m2_fwd_q.others_only),
      .sq_entries_i (sq_entries_i),
      .sq_valid_i   (sq_valid_i),
      .sq_head_i    (sq_head_i)
  );
endmodule
