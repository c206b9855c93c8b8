// elm_clk_gate: integrated clock gate, technology wrapper.
// clk_o = clk_i & en_latch, where en_latch = en_i | test_en_i captured by a latch that is
// transparent while clk_i is low, so an enable change during the high phase cannot cut or
// extend a clock pulse (glitch-free). en_i must meet setup to the rising edge of clk_i.
// test_en_i forces the clock on for scan.
// Default view (simulation and generic synthesis): always_latch plus an AND gate.
// ELM_ASAP7_CELLS: the ASAP7 ICGx1_ASAP7_75t_R cell (ENA = enable, SE = test enable,
// CLK = clock, GCLK = gated clock).
// Latency: the enable sampled before a rising edge gates that clock pulse.
module elm_clk_gate (
    input  logic clk_i,      // free-running clock
    input  logic en_i,       // functional enable
    input  logic test_en_i,  // scan/test enable, forces the clock on
    output logic clk_o       // gated clock
);

`ifdef ELM_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(clk_o),
      .ENA (en_i),
      .SE  (test_en_i),
      .CLK (clk_i)
  );
`else
  logic en_latch;

  // Intended latch: transparent while clk_i is low.
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;
`endif

endmodule
