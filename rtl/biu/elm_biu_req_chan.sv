// elm_biu_req_chan: the request side of the BIU's AXI4 master: AR, AW and W channels.
// A granted request (gnt_valid_i, with its AXI ID) is turned into its address channel
// payload: line reads ARLEN 3, ARSIZE 4, WRAP at the critical row; line writes AWLEN 3,
// INCR from the line base; words one beat of the exact size (device, non-bufferable).
// A read enters the two-entry AR skid register, a write the AW skid register and, with its
// data, the write-data FIFO (WFifoDepth entries, in AW order).
// Latency: AR and AW leave one cycle after the grant; W beats leave from the FIFO head, line
// writes in four beats (row 0 first, WSTRB all ones), words in one.
// Handshakes: ar_ready_o, aw_ready_o and wf_ready_o say there is room (from flops: the grant
// may depend on them); the AXI channels follow valid/ready, and every output is a flop or
// state. pending_o: an address or a write beat is still to be sent.
// SVA: AXI master rules (valid held and payload stable until ready, burst, size, WLAST).
module elm_biu_req_chan
  import elm_pkg::*;
#(
    parameter int unsigned NumIds = 16,
    localparam int unsigned IdIdxW = (NumIds > 1) ? $clog2(NumIds) : 1
) (
    // Clock and reset
    input  logic              clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Granted request and its AXI ID
    input  logic              gnt_valid_i,
    input  logic              gnt_write_i,  // BiuWrLine or BiuWrWord
    input  elm_biu_req_t      gnt_req_i,
    input  logic [IdIdxW-1:0] gnt_id_i,
    // Room for one more request (flops)
    output logic              ar_ready_o,
    output logic              aw_ready_o,
    output logic              wf_ready_o,
    // AXI4 master: read address, write address and write data channels
    output logic              ar_valid_o,
    output elm_axi_ax_t       ar_o,
    input  logic              ar_ready_i,
    output logic              aw_valid_o,
    output elm_axi_ax_t       aw_o,
    input  logic              aw_ready_i,
    output logic              w_valid_o,
    output elm_axi_w_t        w_o,
    input  logic              w_ready_i,
    // Something still to send (quiet state of the BIU)
    output logic              pending_o
);

  localparam int unsigned WFifoDepth = 2;  // line writes buffered for the W channel
  localparam logic [7:0] LenLine = 8'd3;
  localparam logic [2:0] SizeRow = 3'd4;  // 16 bytes
  localparam logic [3:0] CacheWbAlloc = 4'b1111;  // write-back, read and write allocate
  localparam logic [3:0] CacheDevice = 4'b0000;  // device non-bufferable
  localparam logic [1:0] LastBeat = 2'd3;

  if (NumIds > (1 << AxiIdW)) begin : gen_chk_ids
    $fatal(1, "elm_biu_req_chan: NumIds exceeds the AXI ID width");
  end

  typedef struct packed {
    logic [LineBytes*8-1:0] data;
    logic [AxiStrbW-1:0]    strb;
    logic                   line;  // four beats from data, else one beat from data[127:0]
  } wbuf_t;

  elm_axi_ax_t ax_d;
  logic        ar_in_valid;
  logic        aw_in_valid;
  logic        wf_in_valid;
  wbuf_t       wf_in;
  logic        wf_out_valid;
  logic        wf_out_ready;
  wbuf_t       wf_out;
  logic [1:0]  w_beat_q;
  logic        w_last;
  logic [$clog2(WFifoDepth+1)-1:0] wf_count;

  // ---------------------------------------------------------------------------------------------
  // Address channel payload of the granted request
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ax_d      = '0;
    ax_d.id   = AxiIdW'(gnt_id_i);
    ax_d.prot = {gnt_req_i.instr, 1'b0, gnt_req_i.priv};
    ax_d.qos  = '0;
    ax_d.lock = 1'b0;
    case (gnt_req_i.op)
      BiuRdLine: begin
        ax_d.addr  = {gnt_req_i.addr[PaddrW-1:4], 4'b0};
        ax_d.len   = LenLine;
        ax_d.size  = SizeRow;
        ax_d.burst = AxiBurstWrap;
        ax_d.cache = CacheWbAlloc;
      end
      BiuWrLine: begin
        ax_d.addr  = {gnt_req_i.addr[PaddrW-1:LineOffW], {LineOffW{1'b0}}};
        ax_d.len   = LenLine;
        ax_d.size  = SizeRow;
        ax_d.burst = AxiBurstIncr;
        ax_d.cache = CacheWbAlloc;
      end
      default: begin
        ax_d.addr  = gnt_req_i.addr;
        ax_d.len   = 8'd0;
        ax_d.size  = gnt_req_i.size;
        ax_d.burst = AxiBurstIncr;
        ax_d.cache = CacheDevice;
      end
    endcase
  end

  assign ar_in_valid = gnt_valid_i && !gnt_write_i;
  assign aw_in_valid = gnt_valid_i && gnt_write_i;
  assign wf_in_valid = gnt_valid_i && gnt_write_i;
  assign wf_in.data  = gnt_req_i.wdata;
  assign wf_in.strb  = (gnt_req_i.op == BiuWrLine) ? '1 : gnt_req_i.wstrb;
  assign wf_in.line  = (gnt_req_i.op == BiuWrLine);

  // ---------------------------------------------------------------------------------------------
  // Skid registers and the write-data FIFO
  // ---------------------------------------------------------------------------------------------
  elm_spill_reg #(
      .T(elm_axi_ax_t)
  ) u_ar_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_in_valid),
      .in_ready_o (ar_ready_o),
      .in_data_i  (ax_d),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_o)
  );

  elm_spill_reg #(
      .T(elm_axi_ax_t)
  ) u_aw_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_in_valid),
      .in_ready_o (aw_ready_o),
      .in_data_i  (ax_d),
      .out_valid_o(aw_valid_o),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_o)
  );

  // Write data in AW order; the FIFO's in_ready is a flop (count compare).
  elm_fifo #(
      .T          (wbuf_t),
      .Depth      (WFifoDepth),
      .FallThrough(1'b0),
      .CheckIn    (1'b0)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wf_in_valid),
      .in_ready_o (wf_ready_o),
      .in_data_i  (wf_in),
      .out_valid_o(wf_out_valid),
      .out_ready_i(wf_out_ready),
      .out_data_o (wf_out),
      .count_o    (wf_count)
  );

  // W beat sequencer: the FIFO head leaves after its last beat
  assign w_last       = !wf_out.line || (w_beat_q == LastBeat);
  assign wf_out_ready = w_ready_i && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (wf_out_valid && w_ready_i) begin
      w_beat_q <= w_last ? 2'd0 : w_beat_q + 1'b1;
    end
  end

  assign w_valid_o = wf_out_valid;
  assign w_o.data  = wf_out.line ? wf_out.data[w_beat_q*AxiDataW+:AxiDataW]
                                 : wf_out.data[AxiDataW-1:0];
  assign w_o.strb  = wf_out.strb;
  assign w_o.last  = w_last;

  assign pending_o = ar_valid_o || aw_valid_o || wf_out_valid;

  // The FIFO count is not needed (in_ready is its room); the client's tag stays in the ID table.
  logic unused_fields;

  assign unused_fields = ^{wf_count, gnt_req_i.tag};

`ifndef SYNTHESIS
  a_ar_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=> ar_valid_o)
  else $error("elm_biu_req_chan: ARVALID dropped before ARREADY");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=> $stable(
      ar_o
  ))
  else $error("elm_biu_req_chan: AR payload changed before ARREADY");

  a_aw_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i |=> aw_valid_o)
  else $error("elm_biu_req_chan: AWVALID dropped before AWREADY");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i |=> $stable(
      aw_o
  ))
  else $error("elm_biu_req_chan: AW payload changed before AWREADY");

  a_w_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=> w_valid_o)
  else $error("elm_biu_req_chan: WVALID dropped before WREADY");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=> $stable(w_o))
  else $error("elm_biu_req_chan: W payload changed before WREADY");

  a_ar_wrap_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && (ar_o.burst == AxiBurstWrap) |->
      (ar_o.len == LenLine) && (ar_o.addr[3:0] == 4'd0))
  else $error("elm_biu_req_chan: WRAP burst with a bad length or an unaligned address");

  a_ar_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |-> ar_o.size <= SizeRow)
  else $error("elm_biu_req_chan: ARSIZE wider than the data bus");

  a_aw_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> aw_o.size <= SizeRow)
  else $error("elm_biu_req_chan: AWSIZE wider than the data bus");

  a_aw_incr_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && (aw_o.len != 8'd0) |->
      (aw_o.burst == AxiBurstIncr) && (aw_o.addr[LineOffW-1:0] == '0))
  else $error("elm_biu_req_chan: line write not line aligned (would cross a 4 KB boundary)");

  a_aw_burst_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> aw_o.burst != 2'b11)
  else $error("elm_biu_req_chan: reserved AWBURST");

  a_ar_burst_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |-> ar_o.burst != 2'b11)
  else $error("elm_biu_req_chan: reserved ARBURST");

  // A write beat is never the last of a line write before its fourth beat
  a_w_last_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && wf_out.line |-> w_o.last == (w_beat_q == LastBeat))
  else $error("elm_biu_req_chan: WLAST on the wrong beat");

  // A request is granted only when its channel has room
  a_ar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_in_valid |-> ar_ready_o)
  else $error("elm_biu_req_chan: read granted without room in the AR register");

  a_aw_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_in_valid |-> aw_ready_o && wf_ready_o)
  else $error("elm_biu_req_chan: write granted without room in the AW register or W FIFO");
`endif

endmodule
