// elm_mmu_probe: cover points of the MMU's races, counted at the second level (testbench
// only; bound into every elm_mmu by elm_mmu_probe_bind). It counts, and prints at the end of
// the run:
//   COVER mmu_sfence_ad: n <count>   cycles in which SFENCE.VMA (or a PMP flush) arrives
//                                    while a walker has an A/D compare-and-swap in flight
//   COVER mmu_ad_update: n <count>   A/D compare-and-swap requests started
//   COVER mmu_dual_data_walk: n <count>  cycles in which two walkers walk for data accesses
//                                    (loads or stores) at once
// A test that must show the race checks the line (run_test.py --expect-log).
module elm_mmu_probe #(
    parameter int unsigned NW = 1
) (
    // clock and reset of the core
    input logic          clk_i,
    input logic          rst_ni,
    // the MMU's SFENCE.VMA and PMP flush inputs
    input logic          sfence_valid_i,
    input logic          flush_i,
    // per walker: an A/D compare-and-swap is in flight
    input logic [NW-1:0] cas_busy_i,
    // per walker: busy, and the access of its walk
    input logic [NW-1:0] wk_busy_i,
    input elm_pkg::elm_ptw_cmd_t [NW-1:0] wk_cmd_i
);
  longint unsigned n_sfence_ad;
  longint unsigned n_ad;
  longint unsigned n_dual_data;
  int unsigned     n_data;
  logic [NW-1:0] cas_busy_q;

  initial begin
    n_sfence_ad = 0;
    n_ad = 0;
    n_dual_data = 0;
    cas_busy_q = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if ((sfence_valid_i || flush_i) && (|cas_busy_i)) n_sfence_ad++;
      for (int w = 0; w < NW; w++) begin
        if (cas_busy_i[w] && !cas_busy_q[w]) n_ad++;
      end
      cas_busy_q <= cas_busy_i;
      n_data = 0;
      for (int w = 0; w < NW; w++) begin
        if (wk_busy_i[w] && (wk_cmd_i[w].access != elm_pkg::AccFetch)) n_data++;
      end
      if (n_data >= 2) n_dual_data++;
    end else begin
      cas_busy_q <= '0;
    end
  end

  final begin
    $display("COVER mmu_sfence_ad: n %0d", n_sfence_ad);
    $display("COVER mmu_ad_update: n %0d", n_ad);
    $display("COVER mmu_dual_data_walk: n %0d", n_dual_data);
  end
endmodule
