// Behavioral models of the ASAP7 fakeram and fakeregfile macros, with the pin names of the
// platform LEF/LIB views, for simulating and elaborating the ELM_ASAP7_MACROS view of
// elm_ram_1p and elm_ram_1r1w only (never part of the product file list).
// fakeram*: single port; at a clk edge with ce_in high, we_in high writes wd_in, and rd_out
// loads the word at addr_in before the write; with ce_in low rd_out becomes unknown, so a
// wrapper that relies on the macro holding its output is caught.
// fakeregfile*: wclk write port with a bit mask, rclk read port; rdata_out loads the word
// before a same-edge write (old data) and becomes unknown when ren_in is low.

`define ELM_STUB_FAKERAM(NAME, DEPTH, WIDTH) \
module NAME ( \
    input  logic                       clk, \
    input  logic                       ce_in, \
    input  logic                       we_in, \
    input  logic [$clog2(DEPTH)-1:0]   addr_in, \
    input  logic [WIDTH-1:0]           wd_in, \
    output logic [WIDTH-1:0]           rd_out \
); \
  logic [WIDTH-1:0] mem[DEPTH]; \
  always_ff @(posedge clk) begin \
    if (ce_in) begin \
      if (we_in) begin \
        mem[addr_in] <= wd_in; \
      end \
      rd_out <= mem[addr_in]; \
    end else begin \
      rd_out <= 'x; \
    end \
  end \
endmodule

`define ELM_STUB_FAKEREGFILE(NAME, DEPTH, WIDTH) \
module NAME ( \
    input  logic                       wclk, \
    input  logic                       rclk, \
    input  logic                       wen_in, \
    input  logic                       ren_in, \
    input  logic [$clog2(DEPTH)-1:0]   waddr_in, \
    input  logic [$clog2(DEPTH)-1:0]   raddr_in, \
    input  logic [WIDTH-1:0]           wdata_in, \
    input  logic [WIDTH-1:0]           wmask_in, \
    output logic [WIDTH-1:0]           rdata_out \
); \
  logic [WIDTH-1:0] mem[DEPTH]; \
  always_ff @(posedge wclk) begin \
    if (wen_in) begin \
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in); \
    end \
  end \
  always_ff @(posedge rclk) begin \
    if (ren_in) begin \
      rdata_out <= mem[raddr_in]; \
    end else begin \
      rdata_out <= 'x; \
    end \
  end \
endmodule

// The stub modules carry the platform macro names, not the file name.
/* verilator lint_off DECLFILENAME */
`ELM_STUB_FAKERAM(fakeram7_128x64, 128, 64)
`ELM_STUB_FAKERAM(fakeram7_2048x39, 2048, 39)
`ELM_STUB_FAKERAM(fakeram7_256x256, 256, 256)
`ELM_STUB_FAKERAM(fakeram7_256x32, 256, 32)
`ELM_STUB_FAKERAM(fakeram7_256x34, 256, 34)
`ELM_STUB_FAKERAM(fakeram7_64x21, 64, 21)
`ELM_STUB_FAKERAM(fakeram7_64x25, 64, 25)
`ELM_STUB_FAKERAM(fakeram7_64x256, 64, 256)
`ELM_STUB_FAKERAM(fakeram7_64x28, 64, 28)
`ELM_STUB_FAKERAM(fakeram_256x128, 256, 128)
`ELM_STUB_FAKERAM(fakeram_256x64, 256, 64)
`ELM_STUB_FAKERAM(fakeram_32x46, 32, 46)
`ELM_STUB_FAKERAM(fakeram_512x8, 512, 8)
`ELM_STUB_FAKERAM(fakeram_64x20, 64, 20)
`ELM_STUB_FAKERAM(fakeram_64x22, 64, 22)
`ELM_STUB_FAKEREGFILE(fakeregfile_128x64, 128, 64)
`ELM_STUB_FAKEREGFILE(fakeregfile_32x46, 32, 46)
`ELM_STUB_FAKEREGFILE(fakeregfile_64x64, 64, 64)
/* verilator lint_on DECLFILENAME */

`undef ELM_STUB_FAKERAM
`undef ELM_STUB_FAKEREGFILE
