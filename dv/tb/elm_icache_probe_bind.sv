// elm_icache_probe_bind: binds elm_icache_probe into every elm_icache_lookup instance, on
// its first-F2-cycle flag, the ITLB answer of the F2 request, the hit vector, the hit of the
// predicted way and the F2 address. Testbench only.
module elm_icache_probe_bind;
  bind elm_icache_lookup elm_icache_probe u_icache_probe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .first_i   (f2_first),
      .usable_i  (tlb_i.hit && !tlb_i.page_fault && !tlb_i.access_fault && tlb_i.pma.cacheable),
      .hit_i     (hit_vec != '0),
      .pred_hit_i(pred_hit),
      .vaddr_i   (f2_vaddr_q)
  );
endmodule
