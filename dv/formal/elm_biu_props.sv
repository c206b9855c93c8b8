// elm_biu_props: AXI4 master rules of the bus interface unit, bound into elm_biu
// (elm_biu_props_bind.sv), checked on its AXI ports against a model of the open transactions.
// With FORMAL (SymbiYosys, elm_biu.sby) each property is an immediate assertion and the
// slave's rules are assumptions; otherwise (Verilator) both are concurrent assertions, so a
// simulation also checks the memory model.
// Rules of the slave (AMBA AXI protocol specification, transaction ordering and
// responses):
//   r_resp       an R beat only for an open read ID, RLAST on its last beat (ARLEN + 1);
//                a B only for an open write ID (its AW done)
//   r_b_after_w  (FORMAL only, stronger than the AXI rule) a B only when every W beat owed
//                by the AWs done so far was sent
// Properties:
//   p_hold       AR, AW and W: a valid stays high with a stable payload until its handshake
//   p_wbeats     each write burst (by WLAST) has AWLEN + 1 beats, matched in AW order
//   p_id         no AR or AW handshake with an ID that is still open (its last R beat or its
//                B not yet received: a timed-out ID stays open, quarantined, until then)
//   p_burst      no FIXED burst; a WRAP burst has 2, 4, 8 or 16 beats and an address aligned
//                to its size; an INCR burst stays within a 4 KiB page; size at most the bus
module elm_biu_props
  import elm_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input elm_axi_req_t axi_req_o,
    input elm_axi_rsp_t axi_rsp_i
);

  localparam int unsigned NumIdsMax = 1 << AxiIdW;
  localparam int unsigned BusSize = $clog2(AxiDataW / 8);
  localparam int unsigned PageW = 12;
  localparam int unsigned FifoDepth = 2;

  logic ar_hs, aw_hs, w_hs, r_hs, b_hs;
  assign ar_hs = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign aw_hs = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_hs  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign r_hs  = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign b_hs  = axi_rsp_i.b_valid && axi_req_o.b_ready;

  // open IDs and the R beats still owed per read ID
  logic [NumIdsMax-1:0]      rd_open_q;
  logic [NumIdsMax-1:0]      wr_open_q;
  logic [NumIdsMax-1:0][8:0] r_left_q;
  // W beats owed by the AWs done so far minus W beats sent (negative: W ahead of AW)
  logic signed [9:0]         w_owed_q;
  // burst lengths in AW order and by WLAST, compared pairwise
  logic [FifoDepth-1:0][8:0] aw_len_q;
  logic [1:0]                aw_cnt_q;
  logic [FifoDepth-1:0][8:0] wb_len_q;
  logic [1:0]                wb_cnt_q;
  logic [8:0]                w_beat_q;     // beats of the current W burst so far
  logic                      fifo_ovf_q;
  // the previous cycle's waiting valids and payloads
  logic                      ar_wait_q;
  logic                      aw_wait_q;
  logic                      w_wait_q;
  elm_axi_ax_t               ar_prev_q;
  elm_axi_ax_t               aw_prev_q;
  elm_axi_w_t                w_prev_q;

  // after this cycle's pushes and the pop of a matched pair
  logic [FifoDepth:0][8:0] aw_len_n;
  logic [FifoDepth:0][8:0] wb_len_n;
  logic [2:0]              aw_cnt_n;
  logic [2:0]              wb_cnt_n;
  logic                    pair_ok;

  always_comb begin
    aw_len_n = {9'd0, aw_len_q};
    wb_len_n = {9'd0, wb_len_q};
    aw_cnt_n = 3'(aw_cnt_q);
    wb_cnt_n = 3'(wb_cnt_q);
    if (aw_hs) begin
      aw_len_n[aw_cnt_n] = 9'(axi_req_o.aw.len) + 9'd1;
      aw_cnt_n = aw_cnt_n + 3'd1;
    end
    if (w_hs && axi_req_o.w.last) begin
      wb_len_n[wb_cnt_n] = w_beat_q + 9'd1;
      wb_cnt_n = wb_cnt_n + 3'd1;
    end
    pair_ok = 1'b1;
    if (aw_cnt_n != '0 && wb_cnt_n != '0) begin
      pair_ok = aw_len_n[0] == wb_len_n[0];
      aw_len_n = aw_len_n >> 9;
      wb_len_n = wb_len_n >> 9;
      aw_cnt_n = aw_cnt_n - 3'd1;
      wb_cnt_n = wb_cnt_n - 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q  <= '0;
      wr_open_q  <= '0;
      r_left_q   <= '0;
      w_owed_q   <= '0;
      aw_len_q   <= '0;
      aw_cnt_q   <= '0;
      wb_len_q   <= '0;
      wb_cnt_q   <= '0;
      w_beat_q   <= '0;
      fifo_ovf_q <= 1'b0;
      ar_wait_q  <= 1'b0;
      aw_wait_q  <= 1'b0;
      w_wait_q   <= 1'b0;
    end else begin
      if (r_hs) begin
        r_left_q[axi_rsp_i.r.id] <= r_left_q[axi_rsp_i.r.id] - 9'd1;
        if (axi_rsp_i.r.last) rd_open_q[axi_rsp_i.r.id] <= 1'b0;
      end
      if (b_hs) wr_open_q[axi_rsp_i.b.id] <= 1'b0;
      if (ar_hs) begin
        rd_open_q[axi_req_o.ar.id] <= 1'b1;
        r_left_q[axi_req_o.ar.id]  <= 9'(axi_req_o.ar.len) + 9'd1;
      end
      if (aw_hs) wr_open_q[axi_req_o.aw.id] <= 1'b1;
      w_owed_q <= w_owed_q + (aw_hs ? 10'(axi_req_o.aw.len) + 10'sd1 : 10'sd0) -
          (w_hs ? 10'sd1 : 10'sd0);
      if (w_hs) w_beat_q <= axi_req_o.w.last ? 9'd0 : w_beat_q + 9'd1;
      aw_len_q   <= aw_len_n[FifoDepth-1:0];
      aw_cnt_q   <= 2'(aw_cnt_n);
      wb_len_q   <= wb_len_n[FifoDepth-1:0];
      wb_cnt_q   <= 2'(wb_cnt_n);
      fifo_ovf_q <= fifo_ovf_q || (aw_cnt_n > 3'(FifoDepth)) || (wb_cnt_n > 3'(FifoDepth));
      ar_wait_q  <= axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
      aw_wait_q  <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
      w_wait_q   <= axi_req_o.w_valid && !axi_rsp_i.w_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_prev_q <= axi_req_o.ar;
    aw_prev_q <= axi_req_o.aw;
    w_prev_q  <= axi_req_o.w;
  end

  function automatic logic burst_ok(elm_axi_ax_t ax);
    logic ok;
    ok = (ax.burst != AxiBurstFixed) && (ax.burst != 2'b11) && (32'(ax.size) <= BusSize);
    if (ax.burst == AxiBurstWrap) begin
      ok = ok && (ax.len == 8'd1 || ax.len == 8'd3 || ax.len == 8'd7 || ax.len == 8'd15) &&
          ((ax.addr & ((AxiAddrW'(1) << ax.size) - AxiAddrW'(1))) == '0);
    end
    if (ax.burst == AxiBurstIncr) begin
      ok = ok && ((32'(ax.addr[PageW-1:0]) + ((32'(ax.len) + 1) << ax.size)) <= (1 << PageW));
    end
    return ok;
  endfunction

  logic r_resp, r_b_after_w;
  logic p_hold, p_wbeats, p_id, p_burst;

  assign r_resp =
      (!axi_rsp_i.r_valid || (rd_open_q[axi_rsp_i.r.id] &&
                              (axi_rsp_i.r.last == (r_left_q[axi_rsp_i.r.id] == 9'd1)))) &&
      (!axi_rsp_i.b_valid || wr_open_q[axi_rsp_i.b.id]);
  assign r_b_after_w = !axi_rsp_i.b_valid || (w_owed_q <= 10'sd0);

  assign p_hold = (!ar_wait_q || (axi_req_o.ar_valid && axi_req_o.ar == ar_prev_q)) &&
      (!aw_wait_q || (axi_req_o.aw_valid && axi_req_o.aw == aw_prev_q)) &&
      (!w_wait_q || (axi_req_o.w_valid && axi_req_o.w == w_prev_q));
  assign p_wbeats = pair_ok && !fifo_ovf_q;
  assign p_id = (!ar_hs || !(rd_open_q[axi_req_o.ar.id] || wr_open_q[axi_req_o.ar.id])) &&
      (!aw_hs || !(rd_open_q[axi_req_o.aw.id] || wr_open_q[axi_req_o.aw.id])) &&
      !(ar_hs && aw_hs && axi_req_o.ar.id == axi_req_o.aw.id);
  assign p_burst = (!axi_req_o.ar_valid || burst_ok(axi_req_o.ar)) &&
      (!axi_req_o.aw_valid || burst_ok(axi_req_o.aw));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (r_resp);
      assume (r_b_after_w);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_hold);
      assert (p_wbeats);
      assert (p_id);
      assert (p_burst);
    end
  end
`else
  r_resp_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_resp)
  else $error("elm_biu_props: R or B response for no open transaction of that ID");
  p_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_hold)
  else $error("elm_biu_props: AXI valid dropped or payload changed before ready");
  p_wbeats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_wbeats)
  else $error("elm_biu_props: W burst length differs from AWLEN + 1");
  p_id_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_id)
  else $error("elm_biu_props: AXI ID reused while open");
  p_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_burst)
  else $error("elm_biu_props: illegal burst type, length, size or alignment");
`endif

endmodule
