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
      .free_i     (u_dcache.u_mshr.ent_free),
      .req_valid_i(u_dcache.u_mshr.req_valid_o),
      .req_ready_i(u_dcache.u_mshr.req_ready_i),
      .req_id_i   (3'(u_dcache.u_mshr.req_id)),
      .rsp_i      (u_dcache.u_mshr.rsp_i),
      .biu_alloc_id_i(4'(u_biu.alloc_id)),
      .ar_fire_i  (axi_req_int.ar_valid && axi_rsp_i.ar_ready),
      .ar_id_i    (axi_req_int.ar.id),
      .r_fire_i   (axi_rsp_i.r_valid && axi_req_int.r_ready),
      .r_id_i     (axi_rsp_i.r.id),
      .pf_asked_i (u_dcache.u_prefetch.sel_valid),
      .pf_queued_i(u_dcache.u_prefetch.q_push),
      .pf_taken_i (u_dcache.pf_take),
      .pf_issued_i(u_dcache.pf_issue),
      .ld_rsp_i   (u_dcache.ld_rsp_o),
      .ld_new_i   (u_dcache.mh_alloc_gnt[Cfg.NumAddrPipes-1:0]),
      .ldq_free_i (8'(ldq_free)),
      .csr_req_i  (csr_req),
      .req_addr_i (u_dcache.u_mshr.req_o.addr),
      .st_hs_i    (dc_st_valid && dc_st_ready),
      .st_addr_i  (dc_st_req.paddr),
      .pf_cross_i (u_dcache.u_prefetch.q_push && u_dcache.u_prefetch.sel_cross),
      .xlat_rsp_valid_i(pf_xlat_rsp_valid),
      .xlat_rsp_ok_i(pf_xlat_rsp_ok)
  );
endmodule
