// elm_dcache_snoop_props_bind: binds the snoop-responder checker into every elm_dcache_snoop
// (the proof and the simulations that compile this file); the checker takes the default
// snoop channel types elm_snoop_req_t and elm_snoop_rsp_t.
bind elm_dcache_snoop elm_dcache_snoop_props u_snoop_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .snoop_req_i   (snoop_req_i),
    .snoop_rsp_o   (snoop_rsp_o),
    .op_valid_o    (op_valid_o),
    .op_o          (op_o),
    .line_o        (line_o),
    .op_done_i     (op_done_i),
    .res_hit_i     (res_hit_i),
    .res_dirty_i   (res_dirty_i),
    .res_data_i    (res_data_i),
    .data_i        (data_i),
    .busy_o        (busy_o),
    .ic_inv_valid_o(ic_inv_valid_o),
    .ic_inv_line_o (ic_inv_line_o),
    .ic_inv_ready_i(ic_inv_ready_i)
);
