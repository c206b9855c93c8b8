// elm_parity: parity bit generator.
// Odd = 0: even parity, parity_o = ^data_i (data plus parity has an even number of ones).
// Odd = 1: odd parity, parity_o = ~^data_i (data plus parity has an odd number of ones).
// Latency: combinational, an XOR tree of $clog2(Width) levels. Handshake: none.
module elm_parity #(
    parameter int unsigned Width = 8,
    parameter bit Odd = 1'b0
) (
    input  logic [Width-1:0] data_i,   // protected data
    output logic             parity_o  // parity bit
);

  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_parity: Width must be at least 1");
  end

  assign parity_o = (^data_i) ^ Odd;

endmodule
