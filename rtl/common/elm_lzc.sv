// elm_lzc: leading zero count (Trailing = 0, counted from in_i[Width-1] down) or trailing
// zero count (Trailing = 1, counted from in_i[0] up).
// Tree form: the input is padded with zeros at the far end to a power of two; each tree level
// merges two halves: count = hi_valid ? hi_count : (half_size + lo_count), where the add is a
// single OR because lo_count < half_size. $clog2(Width) mux levels.
// cnt_o is 0 when the input is all zero; empty_o flags that case.
// Latency: combinational. Handshake: none.
module elm_lzc #(
    parameter int unsigned Width = 8,
    parameter bit Trailing = 1'b0,
    localparam int unsigned CntW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [Width-1:0] in_i,     // operand
    output logic [ CntW-1:0] cnt_o,    // number of zeros before the first one
    output logic             empty_o   // operand is all zero
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 0;
  localparam int unsigned NPad = 1 << Levels;

  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_lzc: Width must be at least 1");
  end

  // scan[k] is the k-th bit in scan order (scan[0] first)
  logic [NPad-1:0] scan;

  always_comb begin
    scan = '0;
    for (int unsigned k = 0; k < Width; k++) begin
      scan[k] = Trailing ? in_i[k] : in_i[Width-1-k];
    end
  end

  // Node j of level l covers scan bits [j*2**l, (j+1)*2**l); its count has l significant bits.
  for (genvar l = 0; l <= Levels; l++) begin : gen_lvl
    localparam int unsigned Nodes = NPad >> l;
    logic            valid [Nodes];
    logic [CntW-1:0] cnt   [Nodes];

    if (l == 0) begin : gen_leaf
      for (genvar j = 0; j < Nodes; j++) begin : gen_node
        assign valid[j] = scan[j];
        assign cnt[j]   = '0;
      end
    end else begin : gen_inner
      localparam logic [CntW-1:0] HalfBit = CntW'(1) << (l - 1);
      for (genvar j = 0; j < Nodes; j++) begin : gen_node
        assign valid[j] = gen_lvl[l-1].valid[2*j] || gen_lvl[l-1].valid[2*j+1];
        assign cnt[j] = gen_lvl[l-1].valid[2*j] ? gen_lvl[l-1].cnt[2*j]
                                                : (gen_lvl[l-1].cnt[2*j+1] | HalfBit);
      end
    end
  end

  assign empty_o = !gen_lvl[Levels].valid[0];
  assign cnt_o   = empty_o ? '0 : gen_lvl[Levels].cnt[0];

endmodule
