// elm_secded_72_64_dec: (72,64) Hsiao SECDED decoder and corrector.
// code_i[63:0] is the data, code_i[71:64] the check bits, as made by elm_secded_72_64_enc
// (same check matrix, repeated here as named constants).
// syndrome_o = recomputed check bits ^ received check bits.
//   zero                              : no error
//   odd weight, equal to a column     : single error, corrected (a check-bit error leaves
//                                       data_o equal to code_i[63:0]); single_err_o
//   even weight, or odd with no column: uncorrectable (all double errors); double_err_o,
//                                       data_o is code_i[63:0] unchanged
// Latency: combinational: 27-input XOR tree, 8-bit column compare, correction XOR.
// Handshake: none.
module elm_secded_72_64_dec (
    input  logic [71:0] code_i,        // received code word
    output logic [63:0] data_o,        // corrected data
    output logic [ 7:0] syndrome_o,    // error syndrome
    output logic        single_err_o,  // single error found and corrected
    output logic        double_err_o   // uncorrectable error (any double error)
);

  localparam int unsigned DataW = 64;
  localparam int unsigned CheckW = 8;

  // Check matrix rows, identical to elm_secded_72_64_enc (bit j: data bit j is in check r)
  localparam logic [DataW-1:0] HRow0 = 64'h5B00_0000_001F_FFFF;
  localparam logic [DataW-1:0] HRow1 = 64'h6B00_000F_FFE0_003F;
  localparam logic [DataW-1:0] HRow2 = 64'h6D00_3FF0_03E0_07C1;
  localparam logic [DataW-1:0] HRow3 = 64'hAD0F_C0F0_3C20_7842;
  localparam logic [DataW-1:0] HRow4 = 64'hB571_C711_C443_8884;
  localparam logic [DataW-1:0] HRow5 = 64'hB6B6_5926_488C_9108;
  localparam logic [DataW-1:0] HRow6 = 64'hD6DA_AA4A_9115_2210;
  localparam logic [DataW-1:0] HRow7 = 64'hDAED_348D_221A_4420;
  localparam logic [CheckW-1:0][DataW-1:0] HMatrix = {
    HRow7, HRow6, HRow5, HRow4, HRow3, HRow2, HRow1, HRow0
  };

  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] flip;
  logic [CheckW-1:0] check_hit;
  logic              col_hit;
  logic              syn_odd;

  // Syndrome: recomputed check bits XOR received check bits
  always_comb begin
    for (int unsigned r = 0; r < CheckW; r++) begin
      syndrome[r] = (^(code_i[DataW-1:0] & HMatrix[r])) ^ code_i[DataW+r];
    end
  end

  // A data bit is flipped when the syndrome equals its column of the check matrix.
  always_comb begin
    for (int unsigned j = 0; j < DataW; j++) begin
      logic [CheckW-1:0] col;
      for (int unsigned r = 0; r < CheckW; r++) begin
        col[r] = HMatrix[r][j];
      end
      flip[j] = (syndrome == col);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < CheckW; r++) begin
      check_hit[r] = (syndrome == CheckW'(1 << r));
    end
  end

  assign syn_odd = ^syndrome;
  assign col_hit = (|flip) || (|check_hit);

  assign data_o       = code_i[DataW-1:0] ^ flip;
  assign syndrome_o   = syndrome;
  assign single_err_o = syn_odd && col_hit;
  assign double_err_o = (syndrome != '0) && !(syn_odd && col_hit);

endmodule
