// elm_biu_props_bind: binds the AXI master checker into every elm_biu (the proof and the
// simulations that compile this file); the checker takes the default AXI types
// elm_axi_req_t and elm_axi_rsp_t.
bind elm_biu elm_biu_props u_biu_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .axi_req_o(axi_req_o),
    .axi_rsp_i(axi_rsp_i)
);
