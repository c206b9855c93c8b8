// elm_ls_cmp_group: registered compare of one output group of the lockstep top: the main
// core's delayed word (a) against the checker's (b), each {valid, payload when valid}.
// Latency: stage C0 registers both qualified words; C1 registers the XOR-OR of each 64-bit
// chunk; C2 registers the OR of the chunks as mis_o: mis_o is high two cycles after the C0
// registers hold different words (three after the inputs differ).
// inject_i inverts bit 0 of b's word in C0 for that cycle (self-test). en_i low (split mode)
// keeps the words at zero. A group without a valid takes valid_*_i = 1.
module elm_ls_cmp_group #(
    parameter int unsigned Width = 64  // payload bits
) (
    input  logic             clk_i,      // core clock
    input  logic             rst_ni,     // asynchronous reset, active low
    input  logic             en_i,       // compare enabled (lock mode)
    input  logic             inject_i,   // self-test: one-cycle difference
    input  logic             valid_a_i,  // main core, delayed
    input  logic [Width-1:0] data_a_i,
    input  logic             valid_b_i,  // checker core
    input  logic [Width-1:0] data_b_i,
    output logic             mis_o       // the words differed (registered, C2)
);

  localparam int unsigned WordW = Width + 1;
  localparam int unsigned ChunkW = 64;
  localparam int unsigned NumChunks = (WordW + ChunkW - 1) / ChunkW;
  localparam int unsigned PadW = NumChunks * ChunkW;

  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_ls_cmp_group: Width must be at least 1");
  end
  if (NumChunks > 8) begin : gen_chk_chunks
    $fatal(1, "elm_ls_cmp_group: more than 8 chunks do not fit the C2 OR of one stage");
  end

  // C0: qualified words at the comparator's boundary (payload zero while its valid is low)
  logic [WordW-1:0] word_a_d, word_b_d;
  logic [WordW-1:0] word_a_q, word_b_q;

  assign word_a_d = en_i ? {valid_a_i, valid_a_i ? data_a_i : '0} : '0;
  assign word_b_d = en_i ? ({valid_b_i, valid_b_i ? data_b_i : '0} ^ WordW'(inject_i)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_a_q <= '0;
      word_b_q <= '0;
    end else begin
      word_a_q <= word_a_d;
      word_b_q <= word_b_d;
    end
  end

  // C1: one XOR-OR per 64-bit chunk
  logic [PadW-1:0] diff;
  logic [NumChunks-1:0] chunk_mis_d, chunk_mis_q;

  assign diff = PadW'(word_a_q ^ word_b_q);

  for (genvar c = 0; c < NumChunks; c++) begin : gen_chunk
    assign chunk_mis_d[c] = |diff[c*ChunkW+:ChunkW];
  end

  // C2: OR of the chunks
  logic mis_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_mis_q <= '0;
      mis_q       <= 1'b0;
    end else begin
      chunk_mis_q <= chunk_mis_d;
      mis_q       <= |chunk_mis_q;
    end
  end

  assign mis_o = mis_q;

`ifndef SYNTHESIS
  // a difference in C0 is reported two cycles later
  a_mis_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (word_a_q != word_b_q) |=> ##1 mis_o)
  else $error("elm_ls_cmp_group: a difference of the words was not reported");
  // no report without a difference two cycles before
  a_no_false_mis :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mis_o |-> $past(word_a_q != word_b_q, 2))
  else $error("elm_ls_cmp_group: a difference reported without one");
`endif

endmodule
