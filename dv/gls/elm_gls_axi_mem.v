// elm_gls_axi_mem: AXI4 slave memory of the gate-level program test (plain Verilog for
// Icarus). Main memory: MemRows 128-bit rows from 0x8000_0000, loaded with $readmemh from
// +gls_image=FILE (one row per line, row 0 at 0x8000_0000). Device region 0x6000_0000 to
// 0x6000_0FFF: reads return 0; each write beat is printed as "GLS store <address of its
// 16-byte row> <data> <strobes>" (the signature the test compares with Spike's stores); a
// write of the 64-bit word at 0x6000_0000 (tohost) raises tohost_valid_o with the word for
// one cycle. Other addresses answer DECERR (reads: data 0).
// Handshakes: one transaction at a time, reads first; AR or AW taken with a one-cycle ready,
// then the R beats back to back (r_valid held until r_ready) or the W beats (w_ready high)
// and the B response (held until b_ready). Bursts INCR and WRAP of 16-byte beats, len 0..3.
// Latency: first R beat two cycles after the AR handshake, B two cycles after the last W;
// one idle cycle between transactions.
module elm_gls_axi_mem #(
    parameter integer MemRows = 16384,
    parameter integer IdW = 4,
    parameter integer AddrW = 56
) (
    input  wire             clk_i,
    input  wire             rst_ni,
    // AW, W, B
    input  wire             aw_valid_i,
    output reg              aw_ready_o,
    input  wire [  IdW-1:0] aw_id_i,
    input  wire [AddrW-1:0] aw_addr_i,
    input  wire [      7:0] aw_len_i,
    input  wire [      1:0] aw_burst_i,
    input  wire             w_valid_i,
    output reg              w_ready_o,
    input  wire [    127:0] w_data_i,
    input  wire [     15:0] w_strb_i,
    input  wire             w_last_i,
    output reg              b_valid_o,
    input  wire             b_ready_i,
    output reg  [  IdW-1:0] b_id_o,
    output reg  [      1:0] b_resp_o,
    // AR, R
    input  wire             ar_valid_i,
    output reg              ar_ready_o,
    input  wire [  IdW-1:0] ar_id_i,
    input  wire [AddrW-1:0] ar_addr_i,
    input  wire [      7:0] ar_len_i,
    input  wire [      1:0] ar_burst_i,
    output reg              r_valid_o,
    input  wire             r_ready_i,
    output reg  [  IdW-1:0] r_id_o,
    output reg  [    127:0] r_data_o,
    output reg  [      1:0] r_resp_o,
    output reg              r_last_o,
    // tohost write
    output reg              tohost_valid_o,
    output reg  [     63:0] tohost_data_o
);
  localparam [AddrW-1:0] MemBase = 56'h00_0000_8000_0000;
  localparam [AddrW-1:0] DevBase = 56'h00_0000_6000_0000;
  localparam integer StIdle = 0, StAr = 1, StR = 2, StAw = 3, StW = 4, StB = 5, StGap = 6;

  reg [127:0] mem[0:MemRows-1];
  reg [2:0] state;
  reg [AddrW-1:0] addr;
  reg [7:0] len;
  reg [7:0] beat;
  reg [1:0] burst;
  reg [1:0] resp;
  reg [IdW-1:0] id;
  reg [1023:0] image;
  integer k;

  initial begin
    if ($value$plusargs("gls_image=%s", image)) $readmemh(image, mem);
    else $display("ERROR elm_gls_axi_mem: no +gls_image=FILE");
  end

  function is_mem(input [AddrW-1:0] a);
    is_mem = (a >= MemBase) && (a < MemBase + 16 * MemRows);
  endfunction
  function is_dev(input [AddrW-1:0] a);
    is_dev = (a >= DevBase) && (a < DevBase + 56'h1000);
  endfunction
  function [AddrW-1:0] row_index(input [AddrW-1:0] a);
    row_index = (a - MemBase) >> 4;
  endfunction
  // address of beat n of the burst (INCR or WRAP of 16-byte beats)
  function [AddrW-1:0] beat_addr(input [AddrW-1:0] a, input [7:0] n, input [7:0] l,
                                 input [1:0] b);
    reg [AddrW-1:0] size;
    reg [AddrW-1:0] base;
    begin
      size = 16 * ({48'd0, l} + 1);
      if (b == 2'b10) begin
        base = a - (a % size);
        beat_addr = base + ((a - base + 16 * n) % size);
      end else begin
        beat_addr = a + 16 * n;
      end
    end
  endfunction

  function [127:0] rd_data(input [AddrW-1:0] a);
    rd_data = is_mem(a) ? mem[row_index(a)] : 128'd0;
  endfunction
  function [1:0] rd_resp(input [AddrW-1:0] a);
    rd_resp = (is_mem(a) || is_dev(a)) ? 2'b00 : 2'b11;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= StIdle;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      b_valid_o <= 1'b0;
      ar_ready_o <= 1'b0;
      r_valid_o <= 1'b0;
      r_last_o <= 1'b0;
      tohost_valid_o <= 1'b0;
      tohost_data_o <= 64'd0;
      b_id_o <= 0;
      b_resp_o <= 2'b00;
      r_id_o <= 0;
      r_data_o <= 128'd0;
      r_resp_o <= 2'b00;
      beat <= 8'd0;
    end else begin
      aw_ready_o <= 1'b0;
      ar_ready_o <= 1'b0;
      tohost_valid_o <= 1'b0;
      case (state)
        StIdle: begin
          if (ar_valid_i === 1'b1) begin
            ar_ready_o <= 1'b1;
            id <= ar_id_i;
            addr <= ar_addr_i;
            len <= ar_len_i;
            burst <= ar_burst_i;
            beat <= 8'd0;
            state <= StAr;
          end else if (aw_valid_i === 1'b1) begin
            aw_ready_o <= 1'b1;
            id <= aw_id_i;
            addr <= aw_addr_i;
            len <= aw_len_i;
            burst <= aw_burst_i;
            beat <= 8'd0;
            resp <= 2'b00;
            state <= StAw;
          end
        end
        StAr: begin
          r_valid_o <= 1'b1;
          r_id_o <= id;
          r_last_o <= (len == 8'd0);
          r_data_o <= rd_data(beat_addr(addr, 8'd0, len, burst));
          r_resp_o <= rd_resp(beat_addr(addr, 8'd0, len, burst));
          state <= StR;
        end
        StR: begin
          if (r_ready_i === 1'b1) begin
            if (r_last_o) begin
              r_valid_o <= 1'b0;
              state <= StGap;
            end else begin
              beat <= beat + 8'd1;
              r_last_o <= (beat + 8'd1 == len);
              r_data_o <= rd_data(beat_addr(addr, beat + 8'd1, len, burst));
              r_resp_o <= rd_resp(beat_addr(addr, beat + 8'd1, len, burst));
            end
          end
        end
        StAw: begin
          w_ready_o <= 1'b1;
          state <= StW;
        end
        StW: begin
          if (w_valid_i === 1'b1 && w_ready_o) begin
            if (is_mem(beat_addr(addr, beat, len, burst))) begin
              for (k = 0; k < 16; k = k + 1) begin
                if (w_strb_i[k]) begin
                  mem[row_index(beat_addr(addr, beat, len, burst))][8*k+:8] <= w_data_i[8*k+:8];
                end
              end
            end else if (is_dev(beat_addr(addr, beat, len, burst))) begin
              $display("GLS store %h %h %h", beat_addr(addr, beat, len, burst) & ~56'hf,
                       w_data_i, w_strb_i);
              if ((beat_addr(addr, beat, len, burst) & ~56'hf) == DevBase &&
                  w_strb_i[7:0] != 8'h00) begin
                tohost_valid_o <= 1'b1;
                tohost_data_o <= w_data_i[63:0];
              end
            end else begin
              resp <= 2'b11;
            end
            beat <= beat + 8'd1;
            if (w_last_i === 1'b1) begin
              w_ready_o <= 1'b0;
              state <= StB;
            end
          end
        end
        StB: begin
          if (!b_valid_o) begin
            b_valid_o <= 1'b1;
            b_id_o <= id;
            b_resp_o <= resp;
          end else if (b_ready_i === 1'b1) begin
            b_valid_o <= 1'b0;
            state <= StGap;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end
endmodule
