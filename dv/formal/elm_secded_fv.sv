// elm_secded_fv: SymbiYosys harness of the SECDED encoder and decoder with
// elm_secded_props: any data word, any change of at most two bits between them.
module elm_secded_fv (
    input logic [63:0] data_i,
    input logic [71:0] err_i
);

  logic [71:0] code;
  logic [63:0] dec_data;
  logic [ 7:0] syndrome;
  logic        single_err;
  logic        double_err;

  elm_secded_72_64_enc u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  elm_secded_72_64_dec u_dec (
      .code_i      (code ^ err_i),
      .data_o      (dec_data),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  elm_secded_props u_props (
      .data_i      (data_i),
      .err_i       (err_i),
      .dec_data_i  (dec_data),
      .syndrome_i  (syndrome),
      .single_err_i(single_err),
      .double_err_i(double_err)
  );

endmodule
