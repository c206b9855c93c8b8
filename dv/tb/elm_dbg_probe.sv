// elm_dbg_probe: cover points of debug run control in hard places (testbench only; bound into
// every elm_core by elm_dbg_probe_bind). A halt request is counted from the cycle the Debug
// Module raises it until the hart is in debug mode; it counts as meeting a page walk when a
// walker of the MMU is busy in one of those cycles. Printed at the end of the run:
//   COVER dbg_halt_req: n <count>        halt requests that reached debug mode
//   COVER dbg_halt_walk: n <count>       of them, requests that met a page walk in flight
//   COVER dbg_halt_walk_cycles: n <count>  cycles with a halt request pending and a walker
//                                        busy
// A test that must show the overlap checks the line (run_test.py --expect-log).
module elm_dbg_probe #(
    parameter int unsigned NW = 1
) (
    // clock and reset of the core
    input logic          clk_i,
    input logic          rst_ni,
    // the Debug Module's halt request and the hart's debug mode
    input logic          halt_req_i,
    input logic          halted_i,
    // per walker: busy
    input logic [NW-1:0] wk_busy_i
);
  longint unsigned n_req;
  longint unsigned n_walk;
  longint unsigned n_walk_cycles;
  logic            pend_q;  // a halt request is pending (not yet in debug mode)
  logic            met_q;   // and a walker has been busy since it was raised

  initial begin
    n_req = 0;
    n_walk = 0;
    n_walk_cycles = 0;
    pend_q = 1'b0;
    met_q = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      met_q  <= 1'b0;
    end else if (halt_req_i && !halted_i) begin
      pend_q <= 1'b1;
      met_q  <= met_q || (|wk_busy_i);
      if (|wk_busy_i) n_walk_cycles++;
    end else begin
      if (pend_q && halted_i) begin
        n_req++;
        if (met_q) n_walk++;
      end
      pend_q <= 1'b0;
      met_q  <= 1'b0;
    end
  end

  final begin
    $display("COVER dbg_halt_req: n %0d", n_req);
    $display("COVER dbg_halt_walk: n %0d", n_walk);
    $display("COVER dbg_halt_walk_cycles: n %0d", n_walk_cycles);
  end
endmodule
