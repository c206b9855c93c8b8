// tb_elm_lsu_dev: device-region target of the LSU unit testbench (the bus interface unit's
// device path and a device behind it). Accepts one single-beat request with random
// back-pressure, answers it after 1 to 12 cycles and records every access in order in log:
// operation, address, size, the written row and strobes, and the read row returned (byte i
// of the row is a function of its address and of the access count, so each read returns
// fresh data). The testbench compares the log with the device accesses of the program as it
// retires them: same accesses, same order, none extra (no speculative access).
module tb_elm_lsu_dev (
    // clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // request (valid/ready) and response
    input  logic                        req_valid_i,
    input  elm_pkg::elm_biu_req_t       req_i,
    output logic                        req_ready_o,
    output elm_pkg::elm_biu_rsp_t       rsp_o
);
  import elm_pkg::*;

  typedef struct {
    bit              write;
    longint unsigned addr;
    int unsigned     size_log2;
    logic [127:0]    wdata;
    logic [15:0]     wstrb;
    logic [127:0]    rdata;
  } access_t;

  access_t log[$];
  int unsigned n_acc;
  bit busy_q;
  int unsigned wait_q;
  access_t cur_q;

  initial n_acc = 0;

  function automatic byte unsigned dev_byte(longint unsigned a, int unsigned n);
    return byte'(a * 64'd13 + longint'(n) * 64'd101 + 64'h5a);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      rsp_o <= '0;
      busy_q <= 1'b0;
      wait_q <= 0;
    end else begin
      rsp_o <= '0;
      if (busy_q && (wait_q == 0)) begin
        rsp_o.valid <= 1'b1;
        rsp_o.tag   <= 4'd0;
        rsp_o.beat  <= 2'd0;
        rsp_o.last  <= 1'b1;
        rsp_o.data  <= cur_q.write ? 128'd0 : cur_q.rdata;
        rsp_o.err   <= BusOkay;
        log.push_back(cur_q);
        busy_q <= 1'b0;
      end else if (busy_q) begin
        wait_q <= wait_q - 1;
      end else if (req_valid_i && req_ready_o) begin
        automatic access_t a;
        a.write = req_i.op == BiuWrWord;
        a.addr = longint'(req_i.addr);
        a.size_log2 = int'(req_i.size);
        a.wdata = req_i.wdata[127:0];
        a.wstrb = req_i.wstrb;
        for (int b = 0; b < 16; b++) begin
          a.rdata[8*b+:8] = dev_byte((a.addr & ~64'hf) + longint'(b), n_acc);
        end
        n_acc++;
        cur_q <= a;
        busy_q <= 1'b1;
        wait_q <= $urandom_range(11);
      end
      req_ready_o <= !busy_q && !(req_valid_i && req_ready_o) && ($urandom_range(2) != 0);
    end
  end

`ifndef SYNTHESIS
  a_dev_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> (req_i.op == BiuRdWord) || (req_i.op == BiuWrWord))
  else $error("tb_elm_lsu_dev: a device request that is not a single-beat word access");
`endif
endmodule
