// elm_common_props_bind: binds the property checkers of dv/formal (the concurrent form of
// the properties SymbiYosys proves) into every instance of the common cells in the
// common-cell unit tests (compilation-unit bind statements, no module).
bind elm_fifo elm_fifo_props #(
    .T          (T),
    .Depth      (Depth),
    .FallThrough(FallThrough)
) u_fifo_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);

bind elm_spill_reg elm_spill_reg_props #(
    .T(T)
) u_spill_reg_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);

bind elm_rr_arb elm_rr_arb_props #(
    .N(N)
) u_rr_arb_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i),
    .gnt_o    (gnt_o),
    .gnt_idx_o(gnt_idx_o),
    .valid_o  (valid_o)
);

bind elm_age_arb elm_age_arb_props #(
    .N   (N),
    .AgeW(AgeW)
) u_age_arb_props (
    .req_i    (req_i),
    .age_i    (age_i),
    .gnt_o    (gnt_o),
    .gnt_idx_o(gnt_idx_o),
    .valid_o  (valid_o)
);

bind elm_credit_cnt elm_credit_cnt_props #(
    .MaxCredits(MaxCredits),
    .MaxTake   (MaxTake),
    .MaxGive   (MaxGive)
) u_credit_cnt_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .take_i   (take_i),
    .give_i   (give_i),
    .credits_o(credits_o),
    .avail_o  (avail_o)
);

bind elm_onehot_mux elm_onehot_mux_props #(
    .N(N),
    .T(T)
) u_onehot_mux_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sel_i (sel_i),
    .in_i  (in_i),
    .out_o (out_o)
);
