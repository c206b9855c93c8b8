// elm_mmu_probe_bind: binds elm_mmu_probe into every elm_mmu instance, on the unit's
// SFENCE.VMA and flush inputs, the walkers' A/D-in-flight flags and their walks. Testbench only.
module elm_mmu_probe_bind;
  bind elm_mmu elm_mmu_probe #(
      .NW(NW)
  ) u_mmu_probe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sfence_valid_i(sfence_i.valid),
      .flush_i       (flush_i),
      .cas_busy_i    (wk_cas_busy),
      .wk_busy_i     (wk_busy),
      .wk_cmd_i      (wk_cmd)
  );
endmodule
