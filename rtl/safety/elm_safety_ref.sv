// elm_safety_ref: reference-domain part of the safety unit (clk_ref_i), kept running when the
// core clock is gated. All inputs from the core domain arrive already synchronized.
// Fault outputs: each class (corrected, uncorrected, fatal) arrives as a Gray count of its
// events (cls_gray_i); a change of the count is a new event. The output register rises on a
// new event when it is low and its acknowledge is low; an event seen while the output is high
// and not yet acknowledged is covered by it; an event seen while the acknowledge is high is
// kept pending and raises the output again as soon as the acknowledge falls (4-phase: the
// output falls only after its acknowledge, rises only with the acknowledge low). Fatal also
// comes from the commit watchdog: it counts reference cycles without a progress pulse
// (retirement or WFI sleep) and expires at wdog_limit_i (0 = off).
// Safe-state sequencer, started by the first fatal: Drain (stop_o: no fetch, issue or new bus
// transaction; wait for quiet_i, at most drain_limit_i cycles), Abandon (abandon_o: the BIU
// ends every open transaction; wait for quiet_i, at most quiesce_limit_i cycles), Request
// (safe_state_req_o until safe_state_gnt_i), Safe (request held, gate_o stops the core clock
// until reset). A limit of 0 means one cycle. The sequencer levels (stop_o, abandon_o,
// gate_o, safe_state_req_o) are one flop each, loaded from the next state, so that the levels
// that cross into the core domain and the request at the port cannot glitch.
// Latency: an output rises one reference cycle after the changed count arrives (two after the
// acknowledge falls when the event was pending); a sequencer level changes at the edge that
// enters its state.
module elm_safety_ref #(
    parameter int unsigned ClsCntW = 3
) (
    // Reference clock and reset
    input  logic        clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Fault class event counts from the core domain (Gray code, synchronized bit by bit)
    input  logic [2:0][ClsCntW-1:0] cls_gray_i,
    // Commit progress pulse (synchronized) and limits (synchronized configuration)
    input  logic        progress_i,
    input  logic [31:0] wdog_limit_i,
    input  logic [15:0] drain_limit_i,
    input  logic [15:0] quiesce_limit_i,
    // Core quiescence (synchronized) and sequencer levels toward the core domain
    input  logic        quiet_i,
    output logic        stop_o,
    output logic        abandon_o,
    output logic        gate_o,
    output logic        wdog_expired_o,
    // Fault interface
    output logic        fault_corrected_o,
    input  logic        fault_corrected_ack_i,
    output logic        fault_uncorrected_o,
    input  logic        fault_uncorrected_ack_i,
    output logic        fault_fatal_o,
    input  logic        fault_fatal_ack_i,
    output logic        safe_state_req_o,
    input  logic        safe_state_gnt_i
);

  localparam int unsigned ClsCorrected = 0;
  localparam int unsigned ClsUncorrected = 1;
  localparam int unsigned ClsFatal = 2;

  typedef enum logic [2:0] {
    SsRun     = 3'd0,
    SsDrain   = 3'd1,
    SsAbandon = 3'd2,
    SsRequest = 3'd3,
    SsSafe    = 3'd4
  } seq_state_e;

  // ---------------------------------------------------------------------------------------
  // Commit watchdog
  // ---------------------------------------------------------------------------------------
  logic [31:0] wdog_cnt_q;
  logic        wdog_expired_q;
  logic        wdog_hit;

  assign wdog_hit = (wdog_limit_i != '0) && (wdog_cnt_q >= wdog_limit_i) && !progress_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_cnt_q     <= '0;
      wdog_expired_q <= 1'b0;
    end else begin
      if (progress_i || (wdog_limit_i == '0)) begin
        wdog_cnt_q <= '0;
      end else if (!wdog_hit) begin
        wdog_cnt_q <= wdog_cnt_q + 32'd1;
      end
      if (wdog_hit) begin
        wdog_expired_q <= 1'b1;
      end
    end
  end

  assign wdog_expired_o = wdog_expired_q;

  // ---------------------------------------------------------------------------------------
  // Fault outputs: a new event raises a low output, is covered by a high unacknowledged one,
  // or waits (pending) for the acknowledge to fall.
  // ---------------------------------------------------------------------------------------
  logic [2:0][ClsCntW-1:0] cnt_q;  // the last count taken
  logic [2:0]              new_ev;
  logic [2:0]              ack;
  logic [2:0]              out_q;
  logic [2:0]              pend_q;
  logic [2:0]              raise;
  logic                    fatal_ev;

  assign ack = {fault_fatal_ack_i, fault_uncorrected_ack_i, fault_corrected_ack_i};

  always_comb begin
    for (int unsigned c = 0; c < 3; c++) begin
      new_ev[c] = (cls_gray_i[c] != cnt_q[c]);
    end
    // the watchdog expiry is a fatal event of this domain
    new_ev[ClsFatal] = new_ev[ClsFatal] || (wdog_hit && !wdog_expired_q);
    for (int unsigned c = 0; c < 3; c++) begin
      raise[c] = !out_q[c] && !ack[c] && (new_ev[c] || pend_q[c]);
    end
  end

  assign fatal_ev = new_ev[ClsFatal];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q  <= '0;
      out_q  <= '0;
      pend_q <= '0;
    end else begin
      cnt_q <= cls_gray_i;
      for (int unsigned c = 0; c < 3; c++) begin
        out_q[c]  <= raise[c] || (out_q[c] && !ack[c]);
        pend_q[c] <= !raise[c] && (pend_q[c] || (new_ev[c] && ack[c]));
      end
    end
  end

  assign fault_corrected_o   = out_q[ClsCorrected];
  assign fault_uncorrected_o = out_q[ClsUncorrected];
  assign fault_fatal_o       = out_q[ClsFatal];

  // ---------------------------------------------------------------------------------------
  // Safe-state sequencer
  // ---------------------------------------------------------------------------------------
  seq_state_e  state_q;
  seq_state_e  state_d;
  logic [15:0] seq_cnt_q;
  logic        seq_cnt_clr;
  logic        limit_hit;
  logic        stop_q;
  logic        abandon_q;
  logic        req_q;
  logic        gate_q;

  always_comb begin
    limit_hit = 1'b0;
    unique case (state_q)
      SsDrain:   limit_hit = (seq_cnt_q >= drain_limit_i);
      SsAbandon: limit_hit = (seq_cnt_q >= quiesce_limit_i);
      default:   limit_hit = 1'b0;
    endcase
  end

  always_comb begin
    state_d     = state_q;
    seq_cnt_clr = 1'b0;
    unique case (state_q)
      SsRun: begin
        if (fatal_ev) begin
          state_d     = SsDrain;
          seq_cnt_clr = 1'b1;
        end
      end
      SsDrain: begin
        if (quiet_i) begin
          state_d = SsRequest;
        end else if (limit_hit) begin
          state_d     = SsAbandon;
          seq_cnt_clr = 1'b1;
        end
      end
      SsAbandon: begin
        if (quiet_i || limit_hit) begin
          state_d = SsRequest;
        end
      end
      SsRequest: begin
        if (safe_state_gnt_i) begin
          state_d = SsSafe;
        end
      end
      default: state_d = SsSafe;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SsRun;
      seq_cnt_q <= '0;
    end else begin
      state_q <= state_d;
      if (seq_cnt_clr) begin
        seq_cnt_q <= '0;
      end else if (!limit_hit) begin
        seq_cnt_q <= seq_cnt_q + 16'd1;
      end
    end
  end

  // Sequencer levels: decoded from the next state into flops of their own. Two transitions
  // change several state bits at one edge (Drain to Abandon, Request to Safe), so a decode of
  // state_q could pass through another state's value for the skew between its bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q    <= 1'b0;
      abandon_q <= 1'b0;
      req_q     <= 1'b0;
      gate_q    <= 1'b0;
    end else begin
      stop_q    <= (state_d != SsRun);
      abandon_q <= (state_d == SsAbandon) || (state_d == SsRequest) || (state_d == SsSafe);
      req_q     <= (state_d == SsRequest) || (state_d == SsSafe);
      gate_q    <= (state_d == SsSafe);
    end
  end

  assign stop_o           = stop_q;
  assign abandon_o        = abandon_q;
  assign safe_state_req_o = req_q;
  assign gate_o           = gate_q;

`ifndef SYNTHESIS
  a_fault_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[0] && !ack[0] |=> out_q[0])
  else $error("elm_safety_ref: corrected output fell before its acknowledge");

  a_unc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[1] && !ack[1] |=> out_q[1])
  else $error("elm_safety_ref: uncorrected output fell before its acknowledge");

  a_fatal_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[2] && !ack[2] |=> out_q[2])
  else $error("elm_safety_ref: fatal output fell before its acknowledge");

  for (genvar c = 0; c < 3; c++) begin : gen_sva_cls
    a_pend_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pend_q[c] |-> !out_q[c])
    else $error("elm_safety_ref: an event pending while its output is high");

    a_rise_ack_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[c] && !$past(
        out_q[c]
    ) |-> !$past(
        ack[c]
    ))
    else $error("elm_safety_ref: output raised while its acknowledge was high");

    a_event_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) new_ev[c] |=> out_q[c] || pend_q[c])
    else $error("elm_safety_ref: a new event neither raised, covered nor pending");
  end

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_state_req_o |=> safe_state_req_o)
  else $error("elm_safety_ref: safe-state request dropped before reset");

  a_levels_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stop_q == (state_q != SsRun)) &&
      (abandon_q == ((state_q == SsAbandon) || (state_q == SsRequest) || (state_q == SsSafe))) &&
      (req_q == ((state_q == SsRequest) || (state_q == SsSafe))) && (gate_q == (state_q == SsSafe)))
  else $error("elm_safety_ref: a sequencer level does not match the sequencer state");

  a_stop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_o |=> stop_o)
  else $error("elm_safety_ref: stop fell before reset");

  a_abandon_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abandon_o |=> abandon_o)
  else $error("elm_safety_ref: abandon fell before reset");

  a_gate_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_o |=> gate_o)
  else $error("elm_safety_ref: core clock gate released before reset");

  a_levels_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!abandon_o || stop_o) && (!safe_state_req_o || stop_o) && (!gate_o || safe_state_req_o))
  else $error("elm_safety_ref: a sequencer level without the levels of the states before it");

  a_safe_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_o |-> safe_state_gnt_i || $past(
      gate_o
  ))
  else $error("elm_safety_ref: core clock gated without a grant");
`endif

endmodule
