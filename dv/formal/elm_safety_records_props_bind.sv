// elm_safety_records_props_bind: binds the error-record checker into every
// elm_safety_records (the proof and the simulations that compile this file).
bind elm_safety_records elm_safety_records_props #(
    .NumRecords(NumRecords),
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth)
) u_records_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .err_i      (err_i),
    .clr_sel_i  (clr_sel_i),
    .clr_all_i  (clr_all_i),
    .clr_ovf_i  (clr_ovf_i),
    .q_in_ready (q_in_ready),
    .q_out_valid(q_out_valid),
    .q_pop      (q_pop),
    .ev_valid_q (ev_valid_q),
    .ev_q       (ev_q),
    .rec_valid_q(rec_valid_q),
    .rec_q      (rec_q),
    .rec_cnt_q  (rec_cnt_q),
    .table_ovf_q(table_ovf_q),
    .queue_ovf_q(queue_ovf_q)
);
