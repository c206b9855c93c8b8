// elm_dcache_lookup: M2 hit logic of one load pipe.
// Inputs are the M1-registered tag entries and 144-bit rows of every way of the load's set
// and bank, and the physical tag of the load (M2). Per way: tag compare, state check and tag
// parity check run in parallel; a way with a parity error never hits. The hit way selects
// its row (one-hot AND-OR), two SECDED decoders correct it and flag single and double errors.
// par_err_o names the first way with a tag parity error (the top nacks the load and has the
// line invalidated).
// Latency: combinational (compare, way multiplexer, decoder). Handshakes: none.
module elm_dcache_lookup
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned EntryW = TagW + 3,
    localparam int unsigned RowW   = 2 * 72
) (
    // Assertion clock and reset (no logic)
    input  logic                             clk_i,         // clock of the one-hot check
    input  logic                             rst_ni,        // reset of the one-hot check
    // Array outputs registered in M1
    input  logic [Ways-1:0][EntryW-1:0]      entry_i,       // tag entries
    input  logic [Ways-1:0][  RowW-1:0]      row_i,         // encoded rows of the bank
    // Load
    input  logic           [  TagW-1:0]      tag_i,         // physical tag [55:12]
    // Result
    output logic                             hit_o,         // a way holds the line
    output logic           [  Ways-1:0]      hit_way_o,     // one-hot hit way
    output logic                             hit_dirty_o,   // the hit line is Dirty
    output logic           [RowBytes*8-1:0]  data_o,        // corrected row
    output logic                             ecc_single_o,  // corrected error in the row
    output logic                             ecc_double_o,  // uncorrectable error in the row
    output logic           [          15:0]  syndrome_o,    // {upper, lower} word syndromes
    output logic                             par_err_o,     // tag parity error in the set
    output logic           [  Ways-1:0]      par_way_o,     // one-hot first way in error
    output logic                             par_dirty_o    // that way reads as Dirty
);

  localparam logic [1:0] StInvalid = 2'b00;
  localparam logic [1:0] StDirty = 2'b11;

  logic [Ways-1:0] way_par_err;
  logic [Ways-1:0] way_hit;
  logic [Ways-1:0] way_dirty;
  logic [RowW-1:0] hit_row;
  logic [1:0]      word_single;
  logic [1:0]      word_double;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_par_err[w] = ^entry_i[w];
      way_dirty[w]   = (entry_i[w][2:1] == StDirty);
      way_hit[w]     = (entry_i[w][EntryW-1:3] == tag_i) && (entry_i[w][2:1] != StInvalid) &&
                       !way_par_err[w];
    end
  end

  assign hit_way_o   = way_hit;
  assign hit_o       = |way_hit;
  assign hit_dirty_o = |(way_hit & way_dirty);
  assign par_err_o   = |way_par_err;
  assign par_way_o   = way_par_err & (~way_par_err + 1'b1);
  assign par_dirty_o = |(par_way_o & way_dirty);

  elm_onehot_mux #(
      .N(Ways),
      .T(logic [RowW-1:0])
  ) u_row_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (way_hit),
      .in_i  (row_i),
      .out_o (hit_row)
  );

  for (genvar k = 0; k < 2; k++) begin : gen_dec
    elm_secded_72_64_dec u_dec (
        .code_i      (hit_row[72*k+:72]),
        .data_o      (data_o[64*k+:64]),
        .syndrome_o  (syndrome_o[8*k+:8]),
        .single_err_o(word_single[k]),
        .double_err_o(word_double[k])
    );
  end

  // A double error in either word makes the row uncorrectable; a single error alone is fixed.
  assign ecc_double_o = hit_o && (|word_double);
  assign ecc_single_o = hit_o && (|word_single) && !(|word_double);

endmodule
