// elm_icache_probe: counts the I-cache's way predictions. A lookup is counted in its first F2
// cycle when the ITLB answered it without a fault, the region is cacheable and some way hits
// (a miss has no way to predict); it is a way misprediction when the predicted way is not the
// hit way (the cache then updates its predictor and replays the request: doc, L1 instruction
// cache, Pipeline). At the end of the run it prints
//   PERF icache_way: hits <n> way_mispredicts <m>
// and, with +icache_wp_bound=<b> (a bound computed from the test program), one more line
//   PERF icache_way_bound: <b> within        (m <= b)
//   PERF icache_way_bound: <b> exceeded      (m > b)
// which the test line requires with --expect-log; +icache_wp_trace prints the address of
// each misprediction. Bound into elm_icache_lookup by
// elm_icache_probe_bind. Testbench only.
module elm_icache_probe (
    // clock and reset of the cache
    input logic clk_i,
    input logic rst_ni,
    // F2: first cycle of a request, ITLB answer usable, some way hits, the predicted way hits
    input logic first_i,
    input logic usable_i,
    input logic hit_i,
    input logic pred_hit_i,
    // F2 request address (for the trace)
    input elm_pkg::elm_pc_t vaddr_i
);
  longint unsigned n_hit;
  longint unsigned n_wp_miss;
  longint unsigned bound;
  bit              has_bound;
  bit              trace;

  initial begin
    n_hit = 0;
    n_wp_miss = 0;
    has_bound = $value$plusargs("icache_wp_bound=%d", bound);
    trace = $test$plusargs("icache_wp_trace");
  end

  always @(posedge clk_i) begin
    if (rst_ni && first_i && usable_i && hit_i) begin
      n_hit++;
      if (!pred_hit_i) begin
        n_wp_miss++;
        if (trace) begin
          $display("PERF icache_way_mispredict: vaddr %h", vaddr_i);
        end
      end
    end
  end

  final begin
    $display("PERF icache_way: hits %0d way_mispredicts %0d", n_hit, n_wp_miss);
    if (has_bound) begin
      if (n_wp_miss <= bound) begin
        $display("PERF icache_way_bound: %0d within", bound);
      end else begin
        $display("PERF icache_way_bound: %0d exceeded", bound);
      end
    end
  end
endmodule
