// elm_sync_pulse: single-cycle pulse crossing from the src_clk_i to the dst_clk_i domain.
// The source flips a toggle flop on each src_pulse_i; the level is carried by elm_sync into
// the destination, where an edge detect on the synchronized level gives one dst_pulse_o per
// source pulse.
// Requirement: the source must space pulses so that each toggle level stays stable for more
// than Stages + 1 destination cycles, i.e. at least MinSpacing source cycles apart, where the
// instantiating unit sets MinSpacing >= (Stages + 2) * ceil(f_src / f_dst) (default: equal
// clocks). This is checked by SVA in the source domain; a closer pulse may be lost.
// Latency: Stages to Stages + 1 destination cycles.
// Both resets must be applied together (the toggle and the edge detector reset to zero).
module elm_sync_pulse #(
    parameter int unsigned Stages = 2,
    parameter int unsigned MinSpacing = 4
) (
    // Source domain
    input  logic src_clk_i,    // source clock
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic src_rst_ni,   // source asynchronous reset, active low
    /* verilator lint_on SYNCASYNCNET */
    input  logic src_pulse_i,  // single-cycle pulse
    // Destination domain
    input  logic dst_clk_i,    // destination clock
    input  logic dst_rst_ni,   // destination asynchronous reset, active low
    output logic dst_pulse_o   // single-cycle pulse
);

  if (MinSpacing < 2) begin : gen_chk_spacing
    $fatal(1, "elm_sync_pulse: MinSpacing must be at least 2");
  end

  logic src_toggle_q;
  logic dst_level;
  logic dst_level_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  elm_sync #(
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_level)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_level_q <= 1'b0;
    end else begin
      dst_level_q <= dst_level;
    end
  end

  assign dst_pulse_o = dst_level ^ dst_level_q;

`ifndef SYNTHESIS
  // Documented requirement on the source: no second pulse within MinSpacing - 1 cycles.
  for (genvar k = 1; k < MinSpacing; k++) begin : gen_chk_gap
    a_pulse_spacing :
    assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_pulse_i |-> !$past(
        src_pulse_i, k
    ))
    else $error("elm_sync_pulse: source pulses closer than MinSpacing cycles");
  end
`endif

endmodule
