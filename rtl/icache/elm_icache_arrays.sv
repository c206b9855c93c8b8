// elm_icache_arrays: tag and data arrays of the I-cache behind elm_ram_1p.
// Tags: one RAM per way, Sets words of TagW bits (tag and its parity).
// Data: one RAM per way and row of the line (bank = address bits [5:4]), Sets words of RowW
// bits (16 bytes, 8 predecode parcels, parity), so that a line fill writes the four rows of
// one way in one cycle and a fetch reads one bank of one way.
// Port: one access per cycle, chosen by the top: a read (rd_req_i: all tags and, unless
// rd_tag_only_i, the bank rd_row_i of way rd_way_i) or a line write (wr_req_i: the tag and all
// four banks of way wr_way_i). Read data is valid in the cycle after the read (F1) and held
// until the next read; tags_o gives every way, row_o the bank that was read.
// Each RAM has its own address select and write enable, driven by its own request term, so
// that no net fans out to the pins of every macro (208 in the Application configuration).
// Latency: one cycle (SRAM read takes the whole F1 stage; the bank select is a registered
// one-hot AND-OR mux). Handshake: none.
module elm_icache_arrays #(
    parameter int unsigned Ways = 4,
    parameter int unsigned Sets = 128,
    parameter int unsigned TagW = 45,
    parameter int unsigned RowW = 164,
    localparam int unsigned IdxW = $clog2(Sets),
    localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned Banks = 4
) (
    // Clock
    input  logic                       clk_i,
    // Read (F0)
    input  logic                       rd_req_i,
    input  logic                       rd_tag_only_i,   // tag probe: no data bank is read
    input  logic [IdxW-1:0]            rd_idx_i,
    input  logic [WayW-1:0]            rd_way_i,        // predicted way
    input  logic [1:0]                 rd_row_i,        // bank
    // Line write
    input  logic                       wr_req_i,
    input  logic [IdxW-1:0]            wr_idx_i,
    input  logic [WayW-1:0]            wr_way_i,
    input  logic [TagW-1:0]            wr_tag_i,
    input  logic [Banks-1:0][RowW-1:0] wr_rows_i,
    // Read data (F1)
    output logic [Ways-1:0][TagW-1:0]  tags_o,
    output logic [RowW-1:0]            row_o
);

  if ((1 << IdxW) != Sets) begin : gen_chk_sets
    $fatal(1, "elm_icache_arrays: Sets must be a power of two");
  end
  if (Ways < 1) begin : gen_chk_ways
    $fatal(1, "elm_icache_arrays: Ways must be at least 1");
  end

  // Way written by a line fill
  logic [Ways-1:0] wr_sel;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      wr_sel[w] = wr_req_i && (wr_way_i == WayW'(w));
    end
  end

  // Registered one-hot select of the bank read in the previous cycle
  logic [Ways-1:0][Banks-1:0] rd_sel;
  logic [Ways-1:0][Banks-1:0] rd_sel_q;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        rd_sel[w][b] = rd_req_i && !rd_tag_only_i && (rd_way_i == WayW'(w)) && (rd_row_i == 2'(b));
      end
    end
  end

  // The select only steers the read data mux; it is loaded with every data read.
  always_ff @(posedge clk_i) begin
    if (rd_req_i && !rd_tag_only_i) begin
      rd_sel_q <= rd_sel;
    end
  end

  logic [Ways-1:0][Banks-1:0][RowW-1:0] bank_rdata;

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic            tag_req;
    logic [IdxW-1:0] tag_addr;

    // A tag RAM is written only by a fill of its way, else read (all ways at once).
    assign tag_req  = rd_req_i || wr_sel[w];
    assign tag_addr = wr_sel[w] ? wr_idx_i : rd_idx_i;

    elm_ram_1p #(
        .Depth(Sets),
        .Width(TagW)
    ) u_tag (
        .clk_i  (clk_i),
        .req_i  (tag_req),
        .we_i   (wr_sel[w]),
        .addr_i (tag_addr),
        .wdata_i(wr_tag_i),
        .rdata_o(tags_o[w])
    );

    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      logic            data_req;
      logic            data_we;
      logic [IdxW-1:0] data_addr;

      // Requested for the read of this bank or the fill of this way (never both): a request
      // without the read select is the fill.
      assign data_req  = rd_sel[w][b] || wr_sel[w];
      assign data_we   = !rd_sel[w][b];
      assign data_addr = rd_sel[w][b] ? rd_idx_i : wr_idx_i;

      elm_ram_1p #(
          .Depth(Sets),
          .Width(RowW)
      ) u_data (
          .clk_i  (clk_i),
          .req_i  (data_req),
          .we_i   (data_we),
          .addr_i (data_addr),
          .wdata_i(wr_rows_i[b]),
          .rdata_o(bank_rdata[w][b])
      );
    end
  end

  always_comb begin
    row_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        row_o = row_o | ({RowW{rd_sel_q[w][b]}} & bank_rdata[w][b]);
      end
    end
  end

`ifndef SYNTHESIS
  // Reads and writes share the port: the top never requests both.
  a_port_exclusive :
  assert property (@(posedge clk_i) !(rd_req_i && wr_req_i))
  else $error("elm_icache_arrays: read and write in the same cycle");

  a_sel_onehot :
  assert property (@(posedge clk_i) rd_req_i && !rd_tag_only_i |=> $onehot0(rd_sel_q))
  else $error("elm_icache_arrays: more than one bank selected");
`endif

endmodule
