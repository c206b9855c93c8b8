// elm_lsu_replay_probe_bind: binds elm_lsu_replay_probe into every elm_lsu_pipe (the M2
// outcome of each address pipe, from its elm_lsu_m2) and elm_dc_nack_probe into every
// elm_dcache_pipe (the
// reasons of the D-cache's load nacks). Testbench only.
module elm_lsu_replay_probe_bind;
  bind elm_lsu_pipe elm_lsu_replay_probe u_replay_probe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .m2_i         (m2_q),
      .live_i       (m2_live),
      .fault_i      (u_m2.fault),
      .tlb_ok_i     (u_m2.tlb_ok),
      .device_i     (tlb_rsp_i.pma.device),
      .pred_wait_i  (u_m2.pred_wait),
      .stall_data_i (u_m2.stall_data),
      .stall_drain_i(u_m2.stall_drain),
      .need_cache_i (u_m2.need_cache),
      .first_cross_i(u_m2.first_cross),
      .kept_i       (u_m2.s_kept && u_m2.s_live),
      .rsp_i        (dc_ld_rsp_i)
  );

  bind elm_dcache_pipe elm_dc_nack_probe #(
      .Cfg(Cfg)
  ) u_dc_nack_probe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ld_req_i  (ld_req_i),
      .ctl_dreq_i(ctl_dreq_i),
      .m2_valid_i(m2_valid),
      .m2_go_i   (m2_go),
      .hist_hit_i(hist_hit),
      .mb_hit_i  (mb_hit_i),
      .ld_tag_i  (ld_tag_i),
      .ld_rsp_i  (ld_rsp_o)
  );
endmodule
