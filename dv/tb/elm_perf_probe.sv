// elm_perf_probe: measures, in core cycles, the latency from a branch resolution to the
// rename of the first correct-path instruction, for every mispredict of a run.
// A mispredict is resolved at the end of the branch's E1; the registered resolution
// (br_update with mispredict) is visible one cycle later, so a mispredict visible in cycle t
// whose target instruction enters rename (D1, accepted by the rename unit) in cycle r counts
// r - t + 1 cycles. A mispredict replaced by a younger one or by a commit flush before its
// target reaches rename is not counted. At the end of the run it prints
//   PERF branch_to_rename: n <count> min <c> avg <c> max <c> within8 <count>
// Bound into elm_core by elm_perf_probe_bind; reads the core's own signals only.
module elm_perf_probe #(
    parameter int unsigned W = 4
) (
    // clock and reset of the core
    input logic                              clk_i,
    input logic                              rst_ni,
    // registered branch resolution and commit flush
    input elm_pkg::elm_br_update_t           br_update_i,
    input elm_pkg::elm_flush_t               flush_i,
    // rename input handshake (decode -> rename)
    input logic                    [W-1:0]   ren_valid_i,
    input elm_pkg::elm_uop_t       [W-1:0]   ren_uop_i,
    input logic                              ren_ready_i
);
  localparam int unsigned Budget = 8;  // the specification's limit

  longint unsigned cycle;
  longint unsigned start;
  longint unsigned n;
  longint unsigned sum;
  longint unsigned min_lat;
  longint unsigned max_lat;
  longint unsigned n_within;
  bit pending;
  elm_pkg::elm_pc_t target;

  initial begin
    cycle = 0;
    n = 0;
    sum = 0;
    min_lat = '1;
    max_lat = 0;
    n_within = 0;
    pending = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pending = 1'b0;
    end else begin
      cycle++;
      if (pending && ren_ready_i && ren_valid_i[0] && ren_uop_i[0].pc == target) begin
        automatic longint unsigned lat = cycle - start + 1;
        pending = 1'b0;
        n++;
        sum += lat;
        if (lat < min_lat) min_lat = lat;
        if (lat > max_lat) max_lat = lat;
        if (lat <= longint'(Budget)) n_within++;
      end
      if (flush_i.valid) begin
        pending = 1'b0;
      end else if (br_update_i.valid && br_update_i.mispredict) begin
        pending = 1'b1;
        start = cycle;
        target = br_update_i.target;
      end
    end
  end

  final begin
    if (n != 0) begin
      $display("PERF branch_to_rename: n %0d min %0d avg %0.2f max %0d within%0d %0d", n, min_lat,
               real'(sum) / real'(n), max_lat, Budget, n_within);
    end
  end
endmodule
