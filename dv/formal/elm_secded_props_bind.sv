// elm_secded_props_bind: binds the SECDED pair check of dv/formal (the simulation form of
// the properties SymbiYosys proves) into the SECDED unit test.
bind tb_elm_secded elm_secded_props u_secded_props (
    .data_i      (data),
    .err_i       (err),
    .dec_data_i  (dec_data),
    .syndrome_i  (syndrome),
    .single_err_i(single_err),
    .double_err_i(double_err)
);
