// elm_perf_probe_bind: binds the performance probes into every elm_core instance:
// elm_perf_probe (branch resolution to correct-path rename), elm_perf_probe_cpi (cycle
// accounting at dispatch) and elm_perf_probe_misp (per-mispredict timeline and resume-buffer
// hit rate). They read the core's nets and, by hierarchical reference, the D2 register and
// room check of u_rename, the I-cache miss hold of u_icache, the MSHR valid bits of
// u_dcache, the refetch decision of u_commit (also counted as ordering refetches), the front
// end's resume-buffer hit and allocation, its capture fills and chased restart packets, the
// rename D2 register, the branch unit's E1 resolution and the two issue queues' entry state,
// and for the front-end segment's causes rename's stall terms, the D2 free counts, the front
// end's redirects, chase state and second queued packet. Testbench only.
module elm_perf_probe_bind;
  bind elm_core elm_perf_probe #(
      .W(Cfg.DecodeWidth)
  ) u_perf_probe (
      .clk_i      (clk_core),
      .rst_ni     (rst_ni),
      .br_update_i(br_update),
      .flush_i    (flush),
      .ren_valid_i(dec_valid),
      .ren_uop_i  (dec_uop),
      .ren_ready_i(dec_ready),
      .rb_hit_i   (u_frontend.rb_hit),
      .order_refetch_i(u_commit.u_trap_ctrl.refetch_take)
  );

  bind elm_core elm_perf_probe_cpi #(
      .W(Cfg.DecodeWidth)
  ) u_perf_probe_cpi (
      .clk_i          (clk_core),
      .rst_ni         (rst_ni),
      .d2_valid_i     (u_rename.u_d2.d2_valid_q),
      .d2_fire_i      (u_rename.u_d2.d2_fire),
      .d2_uop_i       (u_rename.u_d2.d2_uop),
      .dis_valid_i    (dis_rob_valid),
      .dis_uop_i      (dis_uop),
      .d2_to_int_i    (u_rename.u_d2.u_dispatch.to_int),
      .d2_to_mem_i    (u_rename.u_d2.u_dispatch.to_mem),
      .d2_to_ldq_i    (u_rename.u_d2.u_dispatch.to_ldq),
      .d2_to_stq_i    (u_rename.u_d2.u_dispatch.to_stq),
      .rob_free_i     (8'(rob_free)),
      .int_iq_free_i  (8'(int_iq_free)),
      .mem_iq_free_i  (8'(mem_iq_free)),
      .ldq_free_i     (8'(ldq_free)),
      .stq_free_i     (8'(stq_free)),
      .d1_stall_i     (dec_valid[0] && !dec_ready),
      .ic_miss_held_i (u_icache.u_lookup.f2_hold_q),
      .dc_miss_i      (|u_dcache.u_mshr.valid_q),
      .br_update_i    (br_update),
      .flush_i        (flush),
      .flush_refetch_i(u_commit.u_trap_ctrl.refetch_take),
      .rob_head_idx_i (rob_head_idx),
      .csr_req_i      (csr_req)
  );

  bind elm_core elm_perf_probe_misp #(
      .W         (Cfg.DecodeWidth),
      .NumAlu    (Cfg.NumAlu),
      .NumAp     (Cfg.NumAddrPipes),
      .NInt      (Cfg.IntIqEntries),
      .NMem      (Cfg.MemIqEntries)
  ) u_perf_probe_misp (
      .clk_i          (clk_core),
      .rst_ni         (rst_ni),
      .dis_valid_i    (dis_rob_valid),
      .dis_uop_i      (dis_uop),
      .ren_valid_i    (dec_valid),
      .ren_uop_i      (dec_uop),
      .ren_ready_i    (dec_ready),
      .iss_int_valid_i(iss_int_valid),
      .iss_int_uop_i  (iss_int_uop),
      .iss_mem_valid_i(iss_mem_valid),
      .iss_mem_uop_i  (iss_mem_uop),
      .br_update_i    (br_update),
      .flush_i        (flush),
      .csr_req_i      (csr_req),
      .rb_hit_i       (u_frontend.rb_hit),
      .rb_alloc_i     (u_frontend.rb_alloc),
      .rb_nt_alloc_i  (u_frontend.nt_alloc),
      .rb_pf_fire_i   (u_frontend.fire_pf),
      .fetch_idle_i   (!u_frontend.ic_req_valid_o),
      .rb_cap_fill_i  (u_frontend.cap_fill),
      .chase_go_i     (u_frontend.chase_go),
      .fe_valid_i     (fe_valid),
      .fe_instr_i     (fe_instr),
      .fe_ready_i     (fe_ready),
      .f1_taken_br_i  (u_frontend.f1_pred_taken && (u_frontend.u_fe_f1.f1_cf == elm_pkg::CfBranch)),
      .f1_br_end_i    ({u_frontend.f1_pc_q[elm_pkg::PcW-1:4], u_frontend.f1_end, 1'b0}),
      .f1_rb_ok_i     (u_frontend.rb_alloc_ok),
      .rb_hit_straddle_i(u_frontend.rb_hit_data.straddle),
      .d2_valid_i     (u_rename.u_d2.d2_valid_q),
      .d2_uop_i       (u_rename.u_d2.d2_uop_q),
      .br_resolve_i   (u_exu.u_branch.br_update_d),
      .ld_wakeup_i    (ld_wakeup),
      .iiq_valid_i    (u_issue.u_int_iq.valid_q),
      .iiq_issued_i   (u_issue.u_int_iq.issued_q),
      .iiq_rdy1_i     (u_issue.u_int_iq.s1_rdy),
      .iiq_rdy2_i     (u_issue.u_int_iq.s2_rdy),
      .iiq_req0_i     (u_issue.u_int_iq.req[0]),
      .iiq_gnt0_i     (u_issue.u_int_iq.gnt[0]),
      .iiq_uop_i      (u_issue.u_int_iq.uop_q),
      .miq_valid_i    (u_issue.u_mem_iq.valid_q),
      .miq_waiting_i  (u_issue.u_mem_iq.valid_q & ~u_issue.u_mem_iq.a_iss_q &
                       ~u_issue.u_mem_iq.a_done_q),
      .miq_rdy1_i     (u_issue.u_mem_iq.s1_rdy),
      .miq_ss_block_i (u_issue.u_mem_iq.ss_block),
      .miq_req_i      (u_issue.u_mem_iq.req[0]),
      .miq_gnt_i      (u_issue.u_mem_iq.a_gnt_any),
      .miq_block_i    (u_issue.u_mem_iq.mem_block_q),
      .miq_uop_i      (u_issue.u_mem_iq.uop_q),
      .fq_second_i    (u_frontend.fq_head_valid[1]),
      .d1_valid_i     (dec_valid[0]),
      .d1_fire_i      (u_rename.d1_fire),
      .d1_rest_i      (u_rename.start_q != '0),
      .d1_kill_i      (u_rename.kill),
      .d1_ckpt_ok_i   (u_rename.sel[0]),
      .d1_int_ok_i    (32'(u_rename.int_need) <= 32'(u_rename.int_free_cnt)),
      .d1_fp_ok_i     (32'(u_rename.fp_need) <= 32'(u_rename.fp_free_cnt)),
      .d2_accept_i    (u_rename.d2_accept),
      .d2_to_int_i    (u_rename.u_d2.u_dispatch.to_int),
      .d2_to_mem_i    (u_rename.u_d2.u_dispatch.to_mem),
      .d2_to_fp_i     (u_rename.u_d2.u_dispatch.to_fp),
      .d2_to_ldq_i    (u_rename.u_d2.u_dispatch.to_ldq),
      .d2_to_stq_i    (u_rename.u_d2.u_dispatch.to_stq),
      .rob_free_i     (8'(rob_free)),
      .int_iq_free_i  (8'(int_iq_free)),
      .mem_iq_free_i  (8'(mem_iq_free)),
      .fp_iq_free_i   (8'(fp_iq_free)),
      .ldq_free_i     (8'(ldq_free)),
      .stq_free_i     (8'(stq_free)),
      .fe_restart_i   (u_frontend.kill_all),
      .f1_redirect_i  (u_frontend.f1_redirect),
      .f3_redirect_i  (u_frontend.f3_redir_q),
      .chase_q_i      (u_frontend.u_rb_capture.chase_q),
      .chase_match_i  (u_frontend.u_rb_capture.chase_vec_q != '0),
      .fe_straddle_i  (u_frontend.straddle_q),
      .ic_miss_i      (u_icache.u_lookup.f2_hold_q)
  );
endmodule
