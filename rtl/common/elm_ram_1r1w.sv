// elm_ram_1r1w: synchronous RAM with one write port and one read port, optional write mask.
// Write: we_i writes wdata_i at waddr_i at the edge, in those of the MaskW equal fields of the
// word whose wmask_i bit is set (MaskW = 1, the default, with wmask_i unconnected: the whole
// word). Read: re_i reads raddr_i; rdata_o holds the word from the cycle after the read until
// the next read.
// Read-during-write to the same address in the same cycle returns the OLD data (the word
// before the write); no bypass of the write data.
// Latency: read data one cycle after re_i.
// Default view (simulation and generic synthesis): one flop array (no duplicated copies)
// plus a read data register.
// ELM_ASAP7_MACROS view, for Depth * Width > FlopMaxBits: ASAP7 fakeregfile two-port macros
// (128x64, 32x46, 64x64), tiled by depth and width with the fewest wasted bits (ties: fewer
// macros); the macros' bit write mask from wmask_i; the read depth tile is registered and
// selects the read data next cycle; a hold register keeps rdata_o after the read cycle. The
// macro view returns old data on a same-address collision only if the macro does (assumed,
// see the microarchitecture chapter).
// Addresses must be below Depth (checked by SVA when Depth is not a power of two).
module elm_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    // Largest array kept in flops in the macro view
    parameter int unsigned FlopMaxBits = 4096,
    // Largest number of macros a tiling may use
    parameter int unsigned MaxMacros = 64,
    // Write-mask fields of a word (each Width / MaskW bits wide)
    parameter int unsigned MaskW = 1,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,    // clock
    // Write port
    input  logic             we_i,     // write enable
    input  logic [AddrW-1:0] waddr_i,  // write address
    input  logic [Width-1:0] wdata_i,  // write data
    input  logic [MaskW-1:0] wmask_i = '1,  // fields written (all when unconnected)
    // Read port
    input  logic             re_i,     // read enable
    input  logic [AddrW-1:0] raddr_i,  // read address
    output logic [Width-1:0] rdata_o   // read data, held until the next read
);

  if (Depth < 2) begin : gen_chk_depth
    $fatal(1, "elm_ram_1r1w: Depth must be at least 2");
  end
  if (FlopMaxBits < 1) begin : gen_chk_flop_max
    $fatal(1, "elm_ram_1r1w: FlopMaxBits must be at least 1");
  end
  if (MaxMacros < 1) begin : gen_chk_max_macros
    $fatal(1, "elm_ram_1r1w: MaxMacros must be at least 1");
  end
  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_ram_1r1w: Width must be at least 1");
  end
  if ((MaskW < 1) || ((Width % MaskW) != 0)) begin : gen_chk_mask
    $fatal(1, "elm_ram_1r1w: MaskW must divide Width");
  end

  localparam int unsigned FieldW = Width / MaskW;

`ifdef ELM_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > FlopMaxBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : gen_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    if (MaskW == 1) begin : gen_word_write
      always_ff @(posedge clk_i) begin
        if (we_i && wmask_i[0]) begin
          mem_q[waddr_i] <= wdata_i;
        end
      end
    end else begin : gen_field_write
      always_ff @(posedge clk_i) begin
        if (we_i) begin
          for (int unsigned f = 0; f < MaskW; f++) begin
            if (wmask_i[f]) begin
              mem_q[waddr_i][f*FieldW+:FieldW] <= wdata_i[f*FieldW+:FieldW];
            end
          end
        end
      end
    end

    // Nonblocking update of mem_q: a same-cycle read sees the old word.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef ELM_ASAP7_MACROS
  // Two-port register file macro shapes of the platform (depth x width)
  localparam int unsigned NumShapes = 3;

  function automatic int unsigned shape_depth(input int unsigned s);
    case (s)
      0: return 128;
      1: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned s);
    case (s)
      0: return 64;
      1: return 46;
      default: return 64;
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
      $fatal(1, "elm_ram_1r1w: the requested shape needs more than MaxMacros macros");
    end

    logic [ TilesD-1:0]           tile_wen;
    logic [ TilesD-1:0]           tile_ren;
    logic [MacroAW-1:0]           macro_waddr;
    logic [MacroAW-1:0]           macro_raddr;
    logic [  TileW-1:0]           wtile_sel;
    logic [  TileW-1:0]           rtile_sel;
    logic [   PadW-1:0]           wdata_pad;
    logic [   PadW-1:0]           wmask_pad;
    logic [ TilesD-1:0][PadW-1:0] tile_rdata;
    logic [   PadW-1:0]           mux_rdata;
    logic [  TileW-1:0]           rd_tile_q;
    logic                         rd_pend_q;
    logic [  Width-1:0]           hold_q;

    if (TilesD > 1) begin : gen_split
      assign macro_waddr = waddr_i[MacroAW-1:0];
      assign macro_raddr = raddr_i[MacroAW-1:0];
      assign wtile_sel   = waddr_i[AddrW-1:MacroAW];
      assign rtile_sel   = raddr_i[AddrW-1:MacroAW];
    end else begin : gen_single
      assign macro_waddr = MacroAW'(waddr_i);
      assign macro_raddr = MacroAW'(raddr_i);
      assign wtile_sel   = '0;
      assign rtile_sel   = '0;
    end

    // Bit write mask of the macros: every bit of a field takes the field's mask bit.
    logic [Width-1:0] bit_mask;

    always_comb begin
      for (int unsigned f = 0; f < MaskW; f++) begin
        bit_mask[f*FieldW+:FieldW] = {FieldW{wmask_i[f]}};
      end
    end

    assign wdata_pad = PadW'(wdata_i);
    assign wmask_pad = PadW'(bit_mask);

    always_comb begin
      for (int unsigned d = 0; d < TilesD; d++) begin
        tile_wen[d] = we_i && (wtile_sel == TileW'(d));
        tile_ren[d] = re_i && (rtile_sel == TileW'(d));
      end
    end

    // Read bookkeeping: registered with the read, selects the read data next cycle.
    // rd_pend_q needs no reset: it has no feedback (next value = this cycle's read enable), so
    // it is defined from the first clock edge during reset, where the requester's reset
    // control logic holds the read enable low. A reset would not define rdata_o either:
    // before the first read it comes from hold_q, an unreset payload register, exactly as
    // the flop view's read register is undefined before the first read (the contract).
    always_ff @(posedge clk_i) begin
      rd_pend_q <= re_i;
      if (re_i) begin
        rd_tile_q <= rtile_sel;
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

    // One macro instance per (depth tile, width tile); both ports on clk_i.
    `define ELM_RAM_1R1W_TILES(MACRO) \
    for (genvar gd = 0; gd < TilesD; gd++) begin : gen_d \
      for (genvar gw = 0; gw < TilesW; gw++) begin : gen_w \
        MACRO u_macro ( \
            .wclk     (clk_i), \
            .rclk     (clk_i), \
            .wen_in   (tile_wen[gd]), \
            .ren_in   (tile_ren[gd]), \
            .waddr_in (macro_waddr), \
            .raddr_in (macro_raddr), \
            .wdata_in (wdata_pad[gw*MacroW+:MacroW]), \
            .wmask_in (wmask_pad[gw*MacroW+:MacroW]), \
            .rdata_out(tile_rdata[gd][gw*MacroW+:MacroW]) \
        ); \
      end \
    end

    case (Shape)
      0: begin : gen_s128x64
        `ELM_RAM_1R1W_TILES(fakeregfile_128x64)
      end
      1: begin : gen_s32x46
        `ELM_RAM_1R1W_TILES(fakeregfile_32x46)
      end
      default:
      begin : gen_s64x64
        `ELM_RAM_1R1W_TILES(fakeregfile_64x64)
      end
    endcase
    `undef ELM_RAM_1R1W_TILES
  end
`endif

`ifndef SYNTHESIS
  // There is no reset port: the checks are not masked before reset.
  if ((1 << AddrW) != Depth) begin : gen_chk_addr
    a_waddr_range :
    assert property (@(posedge clk_i) we_i |-> waddr_i < AddrW'(Depth))
    else $error("elm_ram_1r1w: write address out of range");

    a_raddr_range :
    assert property (@(posedge clk_i) re_i |-> raddr_i < AddrW'(Depth))
    else $error("elm_ram_1r1w: read address out of range");
  end
`endif

endmodule
