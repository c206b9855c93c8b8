// elm_dbg_probe_bind: binds elm_dbg_probe into every elm_core instance, on the Debug Module's
// halt request (dbg_req.halt), the hart's debug mode (dbg_rsp.halted) and the MMU's walkers
// (hierarchical reference u_mmu.wk_busy). Testbench only.
module elm_dbg_probe_bind;
  bind elm_core elm_dbg_probe #(
      .NW(Cfg.NumWalkers)
  ) u_dbg_probe (
      .clk_i     (clk_i),
      .rst_ni    (rst_core_n),
      .halt_req_i(dbg_req.halt),
      .halted_i  (dbg_rsp.halted),
      .wk_busy_i (u_mmu.wk_busy)
  );
endmodule
