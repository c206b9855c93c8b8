// elm_dcache_lookup: M2 hit logic of one load pipe.
// Inputs are the M1-registered results of the load's set and bank, per way: tag, live (valid
// state and good parity), dirty, the SECDED-corrected row with its syndromes and error flags
// (decoded in M1 by elm_dcache_ldpipe), and the first way with a tag parity error; and the
// physical tag of the load (M2). The physical tag drives only the tag compare and the one-hot
// way select (AND-OR) of the row, the syndrome and the flags.
// par_err_o names the first way with a tag parity error (the top nacks the load and has the
// line invalidated).
// Latency: combinational (compare, way multiplexer). Handshakes: none.
module elm_dcache_lookup
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned RowDW  = RowBytes * 8
) (
    // Assertion clock and reset (no logic)
    input  logic                             clk_i,         // clock of the one-hot check
    input  logic                             rst_ni,        // reset of the one-hot check
    // Per-way results registered in M1
    input  logic [Ways-1:0][  TagW-1:0]      way_tag_i,     // tags
    input  logic [Ways-1:0]                  way_live_i,    // valid state, parity good
    input  logic [Ways-1:0]                  way_dirty_i,   // state Dirty
    input  logic [Ways-1:0]                  par_way_i,     // one-hot first way in error
    input  logic [Ways-1:0][ RowDW-1:0]      way_data_i,    // corrected rows
    input  logic [Ways-1:0][      15:0]      way_syn_i,     // {upper, lower} syndromes
    input  logic [Ways-1:0]                  way_single_i,  // corrected error in the row
    input  logic [Ways-1:0]                  way_double_i,  // uncorrectable error in the row
    // Load
    input  logic           [  TagW-1:0]      tag_i,         // physical tag [55:12]
    // Result
    output logic                             hit_o,         // a way holds the line
    output logic           [  Ways-1:0]      hit_way_o,     // one-hot hit way
    output logic                             hit_dirty_o,   // the hit line is Dirty
    output logic           [ RowDW-1:0]      data_o,        // corrected row
    output logic                             ecc_single_o,  // corrected error in the row
    output logic                             ecc_double_o,  // uncorrectable error in the row
    output logic           [          15:0]  syndrome_o,    // {upper, lower} word syndromes
    output logic                             par_err_o,     // tag parity error in the set
    output logic           [  Ways-1:0]      par_way_o,     // one-hot first way in error
    output logic                             par_dirty_o    // that way reads as Dirty
);

  logic [Ways-1:0] way_hit;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_hit[w] = (way_tag_i[w] == tag_i) && way_live_i[w];
    end
  end

  assign hit_way_o    = way_hit;
  assign hit_o        = |way_hit;
  assign hit_dirty_o  = |(way_hit & way_dirty_i);
  assign par_err_o    = |par_way_i;
  assign par_way_o    = par_way_i;
  assign par_dirty_o  = |(par_way_i & way_dirty_i);
  assign ecc_single_o = |(way_hit & way_single_i);
  assign ecc_double_o = |(way_hit & way_double_i);

  elm_onehot_mux #(
      .N(Ways),
      .T(logic [RowDW-1:0])
  ) u_data_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (way_hit),
      .in_i  (way_data_i),
      .out_o (data_o)
  );

  elm_onehot_mux #(
      .N(Ways),
      .T(logic [15:0])
  ) u_syn_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (way_hit),
      .in_i  (way_syn_i),
      .out_o (syndrome_o)
  );

endmodule
