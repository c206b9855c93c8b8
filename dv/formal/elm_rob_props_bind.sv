// elm_rob_props_bind: binds the reorder-buffer checker into every elm_rob (the proof and
// the simulations that compile this file).
bind elm_rob elm_rob_props #(
    .Entries    (Cfg.RobEntries),
    .DecodeWidth(Cfg.DecodeWidth),
    .CommitWidth(Cfg.CommitWidth)
) u_rob_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dis_valid_i (dis_valid_i),
    .free_o      (free_o),
    .tail_o      (tail_o),
    .head_valid_o(head_valid_o),
    .head_idx_o  (head_idx_o),
    .retire_cnt_i(retire_cnt_i),
    .br_update_i (br_update_i),
    .flush_i     (flush_i)
);
