// elm_popcount: population count (number of set bits) of in_i.
// Balanced adder tree: the input is zero-padded to a power of two; level l adds pairs of
// l-bit sums into (l+1)-bit sums, so each adder is only as wide as its result.
// Latency: combinational, $clog2(Width) adder levels. Handshake: none.
module elm_popcount #(
    parameter int unsigned Width = 8,
    localparam int unsigned CntW = $clog2(Width + 1)
) (
    input  logic [Width-1:0] in_i,   // operand
    output logic [ CntW-1:0] cnt_o   // number of ones
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 0;
  localparam int unsigned NPad = 1 << Levels;

  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_popcount: Width must be at least 1");
  end

  logic [NPad-1:0] in_pad;

  assign in_pad = NPad'(in_i);

  for (genvar l = 0; l <= Levels; l++) begin : gen_lvl
    localparam int unsigned Nodes = NPad >> l;
    localparam int unsigned SumW = l + 1;
    logic [SumW-1:0] psum[Nodes];

    if (l == 0) begin : gen_leaf
      for (genvar j = 0; j < Nodes; j++) begin : gen_node
        assign psum[j] = in_pad[j];
      end
    end else begin : gen_inner
      for (genvar j = 0; j < Nodes; j++) begin : gen_node
        assign psum[j] = {1'b0, gen_lvl[l-1].psum[2*j]} + {1'b0, gen_lvl[l-1].psum[2*j+1]};
      end
    end
  end

  // The root has $clog2(NPad) + 1 >= CntW bits; the count never exceeds Width.
  assign cnt_o = gen_lvl[Levels].psum[0][CntW-1:0];

endmodule
