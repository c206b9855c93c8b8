// elm_dcache_probe_bind: binds elm_dcache_probe (D-cache streaming accounting) into every
// elm_core instance; it reads the MSHR, prefetcher and load-response nets of u_dcache, the
// load queue's free count and the CSR requests (mcycle window). Testbench only.
module elm_dcache_probe_bind;
  bind elm_core elm_dcache_probe #(
      .N   (Cfg.DcacheMshrs),
      .NP  (Cfg.NumAddrPipes),
      .LdqN(Cfg.LdqEntries)
  ) u_dcache_probe (
      .clk_i      (clk_core),
      .rst_ni     (rst_ni),
      .valid_i    (u_dcache.u_mshr.valid_q),
      .sent_i     (u_dcache.u_mshr.sent_q),
      .alloc_i    (u_dcache.u_mshr.alloc_set),
      .free_i     (u_dcache.u_mshr.free_i),
      .free_id_i  (3'(u_dcache.u_mshr.free_id_i)),
      .req_valid_i(u_dcache.u_mshr.req_valid_o),
      .req_ready_i(u_dcache.u_mshr.req_ready_i),
      .req_id_i   (3'(u_dcache.u_mshr.req_id)),
      .rsp_i      (u_dcache.u_mshr.rsp_i),
      .pf_asked_i (u_dcache.u_prefetch.sel_valid),
      .pf_queued_i(u_dcache.u_prefetch.q_push),
      .pf_taken_i (u_dcache.pf_take),
      .pf_issued_i(u_dcache.pf_issue),
      .ld_rsp_i   (u_dcache.ld_rsp_o),
      .ld_new_i   (u_dcache.mh_alloc_gnt[Cfg.NumAddrPipes-1:0]),
      .ldq_free_i (8'(ldq_free)),
      .csr_req_i  (csr_req)
  );
endmodule
