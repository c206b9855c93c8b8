// elm_secded_props: properties of the elm_secded_72_64_enc / elm_secded_72_64_dec pair: a
// word encoded, changed in the bits of err_i, and decoded.
// Each property is written twice: with FORMAL defined (SymbiYosys, dv/formal/elm_secded.sby)
// as an immediate assertion, otherwise as a deferred immediate assertion (assert final; the
// pair has no clock), bound into the SECDED unit test by elm_common_props_bind.
// The proof assumes at most two changed bits; simulation checks only such words.
//   p_clean   no changed bit: data returned, zero syndrome, no error flag
//   p_single  one changed bit (data or check): data corrected, single_err only
//   p_double  two changed bits: double_err only
module elm_secded_props (
    input logic [63:0] data_i,        // word given to the encoder
    input logic [71:0] err_i,         // bits changed between encoder and decoder
    input logic [63:0] dec_data_i,    // decoder data_o
    input logic [ 7:0] syndrome_i,    // decoder syndrome_o
    input logic        single_err_i,  // decoder single_err_o
    input logic        double_err_i   // decoder double_err_o
);

  logic [6:0] weight;
  logic       p_clean;
  logic       p_single;
  logic       p_double;

  always_comb begin
    weight = '0;
    for (int unsigned i = 0; i < 72; i++) begin
      weight = weight + 7'(err_i[i]);
    end
  end

  assign p_clean = (weight != 7'd0) ||
      ((dec_data_i == data_i) && (syndrome_i == '0) && !single_err_i && !double_err_i);
  assign p_single = (weight != 7'd1) || ((dec_data_i == data_i) && single_err_i && !double_err_i);
  assign p_double = (weight != 7'd2) || (double_err_i && !single_err_i);

`ifdef FORMAL
  always_comb begin
    assume (weight <= 7'd2);
    assert (p_clean);
    assert (p_single);
    assert (p_double);
  end
`else
  always_comb begin
    a_clean :
    assert final (p_clean)
    else $error("elm_secded_props: clean word not returned unchanged");
    a_single :
    assert final (p_single)
    else $error("elm_secded_props: single error not corrected");
    a_double :
    assert final (p_double)
    else $error("elm_secded_props: double error not detected");
  end
`endif

endmodule
