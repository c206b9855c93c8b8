// elm_secded_72_64_enc: (72,64) Hsiao SECDED encoder.
// code_o[63:0] = data_i (systematic), code_o[71:64] = check bits.
// Check bit r is the XOR of the data bits selected by row r of the check matrix (HRow0..7).
// Columns of the matrix for the data bits: all 56 distinct weight-3 8-bit columns for data
// bits 0..55 and 8 weight-5 columns for bits 56..63; check bit r has the unit column e_r.
// All 72 columns are distinct and of odd weight, so any single error gives an odd syndrome
// equal to its column and any double error gives a nonzero even syndrome. Every row has 26
// ones (27-input XOR per check bit).
// Latency: combinational, five XOR2 levels. Handshake: none.
module elm_secded_72_64_enc (
    input  logic [63:0] data_i,  // data word
    output logic [71:0] code_o   // {check[7:0], data[63:0]}
);

  localparam int unsigned DataW = 64;
  localparam int unsigned CheckW = 8;

  // Check matrix rows (bit j set: data bit j contributes to check bit r)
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

  logic [CheckW-1:0] check;

  always_comb begin
    for (int unsigned r = 0; r < CheckW; r++) begin
      check[r] = ^(data_i & HMatrix[r]);
    end
  end

  assign code_o = {check, data_i};

endmodule
