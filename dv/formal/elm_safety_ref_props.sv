// elm_safety_ref_props: properties of the reference-domain safety sequencer and fault outputs,
// bound into elm_safety_ref (elm_safety_ref_props_bind.sv). Immediate assertions over
// registered history with FORMAL (SymbiYosys, elm_safety_ref.sby), otherwise concurrent
// assertions. Every input is free (no environment rule).
//   p_state      the sequencer state is one of its five states
//   p_levels     stop, abandon, the request and gate equal the decode of the state (they are
//                flops of their own, loaded from the next state)
//   p_held       stop, abandon, the request and gate never fall before reset
//   p_order      abandon, the request and gate each only with the levels before them
//   p_start      stop rises only on a fatal event; gate rises only on a grant
//   p_fault      a fault output falls only after its acknowledge, rises only with it low
module elm_safety_ref_props (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] state_q,
    input logic       fatal_ev,
    input logic       stop_o,
    input logic       abandon_o,
    input logic       gate_o,
    input logic       safe_state_req_o,
    input logic       safe_state_gnt_i,
    input logic [2:0] ack_i,
    input logic [2:0] out_q
);

  localparam logic [2:0] SsRun = 3'd0;
  localparam logic [2:0] SsAbandon = 3'd2;
  localparam logic [2:0] SsRequest = 3'd3;
  localparam logic [2:0] SsSafe = 3'd4;

  logic [3:0] lv;  // {gate, request, abandon, stop}
  logic [3:0] lv_prev_q;
  logic       fatal_prev_q;
  logic       gnt_prev_q;
  logic [2:0] ack_prev_q;
  logic [2:0] out_prev_q;
  logic       past_q;  // one cycle out of reset: the history is valid

  assign lv = {gate_o, safe_state_req_o, abandon_o, stop_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q <= 1'b0;
    end else begin
      past_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    lv_prev_q    <= lv;
    fatal_prev_q <= fatal_ev;
    gnt_prev_q   <= safe_state_gnt_i;
    ack_prev_q   <= ack_i;
    out_prev_q   <= out_q;
  end

  logic p_state, p_levels, p_held, p_order, p_start, p_fault;

  assign p_state = (state_q <= SsSafe);
  assign p_levels = (stop_o == (state_q != SsRun)) &&
      (abandon_o == ((state_q == SsAbandon) || (state_q == SsRequest) || (state_q == SsSafe))) &&
      (safe_state_req_o == ((state_q == SsRequest) || (state_q == SsSafe))) &&
      (gate_o == (state_q == SsSafe));
  assign p_held = !past_q || ((lv & lv_prev_q) == lv_prev_q);
  assign p_order = (!abandon_o || stop_o) && (!safe_state_req_o || stop_o) &&
      (!gate_o || safe_state_req_o);
  assign p_start = !past_q || ((!stop_o || lv_prev_q[0] || fatal_prev_q) &&
                               (!gate_o || lv_prev_q[3] || gnt_prev_q));
  assign p_fault = !past_q || (((out_prev_q & ~out_q) & ~ack_prev_q) == '0 &&
                               ((~out_prev_q & out_q) & ack_prev_q) == '0);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_state);
      assert (p_levels);
      assert (p_held);
      assert (p_order);
      assert (p_start);
      assert (p_fault);
    end
  end
`else
  p_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_state)
  else $error("elm_safety_ref_props: sequencer state outside its five states");
  p_levels_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_levels)
  else $error("elm_safety_ref_props: a sequencer level does not match the state");
  p_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_held)
  else $error("elm_safety_ref_props: a sequencer level fell before reset");
  p_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_order)
  else $error("elm_safety_ref_props: a sequencer level without the levels before it");
  p_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_start)
  else $error("elm_safety_ref_props: stop without a fatal event or gate without a grant");
  p_fault_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_fault)
  else $error("elm_safety_ref_props: a fault output broke its four-phase handshake");
`endif

endmodule
