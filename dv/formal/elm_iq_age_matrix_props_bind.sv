// elm_iq_age_matrix_props_bind: binds the age-matrix checker of dv/formal (the simulation form
// of the properties SymbiYosys proves) into every elm_iq_age_matrix of its unit test.
bind elm_iq_age_matrix elm_iq_age_matrix_props #(
    .N     (N),
    .Slots (Slots),
    .NumReq(NumReq)
) u_age_matrix_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .alloc_i   (alloc_i),
    .occupied_i(occupied_i),
    .req_i     (req_i),
    .oldest_o  (oldest_o),
    .second_o  (second_o)
);
