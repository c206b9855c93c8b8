// elm_hart_rst: reset sequencer of a Debug Module reset (ndmreset, hartreset) of the core.
// The Debug Module's request (a level) starts a sequence that is finished even if the request
// falls. Drain: fetch stops and the BIU grants nothing new (lifted in the cycle after one in
// which a snoop is owed while the D-cache presents a refill: that snoop may wait for the
// read's beats); the AC channel stays open and snoops are answered. The BIU's response timers
// keep running. In the first cycle with the BIU idle (no ID outstanding, quarantined ones
// included, no AR, AW or W to send; seen at the edge before, with grants stopped since), no
// snoop owed and no safe-state sequence running, ac_close_o closes the AC channel (no AC is
// taken in that cycle) and Reset follows. Reset: hart_rst_o (a flop) resets the core for at
// least HoldCycles cycles and while the request stays; then Idle, with the AC channel opened
// again (the D-cache takes no AC until the first edge after its reset).
// Clock and reset: free-running clk_i and the block reset, like the Debug Module; the inputs
// come from the gated core clock's units (the same clock; busy_o keeps that clock running).
// Latency: request to Drain one cycle; Drain to Reset one cycle after the ports are quiet.
// Handshakes: none; ac_close_o gates AC valid and ready at the core's snoop port.
module elm_hart_rst #(
    parameter int unsigned HoldCycles = 8
) (
    // Clock and reset
    input  logic clk_i,           // free-running core clock
    input  logic rst_ni,          // block reset, synchronized to clk_i
    // Debug Module reset request
    input  logic req_i,           // ndmreset or hartreset (level, registered)
    output logic busy_o,          // a requested reset is not yet released
    // Core state
    input  logic biu_idle_i,      // BIU: no ID outstanding, nothing to send
    input  logic refill_valid_i,  // the D-cache presents a refill to the BIU
    input  logic snoop_owed_i,    // a snoop taken is not fully answered (or responder in reset)
    input  logic safe_stop_i,     // the safety unit's safe-state sequence runs
    // Core control
    output logic fetch_stop_o,    // stop fetch
    output logic biu_stop_o,      // BIU: grant no new transaction
    output logic ac_close_o,      // take no AC at the snoop port
    output logic hart_rst_o       // reset the core (registered)
);

  if (HoldCycles < 2) begin : gen_chk_hold
    $fatal(1, "elm_hart_rst: HoldCycles must be at least 2");
  end

  localparam int unsigned CntW = $clog2(HoldCycles);

  typedef enum logic [1:0] {
    HrIdle  = 2'd0,  // no reset requested
    HrDrain = 2'd1,  // grants stopped, waiting for the ports to be quiet
    HrReset = 2'd2   // core held in reset
  } hr_state_e;

  hr_state_e             state_q;
  hr_state_e             state_d;
  logic                  pass_q;     // grants allowed in this cycle (a snoop may wait on them)
  logic                  idle_q;     // the BIU was idle at the last edge, grants stopped
  logic      [CntW-1:0]  cnt_q;
  logic                  hart_rst_q; // state_q == HrReset, as a flop of its own
  logic                  hold_done;
  logic                  drain_done;

  // Grants are stopped whenever pass_q is low, so a BIU that was idle at the last edge is
  // still idle (only a grant opens a transaction); drain_done needs no BIU path of this cycle.
  assign drain_done = (state_q == HrDrain) && idle_q && !pass_q && !snoop_owed_i &&
      !safe_stop_i;
  assign hold_done  = (cnt_q == CntW'(HoldCycles - 1));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HrIdle:  if (req_i) state_d = HrDrain;
      HrDrain: if (drain_done) state_d = HrReset;
      HrReset: if (hold_done && !req_i) state_d = HrIdle;
      default: state_d = HrIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HrIdle;
      pass_q  <= 1'b0;
      idle_q  <= 1'b0;
      cnt_q   <= '0;
      hart_rst_q <= 1'b0;
    end else begin
      state_q <= state_d;
      hart_rst_q <= (state_d == HrReset);
      pass_q  <= (state_q == HrDrain) && snoop_owed_i && refill_valid_i;
      idle_q  <= (state_q == HrDrain) && !pass_q && biu_idle_i;
      if (state_q != HrReset) begin
        cnt_q <= '0;
      end else if (!hold_done) begin
        cnt_q <= cnt_q + 1'b1;
      end
    end
  end

  assign busy_o       = (state_q != HrIdle);
  assign fetch_stop_o = (state_q != HrIdle);
  assign biu_stop_o   = (state_q == HrReset) || ((state_q == HrDrain) && !pass_q);
  assign ac_close_o   = drain_done || (state_q == HrReset);
  // The core reset is an asynchronous reset input downstream: a flop, not a state decode.
  assign hart_rst_o   = hart_rst_q;

`ifndef SYNTHESIS
  // Same-cycle rules are checked at the edge after, or hold in every state: a reset
  // synchronizer that saw no falling input edge in simulation leaves random state here until
  // its first clock edge.
  a_reset_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done |=> $past(
      biu_idle_i && !snoop_owed_i && biu_stop_o
  ))
  else $error("elm_hart_rst: core reset applied with the BIU or a snoop still open");

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == HrReset) && (!hold_done || req_i) |=> (state_q == HrReset))
  else $error("elm_hart_rst: core reset released early");

  a_closed_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hart_rst_o |-> ac_close_o && biu_stop_o)
  else $error("elm_hart_rst: AC channel or BIU open while the core is reset");

  a_hart_rst_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> (hart_rst_q == (state_q == HrReset)))
  else $error("elm_hart_rst: reset flop differs from the state");

  a_no_reset_in_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == HrDrain) && safe_stop_i |=> (state_q != HrReset))
  else $error("elm_hart_rst: core reset applied during the safe-state sequence");
`endif

endmodule
