// elm_rename_freelist_props_bind: binds the free-list checker into every
// elm_rename_freelist (the proof and the simulations that compile this file).
bind elm_rename_freelist elm_rename_freelist_props #(
    .Entries  (Entries),
    .FirstPreg(FirstPreg),
    .NumPop   (NumPop),
    .NumPush  (NumPush),
    .NumCkpt  (NumCkpt)
) u_freelist_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .free_cnt_o   (free_cnt_o),
    .pop_cnt_i    (pop_cnt_i),
    .ckpt_take_i  (ckpt_take_i),
    .restore_i    (restore_i),
    .restore_idx_i(restore_idx_i),
    .flush_i      (flush_i),
    .push_en_i    (push_en_i),
    .push_preg_i  (push_preg_i),
    .entry_q      (entry_q),
    .head_q       (head_q),
    .commit_head_q(commit_head_q),
    .tail_q       (tail_q),
    .ckpt_head_q  (ckpt_head_q)
);
