// elm_dcache_inj: fault injection into the D-cache arrays, armed by the safety unit.
// The write an armed register applies to is the next line fill write (FW: four data banks
// and the tag entry of one way) to its set (idx, a set index) or to any set (any_idx).
// Data: bit bitpos of the encoded row of bank 0 (bytes 0-15 of the line, two (72,64) code
// words; positions past 143 wrap once by 144) is flipped, and with dbl also the next bit of
// the same code word (position 71 of a word wraps to its bit 0), so that the word holds a
// double error. Tag: bit bitpos of the tag entry {tag, state, parity} is flipped (positions
// past the entry take bitpos[4:0]); dbl is ignored, as one parity bit cannot see a double
// flip. done_o pulses in the cycle of the write ([0] tag, [1] data); the safety unit disarms.
// Latency: combinational (masks and done in the cycle of the fill write). Handshakes: none.
module elm_dcache_inj
  import elm_pkg::*;
#(
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned EntryW = TagW + 3,
    localparam int unsigned WordW  = 72,
    localparam int unsigned RowW   = 2 * WordW
) (
    // Clock and reset (assertions only)
    input  logic                     clk_i,        // clock
    input  logic                     rst_ni,       // asynchronous reset
    // Injection registers of the safety unit
    input  elm_inj_t                 inj_tag_i,    // tag array
    input  elm_inj_t                 inj_data_i,   // data array
    // Fill write of the controller
    input  logic                     fill_wr_i,    // FW cycle: line and tag written
    input  logic        [SetW-1:0]   fill_set_i,   // its set
    // Masks XORed into the written code words, and the done pulses
    output logic        [RowW-1:0]   data_flip_o,  // encoded row of bank 0
    output logic        [EntryW-1:0] tag_flip_o,   // tag entry
    output logic        [1:0]        done_o        // [0] tag, [1] data
);

  logic       tag_hit;
  logic       data_hit;
  logic [7:0] dpos;       // position in the row (0 to 143)
  logic       dword;      // code word of dpos
  logic [6:0] dbit;       // position in that word (0 to 71)
  logic [7:0] dpos2;      // second position of a double injection
  logic [5:0] tpos;       // position in the tag entry
  logic       unused_tag;

  assign tag_hit  = fill_wr_i && inj_tag_i.arm &&
                    (inj_tag_i.any_idx || (inj_tag_i.idx == 16'(fill_set_i)));
  assign data_hit = fill_wr_i && inj_data_i.arm &&
                    (inj_data_i.any_idx || (inj_data_i.idx == 16'(fill_set_i)));
  assign done_o   = {data_hit, tag_hit};

  // Data positions: one wrap by the row width, then word and bit within the word
  always_comb begin
    dpos  = (inj_data_i.bitpos >= 8'(RowW)) ? (inj_data_i.bitpos - 8'(RowW)) :
                                              inj_data_i.bitpos;
    dword = (dpos >= 8'(WordW));
    dbit  = dword ? 7'(dpos - 8'(WordW)) : dpos[6:0];
    if (dbit == 7'(WordW - 1)) begin
      dpos2 = dword ? 8'(WordW) : 8'd0;
    end else begin
      dpos2 = dpos + 8'd1;
    end
  end

  always_comb begin
    data_flip_o = '0;
    if (data_hit) begin
      data_flip_o[dpos] = 1'b1;
      if (inj_data_i.dbl) begin
        data_flip_o[dpos2] = 1'b1;
      end
    end
  end

  assign tpos = (inj_tag_i.bitpos < 8'(EntryW)) ? inj_tag_i.bitpos[5:0] :
                                                 {1'b0, inj_tag_i.bitpos[4:0]};
  assign unused_tag = inj_tag_i.dbl;

  always_comb begin
    tag_flip_o = '0;
    if (tag_hit) begin
      tag_flip_o[tpos] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // A double injection stays within one code word; a tag injection flips one bit
  a_data_one_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_flip_o[RowW-1:WordW] == '0) || (data_flip_o[WordW-1:0] == '0))
  else $error("elm_dcache_inj: data flips in two code words");
  a_data_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_hit |-> ($countones(
      data_flip_o
  ) == (inj_data_i.dbl ? 2 : 1)))
  else $error("elm_dcache_inj: wrong number of data bits flipped");
  a_tag_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tag_flip_o))
  else $error("elm_dcache_inj: more than one tag bit flipped");
  a_done_at_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|done_o) |-> fill_wr_i)
  else $error("elm_dcache_inj: injection done outside a fill write");
`endif

endmodule
