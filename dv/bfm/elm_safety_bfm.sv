// elm_safety_bfm: system-side model of the core's fault and safe-state handshakes, on the
// reference clock (the core synchronises these levels). Fault outputs (corrected,
// uncorrected, fatal) are four-phase request/acknowledge: the acknowledge rises a random
// 1..+safety_ack_max (default 8) cycles after the fault output rises and falls after the
// fault output falls. safe_state_gnt rises +safe_gnt_delay (default 16) cycles after
// safe_state_req and falls when the request falls. Checks: all outputs known (not X/Z)
// after reset; a fault output does not fall before its acknowledge. Counts events;
// error_o flags a protocol error, fault_o flags any uncorrected or fatal fault.
module elm_safety_bfm (
    // reference clock and reset
    input  logic clk_i,
    input  logic rst_ni,
    // fault reporting handshakes with the core
    input  logic fault_corrected_i,
    output logic fault_corrected_ack_o,
    input  logic fault_uncorrected_i,
    output logic fault_uncorrected_ack_o,
    input  logic fault_fatal_i,
    output logic fault_fatal_ack_o,
    // safe-state handshake with the core
    input  logic safe_state_req_i,
    output logic safe_state_gnt_o,
    // result flags for the testbench
    output logic error_o,
    output logic fault_o
);
  localparam int unsigned NumFaults = 3;

  logic [NumFaults-1:0] fault_in;
  logic [NumFaults-1:0] ack_q;
  int unsigned delay_q[NumFaults];
  int unsigned count[NumFaults];
  int unsigned gnt_cnt_q;
  logic gnt_q;
  int unsigned ack_max, gnt_delay, err_cnt;
  logic bad_fault_q;
  longint unsigned rng;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h2f0e_1a3b_99d4_c5e7 ^ longint'(seed);
    if (!$value$plusargs("safety_ack_max=%d", ack_max)) ack_max = 8;
    if (!$value$plusargs("safe_gnt_delay=%d", gnt_delay)) gnt_delay = 16;
    err_cnt = 0;
  end

  function automatic int unsigned rnd(input int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (range == 0) ? 0 : int'(rng[63:32] % range);
  endfunction

  assign fault_in = {fault_fatal_i, fault_uncorrected_i, fault_corrected_i};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= '0;
      gnt_q <= 1'b0;
      gnt_cnt_q <= 0;
      bad_fault_q <= 1'b0;
      for (int i = 0; i < NumFaults; i++) begin
        delay_q[i] <= 0;
        count[i] <= 0;
      end
    end else begin
      for (int i = 0; i < NumFaults; i++) begin
        if (fault_in[i] && !ack_q[i]) begin
          if (delay_q[i] == 0) begin
            delay_q[i] <= 1 + rnd(ack_max);
            count[i] <= count[i] + 1;
          end else if (delay_q[i] == 1) begin
            ack_q[i] <= 1'b1;
            delay_q[i] <= 0;
          end else begin
            delay_q[i] <= delay_q[i] - 1;
          end
        end
        if (!fault_in[i] && ack_q[i]) ack_q[i] <= 1'b0;
      end
      if (fault_uncorrected_i || fault_fatal_i) bad_fault_q <= 1'b1;
      if (safe_state_req_i && !gnt_q) begin
        if (gnt_cnt_q + 1 >= gnt_delay) gnt_q <= 1'b1;
        gnt_cnt_q <= gnt_cnt_q + 1;
      end else if (!safe_state_req_i) begin
        gnt_q <= 1'b0;
        gnt_cnt_q <= 0;
      end
    end
  end

  assign fault_corrected_ack_o = ack_q[0];
  assign fault_uncorrected_ack_o = ack_q[1];
  assign fault_fatal_ack_o = ack_q[2];
  assign safe_state_gnt_o = gnt_q;
  assign error_o = (err_cnt != 0);
  assign fault_o = bad_fault_q;

  final begin
    if (count[0] + count[1] + count[2] != 0) begin
      $display("INFO %m: faults corrected %0d uncorrected %0d fatal %0d", count[0], count[1],
               count[2]);
    end
  end

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({fault_in, safe_state_req_i}))
  else begin
    $display("ERROR %m: fault or safe-state output unknown after reset");
    err_cnt++;
  end
  for (genvar i = 0; i < NumFaults; i++) begin : gen_chk_fault
    a_fault_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fault_in[i] && !ack_q[i] |=> fault_in[i])
    else begin
      $display("ERROR %m: fault output %0d fell before its acknowledge", i);
      err_cnt++;
    end
  end
`endif

endmodule
