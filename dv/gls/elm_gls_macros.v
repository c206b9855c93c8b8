// elm_gls_macros: simulation models of the ASAP7 fakeram and fakeregfile macros that the
// Management netlist instantiates (fakeram7_64x21, fakeram7_64x28, fakeregfile_32x46), for
// the gate-level checks of dv/gls. The platform's own models are not usable: its
// fakeram7_64x28 is an empty black box, and its fakeram7_64x21 and fakeregfile_32x46 OR the
// write data into the old word and ignore the write mask (fakeregfile_32x46 does not parse).
// Written from the macros' ports (LEF and Liberty pin names) and the contract of the RAM
// wrappers (elm_ram_1p, elm_ram_1r1w): one-port RAM: ce_in && we_in writes wd_in at the edge,
// ce_in && !we_in reads, rd_out is the read word after the edge; after a write or a cycle
// without ce_in rd_out is undefined (X). Two-port register file: wen_in writes the bits of
// wdata_in whose wmask_in bit is set; ren_in reads, rdata_out is the word before a write of
// the same edge; without ren_in rdata_out is X. An X on an enable or an address of an enabled
// port makes the whole array X. The array starts X (nothing relies on initial values).
// Latency: read data one clock after the read.

module elm_gls_ram1p #(
    parameter integer Bits = 21,
    parameter integer Depth = 64,
    parameter integer AddrW = 6
) (
    output reg  [ Bits-1:0] rd_out,
    input  wire [AddrW-1:0] addr_in,
    input  wire             we_in,
    input  wire [ Bits-1:0] wd_in,
    input  wire             clk,
    input  wire             ce_in
);
  reg [Bits-1:0] mem[0:Depth-1];
  integer j;

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && ((^we_in === 1'bx) || (^addr_in === 1'bx)))) begin
      for (j = 0; j < Depth; j = j + 1) mem[j] <= {Bits{1'bx}};
      rd_out <= {Bits{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {Bits{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {Bits{1'bx}};
    end
  end
endmodule

module elm_gls_rf1r1w #(
    parameter integer Bits = 46,
    parameter integer Depth = 32,
    parameter integer AddrW = 5
) (
    output reg  [ Bits-1:0] rdata_out,
    input  wire [AddrW-1:0] raddr_in,
    input  wire             ren_in,
    input  wire [ Bits-1:0] wdata_in,
    input  wire [AddrW-1:0] waddr_in,
    input  wire             wen_in,
    input  wire [ Bits-1:0] wmask_in,
    input  wire             rclk,
    input  wire             wclk
);
  reg [Bits-1:0] mem[0:Depth-1];
  integer j;

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && (^waddr_in === 1'bx))) begin
      for (j = 0; j < Depth; j = j + 1) mem[j] <= {Bits{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in && (^raddr_in === 1'bx))) rdata_out <= {Bits{1'bx}};
    else if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= {Bits{1'bx}};
  end
endmodule

module fakeram7_64x21 (
    output wire [20:0] rd_out,
    input  wire [ 5:0] addr_in,
    input  wire        we_in,
    input  wire [20:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
  elm_gls_ram1p #(.Bits(21), .Depth(64), .AddrW(6)) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_64x28 (
    output wire [27:0] rd_out,
    input  wire [ 5:0] addr_in,
    input  wire        we_in,
    input  wire [27:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
  elm_gls_ram1p #(.Bits(28), .Depth(64), .AddrW(6)) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeregfile_32x46 (
    output wire [45:0] rdata_out,
    input  wire [ 4:0] raddr_in,
    input  wire        ren_in,
    input  wire [45:0] wdata_in,
    input  wire [ 4:0] waddr_in,
    input  wire        wen_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);
  elm_gls_rf1r1w #(.Bits(46), .Depth(32), .AddrW(5)) u_rf (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .ren_in   (ren_in),
      .wdata_in (wdata_in),
      .waddr_in (waddr_in),
      .wen_in   (wen_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .wclk     (wclk)
  );
endmodule
