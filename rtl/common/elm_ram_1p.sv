// elm_ram_1p: synchronous single-port RAM, no write mask.
// Access: req_i && we_i writes wdata_i at the edge; req_i && !we_i reads, rdata_o holds the
// word from the cycle after the read until the next read (writes do not change rdata_o).
// Latency: read data one cycle after the read request.
// Default view (simulation and generic synthesis): flop array plus a read data register.
// ELM_ASAP7_MACROS view, for Depth * Width > FlopMaxBits: ASAP7 fakeram macros, tiled by
// depth and width. The shape is chosen at elaboration as the one with the fewest wasted bits
// (ties: fewer macros). Depth tiles are selected by the upper address bits (ce_in), the
// width tiles get the zero-padded write data; the depth tile of a read is registered and
// selects the read data in the next cycle. A hold register keeps rdata_o after the read
// cycle because a macro output is not defined when ce_in is low or after a write.
// At or below FlopMaxBits the flop view is kept in every view.
// Timing: a macro read takes the whole next stage (clk-to-q of the macro plus the read mux).
// Addresses must be below Depth (checked by SVA when Depth is not a power of two).
module elm_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    // Largest array kept in flops in the macro view
    parameter int unsigned FlopMaxBits = 4096,
    // Largest number of macros a tiling may use
    parameter int unsigned MaxMacros = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,    // clock
    // Access port
    input  logic             req_i,    // access request
    input  logic             we_i,     // write (1) or read (0)
    input  logic [AddrW-1:0] addr_i,   // word address
    input  logic [Width-1:0] wdata_i,  // write data
    output logic [Width-1:0] rdata_o   // read data, held until the next read
);

  if (Depth < 2) begin : gen_chk_depth
    $fatal(1, "elm_ram_1p: Depth must be at least 2");
  end
  if (FlopMaxBits < 1) begin : gen_chk_flop_max
    $fatal(1, "elm_ram_1p: FlopMaxBits must be at least 1");
  end
  if (MaxMacros < 1) begin : gen_chk_max_macros
    $fatal(1, "elm_ram_1p: MaxMacros must be at least 1");
  end
  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_ram_1p: Width must be at least 1");
  end

`ifdef ELM_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > FlopMaxBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : gen_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef ELM_ASAP7_MACROS
  // Single-port macro shapes of the platform (depth x width)
  localparam int unsigned NumShapes = 15;

  function automatic int unsigned shape_depth(input int unsigned s);
    case (s)
      0: return 128;
      1: return 2048;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned s);
    case (s)
      0: return 64;
      1: return 39;
      2: return 256;
      3: return 32;
      4: return 34;
      5: return 21;
      6: return 25;
      7: return 256;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Shape with the fewest wasted bits; ties go to the fewest macros, then the lower index.
  function automatic int unsigned best_shape();
    longint unsigned best_waste;
    longint unsigned best_count;
    int unsigned     best;
    best       = 0;
    best_waste = '1;
    best_count = '1;
    for (int unsigned s = 0; s < NumShapes; s++) begin
      longint unsigned tiles;
      longint unsigned waste;
      tiles = 64'(ceil_div(Depth, shape_depth(s))) * 64'(ceil_div(Width, shape_width(s)));
      waste = tiles * 64'(shape_depth(s)) * 64'(shape_width(s)) - 64'(Depth) * 64'(Width);
      if (waste < best_waste || (waste == best_waste && tiles < best_count)) begin
        best       = s;
        best_waste = waste;
        best_count = tiles;
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : gen_macro
    localparam int unsigned Shape = best_shape();
    localparam int unsigned MacroD = shape_depth(Shape);
    localparam int unsigned MacroW = shape_width(Shape);
    localparam int unsigned MacroAW = $clog2(MacroD);
    localparam int unsigned TilesD = ceil_div(Depth, MacroD);
    localparam int unsigned TilesW = ceil_div(Width, MacroW);
    localparam int unsigned TileW = (TilesD > 1) ? $clog2(TilesD) : 1;
    localparam int unsigned PadW = TilesW * MacroW;

    if (TilesD * TilesW > MaxMacros) begin : gen_chk_tiles
      $fatal(1, "elm_ram_1p: the requested shape needs more than MaxMacros macros");
    end

    logic [ TilesD-1:0]           tile_ce;
    logic [MacroAW-1:0]           macro_addr;
    logic [  TileW-1:0]           tile_sel;
    logic [   PadW-1:0]           wdata_pad;
    logic [ TilesD-1:0][PadW-1:0] tile_rdata;
    logic [   PadW-1:0]           mux_rdata;
    logic [  TileW-1:0]           rd_tile_q;
    logic                         rd_pend_q;
    logic [  Width-1:0]           hold_q;

    if (TilesD > 1) begin : gen_split
      assign macro_addr = addr_i[MacroAW-1:0];
      assign tile_sel   = addr_i[AddrW-1:MacroAW];
    end else begin : gen_single
      assign macro_addr = MacroAW'(addr_i);
      assign tile_sel   = '0;
    end

    assign wdata_pad = PadW'(wdata_i);

    always_comb begin
      for (int unsigned d = 0; d < TilesD; d++) begin
        tile_ce[d] = req_i && (tile_sel == TileW'(d));
      end
    end

    // Read bookkeeping: registered with the read, selects the read data next cycle.
    // rd_pend_q needs no reset: it has no feedback (next value = this cycle's read enable), so
    // it is defined from the first clock edge during reset, where the requester's reset
    // control logic holds the read enable low. A reset would not define rdata_o either:
    // before the first read it comes from hold_q, an unreset payload register, exactly as
    // the flop view's read register is undefined before the first read (the contract).
    always_ff @(posedge clk_i) begin
      rd_pend_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        rd_tile_q <= tile_sel;
      end
    end

    always_comb begin
      mux_rdata = '0;
      for (int unsigned d = 0; d < TilesD; d++) begin
        if (rd_tile_q == TileW'(d)) begin
          mux_rdata = tile_rdata[d];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_pend_q) begin
        hold_q <= mux_rdata[Width-1:0];
      end
    end

    assign rdata_o = rd_pend_q ? mux_rdata[Width-1:0] : hold_q;

    // Padding bits of the last width tile are never read.
    logic unused_pad_rdata;

    assign unused_pad_rdata = ^mux_rdata;

    // One macro instance per (depth tile, width tile)
    `define ELM_RAM_1P_TILES(MACRO) \
    for (genvar gd = 0; gd < TilesD; gd++) begin : gen_d \
      for (genvar gw = 0; gw < TilesW; gw++) begin : gen_w \
        MACRO u_macro ( \
            .clk    (clk_i), \
            .ce_in  (tile_ce[gd]), \
            .we_in  (we_i), \
            .addr_in(macro_addr), \
            .wd_in  (wdata_pad[gw*MacroW+:MacroW]), \
            .rd_out (tile_rdata[gd][gw*MacroW+:MacroW]) \
        ); \
      end \
    end

    case (Shape)
      0: begin : gen_s128x64
        `ELM_RAM_1P_TILES(fakeram7_128x64)
      end
      1: begin : gen_s2048x39
        `ELM_RAM_1P_TILES(fakeram7_2048x39)
      end
      2: begin : gen_s256x256
        `ELM_RAM_1P_TILES(fakeram7_256x256)
      end
      3: begin : gen_s256x32
        `ELM_RAM_1P_TILES(fakeram7_256x32)
      end
      4: begin : gen_s256x34
        `ELM_RAM_1P_TILES(fakeram7_256x34)
      end
      5: begin : gen_s64x21
        `ELM_RAM_1P_TILES(fakeram7_64x21)
      end
      6: begin : gen_s64x25
        `ELM_RAM_1P_TILES(fakeram7_64x25)
      end
      7: begin : gen_s64x256
        `ELM_RAM_1P_TILES(fakeram7_64x256)
      end
      8: begin : gen_s64x28
        `ELM_RAM_1P_TILES(fakeram7_64x28)
      end
      9: begin : gen_s256x128
        `ELM_RAM_1P_TILES(fakeram_256x128)
      end
      10: begin : gen_s256x64
        `ELM_RAM_1P_TILES(fakeram_256x64)
      end
      11: begin : gen_s32x46
        `ELM_RAM_1P_TILES(fakeram_32x46)
      end
      12: begin : gen_s512x8
        `ELM_RAM_1P_TILES(fakeram_512x8)
      end
      13: begin : gen_s64x20
        `ELM_RAM_1P_TILES(fakeram_64x20)
      end
      default:
      begin : gen_s64x22
        `ELM_RAM_1P_TILES(fakeram_64x22)
      end
    endcase
    `undef ELM_RAM_1P_TILES
  end
`endif

`ifndef SYNTHESIS
  // There is no reset port: the check is not masked before reset.
  if ((1 << AddrW) != Depth) begin : gen_chk_addr
    a_addr_range :
    assert property (@(posedge clk_i) req_i |-> addr_i < AddrW'(Depth))
    else $error("elm_ram_1p: address out of range");
  end
`endif

endmodule
