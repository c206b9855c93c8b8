// elm_coh_bind: binds the coherence probe (elm_coh_probe) and the memory checker
// (elm_coh_checker) into every elm_core instance. Hierarchical references: the D-cache's
// MSHRs (u_dcache.u_mshr valid_q, sent_q, beat_q, line_q, alloc_set), the prefetcher's queue
// and allocations (u_prefetch q_valid_q, q_line_q; pf_issue, sn_busy), write-back buffer (u_wbbuf
// valid_q,
// line_q), reservation (u_atomic resv_valid_q, resv_line_q) and merge buffer (u_merge state_q,
// row_q); the LSU's queues (lq_entries, lq_valid, lq_head, sq_entries, sq_valid, sq_cmt), its
// dispatch inputs, atomic response (amo_done, amo_data, amo_exc) and the load queue's snoop
// marks (u_ldq.snoop_mark); the I-cache miss slots (u_icache.u_miss st_q, line_q); the commit
// unit's retire_o and the register files (as elm_commit_monitor_bind). Testbench only.
module elm_coh_bind;
  bind elm_core elm_coh_probe #(
      .Cfg      (Cfg),
      .MbEntries((Cfg.NumAddrPipes > 1) ? 4 : 2)
  ) u_coh_probe (
      .clk_i          (clk_core),
      .rst_ni         (rst_ni),
      .ac_hs_i        (snoop_req_i.ac_valid && snoop_rsp_o.ac_ready),
      .ac_i           (snoop_req_i.ac),
      .mshr_valid_i   (u_dcache.u_mshr.valid_q),
      .mshr_sent_i    (u_dcache.u_mshr.sent_q),
      .mshr_beat_i    (u_dcache.u_mshr.beat_q),
      .mshr_line_i    (u_dcache.u_mshr.line_q),
      .mshr_alloc_i   (u_dcache.u_mshr.alloc_set),
      .pf_q_valid_i   (4'(u_dcache.u_prefetch.q_valid_q)),
      .pf_q_line_i    (u_dcache.u_prefetch.q_line_q),
      .pf_issue_i     (u_dcache.pf_issue),
      .pf_issue_id_i  (3'(u_dcache.mh_alloc_id[Cfg.NumAddrPipes])),
      .pf_issue_snp_i (u_dcache.sn_busy &&
                       (u_dcache.sn_line == u_dcache.mh_alloc_line[Cfg.NumAddrPipes])),
      .refill_i       (dc_refill),
      .wb_valid_i     (u_dcache.u_wbbuf.valid_q),
      .wb_line_i      (u_dcache.u_wbbuf.line_q),
      .resv_valid_i   (u_dcache.u_atomic.resv_valid_q),
      .resv_line_i    (u_dcache.u_atomic.resv_line_q),
      .mb_state_i     (u_dcache.u_merge.state_q),
      .mb_row_i       (u_dcache.u_merge.row_q),
      .lq_i           (u_lsu.lq_entries),
      .lq_valid_i     (u_lsu.lq_valid),
      .lq_head_i      (u_lsu.lq_head),
      .lq_mark_i      (u_lsu.u_ldq.snoop_mark),
      .sq_i           (u_lsu.sq_entries),
      .sq_valid_i     (u_lsu.sq_valid),
      .dis_uop_i      (u_lsu.dis_uop_i),
      .dis_valid_i    (u_lsu.dis_valid_i),
      .lsu_inv_valid_i(u_lsu.snoop_inv_valid_i),
      .lsu_inv_line_i (u_lsu.snoop_inv_line_i),
      .ic_state_i     (u_icache.u_miss.st_q),
      .ic_line_i      (u_icache.u_miss.line_q)
  );

  bind elm_core elm_coh_checker #(
      .Cfg(Cfg)
  ) u_coh_checker (
      .clk_i      (clk_core),
      .rst_ni     (rst_ni),
      .retire_i   (u_commit.retire_o),
      .rf_i       (u_exu.u_int_rf.rf_q),
      .fp_rf_i    (u_fp_exu.u_fp_rf.rf_q),
      .lq_i       (u_lsu.lq_entries),
      .lq_head_i  (u_lsu.lq_head),
      .sq_i       (u_lsu.sq_entries),
      .sq_cmt_i   (u_lsu.sq_cmt),
      .dis_uop_i  (u_lsu.dis_uop_i),
      .dis_valid_i(u_lsu.dis_valid_i),
      .amo_done_i (u_lsu.amo_done),
      .amo_data_i (u_lsu.amo_data),
      .amo_exc_i  (u_lsu.amo_exc)
  );
endmodule
