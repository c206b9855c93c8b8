// elm_irq_bfm: drives the six interrupt inputs of the core from a plusarg schedule, counted
// in reference-clock cycles after reset: +irq_<line>_set=N raises the line at cycle N,
// +irq_<line>_clr=N lowers it at cycle N, for line in m_ext, s_ext, m_timer, s_timer,
// m_soft, s_soft. Default: all lines idle (low). Outputs change on clk_i edges only.
// Random pulses: +irq_rand=MASK (bit i = line i in the order above) raises each selected line
// for +irq_rand_hold=H cycles (default 1) after a low gap uniform in 1 .. 2G-1 cycles
// (+irq_rand_gap=G, default 6), from cycle +irq_rand_from (default 0) until +irq_rand_until
// (default: no end); ORed with the schedule above. Seeded from +irq_seed (default +seed,
// default 1) with its own generator.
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

  // ---- random pulses ----
  logic [NumLines-1:0] rand_mask;
  logic [NumLines-1:0] rand_q;
  int unsigned rand_gap, rand_hold;
  longint rand_from, rand_until;
  longint unsigned rng_q;
  int unsigned left_q[NumLines];  // cycles until the line changes

  initial begin
    int unsigned seed, mask;
    if (!$value$plusargs("irq_rand=%h", mask)) mask = 0;
    rand_mask = NumLines'(mask);
    if (!$value$plusargs("irq_rand_gap=%d", rand_gap)) rand_gap = 6;
    if (rand_gap < 1) rand_gap = 1;
    if (!$value$plusargs("irq_rand_hold=%d", rand_hold)) rand_hold = 1;
    if (rand_hold < 1) rand_hold = 1;
    if (!$value$plusargs("irq_rand_from=%d", rand_from)) rand_from = 0;
    if (!$value$plusargs("irq_rand_until=%d", rand_until)) rand_until = Never;
    if (!$value$plusargs("irq_seed=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    rng_q = 64'h2545_f491_4f6c_dd1d ^ longint'(seed);
    if (rand_mask != 0) begin
      $display("INFO %m: random pulses on lines %b, gap 1..%0d, hold %0d cycles", rand_mask,
               2 * rand_gap - 1, rand_hold);
    end
  end

  // xorshift64 generator private to this model
  function automatic int unsigned rnd(input int unsigned range);
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return (range == 0) ? 0 : int'(rng_q[63:32] % range);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rand_q <= '0;
      for (int i = 0; i < NumLines; i++) left_q[i] <= 0;
    end else begin
      for (int i = 0; i < NumLines; i++) begin
        if (!rand_mask[i] || cyc_q < rand_from || (rand_until != Never && cyc_q >= rand_until))
        begin
          rand_q[i]  <= 1'b0;
          left_q[i] <= 1 + rnd(2 * rand_gap - 1);
        end else if (left_q[i] > 1) begin
          left_q[i] <= left_q[i] - 1;
        end else begin
          rand_q[i]  <= !rand_q[i];
          left_q[i] <= rand_q[i] ? 1 + rnd(2 * rand_gap - 1) : rand_hold;
        end
      end
    end
  end

  assign irq_m_ext_o = irq_q[0] | rand_q[0];
  assign irq_s_ext_o = irq_q[1] | rand_q[1];
  assign irq_m_timer_o = irq_q[2] | rand_q[2];
  assign irq_s_timer_o = irq_q[3] | rand_q[3];
  assign irq_m_soft_o = irq_q[4] | rand_q[4];
  assign irq_s_soft_o = irq_q[5] | rand_q[5];
endmodule
