// elm_dcache_tags: D-cache tag array in flops, one entry per set and way.
// Entry: {physical tag [55:12], state (Invalid 00, Clean 01, Dirty 11), even parity over tag
// and state}. The array is reset to all zero (Invalid with correct parity).
// Read ports: one per load pipe (M1, combinational from the registered set index; the top
// registers the entries into M2) and one for the maintenance controller (combinational).
// Replacement: a round-robin way pointer per set, advanced by the controller at a fill.
// Write port: one entry per cycle (one-hot way), effective at the next edge; a read in the
// same cycle returns the old entry. Only the maintenance controller writes; wr_flip_i (fault
// injection) is XORed into the written entry after its parity.
// Latency: reads combinational; writes one cycle. Handshakes: none.
module elm_dcache_tags
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg   = ElmCfgApplication,
    parameter int unsigned NumRd = 2,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned Sets   = 1 << SetW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned EntryW = TagW + 3,
    localparam int unsigned WayW   = (Ways > 1) ? $clog2(Ways) : 1
) (
    // Clock and reset
    input  logic                                    clk_i,         // clock
    input  logic                                    rst_ni,        // asynchronous reset
    // Load pipe read ports (M1)
    input  logic [NumRd-1:0][  SetW-1:0]            ld_set_i,      // set of each load
    output logic [NumRd-1:0][  Ways-1:0][EntryW-1:0] ld_entry_o,   // entries of all ways
    // Controller read port
    input  logic            [  SetW-1:0]            ctl_set_i,     // set to read
    output logic            [  Ways-1:0][EntryW-1:0] ctl_entry_o,  // entries of all ways
    output logic            [  Ways-1:0]            ctl_rr_way_o,  // replacement pointer
    // Write port (controller)
    input  logic                                    wr_en_i,       // write one entry
    input  logic            [  SetW-1:0]            wr_set_i,      // set
    input  logic            [  Ways-1:0]            wr_way_i,      // one-hot way
    input  logic            [  TagW-1:0]            wr_tag_i,      // physical tag
    input  logic            [       1:0]            wr_state_i,    // new state
    input  logic                                    rr_adv_i,      // advance wr_set_i pointer
    input  logic            [EntryW-1:0]            wr_flip_i      // injected bit flips
);

  if (Cfg.DcacheBytes != Ways * Sets * LineBytes) begin : gen_chk_geometry
    $fatal(1, "elm_dcache_tags: DcacheBytes must be Ways x 4 KB");
  end
  if (NumRd < 1) begin : gen_chk_rd
    $fatal(1, "elm_dcache_tags: NumRd must be at least 1");
  end

  logic [Ways-1:0][EntryW-1:0] tag_q  [Sets];
  logic [WayW-1:0]             rr_q   [Sets];
  logic [EntryW-1:0]           wr_entry;
  logic                        wr_par;

  assign wr_par   = ^{wr_tag_i, wr_state_i};
  // Fault injection flips bits of the entry after its parity is computed
  assign wr_entry = {wr_tag_i, wr_state_i, wr_par} ^ wr_flip_i;

  // Read ports: a 64-to-1 multiplexer per way from the flops
  for (genvar p = 0; p < NumRd; p++) begin : gen_ld_rd
    assign ld_entry_o[p] = tag_q[ld_set_i[p]];
  end
  assign ctl_entry_o = tag_q[ctl_set_i];

  always_comb begin
    ctl_rr_way_o = '0;
    ctl_rr_way_o[rr_q[ctl_set_i]] = 1'b1;
  end

  // Entries are control state (the valid bits live in them), so the whole array is reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        tag_q[s] <= '0;
      end
    end else if (wr_en_i) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (wr_way_i[w]) begin
          tag_q[wr_set_i][w] <= wr_entry;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        rr_q[s] <= '0;
      end
    end else if (wr_en_i && rr_adv_i) begin
      rr_q[wr_set_i] <= (rr_q[wr_set_i] == WayW'(Ways - 1)) ? '0 : rr_q[wr_set_i] + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_wr_way_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> $onehot(wr_way_i))
  else $error("elm_dcache_tags: write way select not one-hot");
`endif

endmodule
