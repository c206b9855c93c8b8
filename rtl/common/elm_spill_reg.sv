// elm_spill_reg: two-entry skid buffer between a valid/ready producer and consumer.
// Full throughput (one transfer per cycle in steady state) while in_ready_o and
// out_valid_o are both driven directly by flops, so neither the ready path nor the valid
// path passes through combinationally.
// Entry A drives the output; entry B catches the beat accepted in the cycle the consumer
// stalls (in_ready_o was already high). A beat always leaves from A, B refills A first,
// so order is kept.
// Latency: one cycle from accept to out_valid_o.
// flush_i drops both entries at the next edge (a push in the same cycle is dropped).
// SVA: output valid held and data stable until ready (unless flushed).
module elm_spill_reg #(
    parameter type T = logic [7:0]
) (
    // Clock and reset
    input  logic clk_i,        // clock
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,       // asynchronous reset, active low
    /* verilator lint_on SYNCASYNCNET */
    input  logic flush_i,      // drop both entries
    // Input interface
    input  logic in_valid_i,   // producer has data
    output logic in_ready_o,   // skid entry free (flop)
    input  T     in_data_i,    // input payload
    // Output interface
    output logic out_valid_o,  // output entry full (flop)
    input  logic out_ready_i,  // consumer takes data
    output T     out_data_o    // output payload
);

  if ($bits(T) < 1) begin : gen_chk_type
    $fatal(1, "elm_spill_reg: T must have at least one bit");
  end

  logic a_valid_q;
  logic a_valid_d;
  logic b_valid_q;
  logic b_valid_d;
  T     a_data_q;
  T     b_data_q;
  logic push;
  logic pop;
  logic a_load;
  logic a_from_b;
  logic b_load;

  assign in_ready_o  = !b_valid_q;
  assign out_valid_o = a_valid_q;
  assign out_data_o  = a_data_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = a_valid_q && out_ready_i;

  // A is (re)loaded whenever it is empty or drained this cycle; B has priority (older).
  assign a_load   = pop || !a_valid_q;
  assign a_from_b = b_valid_q;
  // B catches the beat accepted while A stays occupied.
  assign b_load   = push && a_valid_q && !pop;

  always_comb begin
    a_valid_d = a_valid_q;
    if (flush_i) begin
      a_valid_d = 1'b0;
    end else if (a_load) begin
      a_valid_d = b_valid_q || push;
    end
  end

  always_comb begin
    b_valid_d = b_valid_q;
    if (flush_i) begin
      b_valid_d = 1'b0;
    end else if (b_valid_q && pop) begin
      b_valid_d = 1'b0;
    end else if (b_load) begin
      b_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      a_valid_q <= a_valid_d;
      b_valid_q <= b_valid_d;
    end
  end

  // Payload registers: enables only, no reset
  always_ff @(posedge clk_i) begin
    if (a_load) begin
      a_data_q <= a_from_b ? b_data_q : in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_data_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o)
  else $error("elm_spill_reg: out_valid_o dropped before ready");

  a_out_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> $stable(
      out_data_o
  ))
  else $error("elm_spill_reg: out_data_o changed before ready");

  a_b_implies_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> a_valid_q)
  else $error("elm_spill_reg: skid entry full while output entry empty");
`endif

endmodule
