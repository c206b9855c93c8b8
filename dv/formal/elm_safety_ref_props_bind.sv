// elm_safety_ref_props_bind: binds the sequencer checker into every elm_safety_ref (the
// proof that compiles this file).
bind elm_safety_ref elm_safety_ref_props u_ref_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .state_q         (state_q),
    .fatal_ev        (fatal_ev),
    .stop_o          (stop_o),
    .abandon_o       (abandon_o),
    .gate_o          (gate_o),
    .safe_state_req_o(safe_state_req_o),
    .safe_state_gnt_i(safe_state_gnt_i),
    .ack_i           (ack),
    .out_q           (out_q)
);
