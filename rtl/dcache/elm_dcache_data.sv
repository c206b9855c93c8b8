// elm_dcache_data: D-cache data array: 4 banks (address bits [5:4]) by Ways, each an
// elm_ram_1p of 64 rows x 144 bits (16 bytes plus 8 SECDED check bits per 8 bytes).
// Each bank has one access per cycle, already arbitrated by the top: a read enables the
// macros of en_i (all ways for a load), a write writes wdata_i into the macros of en_i (one
// way for a store row, one way in all four banks for a refill). Each macro has its own
// enable; the write enable and the row address are per bank.
// Latency: read data one cycle after the read request, held until the next read of that
// macro. Handshakes: none.
module elm_dcache_data
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned Ways  = Cfg.DcacheWays,
    localparam int unsigned Banks = BeatsPerLine,
    localparam int unsigned SetW  = PageOffW - LineOffW,
    localparam int unsigned Sets  = 1 << SetW,
    localparam int unsigned RowW  = 2 * 72
) (
    // Clock
    input  logic                                  clk_i,     // clock
    // One access per bank
    input  logic [Banks-1:0][Ways-1:0]            en_i,      // macros taking part
    input  logic [Banks-1:0]                      we_i,      // write (1) or read (0)
    input  logic [Banks-1:0][SetW-1:0]            set_i,     // row address
    input  logic [Banks-1:0][RowW-1:0]            wdata_i,   // encoded row
    output logic [Banks-1:0][Ways-1:0][RowW-1:0]  rdata_o    // read rows of every way
);

  if (Ways < 1) begin : gen_chk_ways
    $fatal(1, "elm_dcache_data: DcacheWays must be at least 1");
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    for (genvar w = 0; w < Ways; w++) begin : gen_way
      elm_ram_1p #(
          .Depth(Sets),
          .Width(RowW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (en_i[b][w]),
          .we_i   (we_i[b]),
          .addr_i (set_i[b]),
          .wdata_i(wdata_i[b]),
          .rdata_o(rdata_o[b][w])
      );
    end
  end

endmodule
