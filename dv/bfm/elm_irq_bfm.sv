// elm_irq_bfm: drives the six interrupt inputs of the core from a plusarg schedule, counted
// in reference-clock cycles after reset: +irq_<line>_set=N raises the line at cycle N,
// +irq_<line>_clr=N lowers it at cycle N, for line in m_ext, s_ext, m_timer, s_timer,
// m_soft, s_soft. Default: all lines idle (low). Outputs change on clk_i edges only.
module elm_irq_bfm (
    // reference clock and reset
    input  logic clk_i,
    input  logic rst_ni,
    // interrupt lines to the core
    output logic irq_m_ext_o,
    output logic irq_s_ext_o,
    output logic irq_m_timer_o,
    output logic irq_s_timer_o,
    output logic irq_m_soft_o,
    output logic irq_s_soft_o
);
  localparam int unsigned NumLines = 6;
  localparam longint Never = -1;

  longint set_cyc[NumLines];
  longint clr_cyc[NumLines];
  logic [NumLines-1:0] irq_q;
  longint cyc_q;

  initial begin
    automatic
    string
    names[NumLines] = '{"m_ext", "s_ext", "m_timer", "s_timer", "m_soft", "s_soft"};
    for (int i = 0; i < NumLines; i++) begin
      if (!$value$plusargs({"irq_", names[i], "_set=%d"}, set_cyc[i])) set_cyc[i] = Never;
      if (!$value$plusargs({"irq_", names[i], "_clr=%d"}, clr_cyc[i])) clr_cyc[i] = Never;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
      cyc_q <= 0;
    end else begin
      cyc_q <= cyc_q + 1;
      for (int i = 0; i < NumLines; i++) begin
        if (cyc_q == set_cyc[i]) irq_q[i] <= 1'b1;
        if (cyc_q == clr_cyc[i]) irq_q[i] <= 1'b0;
      end
    end
  end

  assign irq_m_ext_o = irq_q[0];
  assign irq_s_ext_o = irq_q[1];
  assign irq_m_timer_o = irq_q[2];
  assign irq_s_timer_o = irq_q[3];
  assign irq_m_soft_o = irq_q[4];
  assign irq_s_soft_o = irq_q[5];
endmodule
