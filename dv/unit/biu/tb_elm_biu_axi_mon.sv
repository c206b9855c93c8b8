// tb_elm_biu_axi_mon: AXI4 master-side protocol monitor for the BIU unit testbench.
// Checks, from the AXI signals only: AR, AW and W valid held until ready with a stable
// payload; RREADY always high; no X on valid or ready; IDs below NumIds; AxSIZE at most 16
// bytes; no FIXED or reserved burst; WRAP only with length 3 and a 16-byte aligned address;
// INCR line bursts line aligned; every outstanding transaction (AR until its last R beat, AW
// until its B) holds an ID no other outstanding transaction holds; R and B only for
// outstanding IDs of the right direction; RLAST exactly on the last beat; W beats exactly as
// many as the AWs ask, WLAST on the last one. Counts ID allocations (reuse coverage).
// Latency: checks at each rising edge. Handshakes: observes only.
module tb_elm_biu_axi_mon #(
    parameter int unsigned NumIds = 16
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // AXI4 master port (observed)
    input  elm_pkg::elm_axi_req_t req_i,
    input  elm_pkg::elm_axi_rsp_t rsp_i,
    // Number of protocol errors found
    output int unsigned           err_cnt_o,
    // Allocations of each ID (AR or AW handshakes)
    output int unsigned           id_use_o   [elm_pkg::MaxAxiIds]
);
  import elm_pkg::*;

  localparam int unsigned NumIdSlots = 1 << AxiIdW;

  // Outstanding state per ID: 0 free, 1 read, 2 write
  int unsigned id_state   [NumIdSlots];
  int unsigned rd_beats   [NumIdSlots];  // R beats still expected
  int unsigned w_left_q   [$];  // W beats still expected per AW, in AW order
  int unsigned w_early;  // W beats seen before their AW
  int unsigned errs;

  logic        prev_ar_wait;
  logic        prev_aw_wait;
  logic        prev_w_wait;
  elm_axi_ax_t prev_ar;
  elm_axi_ax_t prev_aw;
  elm_axi_w_t  prev_w;

  assign err_cnt_o = errs;

  function automatic void fail(input string msg);
    $display("ERROR tb_elm_biu_axi_mon @%0t: %s", $time, msg);
    errs++;
  endfunction

  // Burst legality of an address request
  function automatic void check_ax(input elm_axi_ax_t ax, input string ch);
    if (int'(ax.id) >= int'(NumIds)) begin
      fail($sformatf("%s ID %0d not below %0d", ch, ax.id, NumIds));
    end
    if (ax.size > 3'd4) fail($sformatf("%s size %0d above 16 bytes", ch, ax.size));
    if (ax.burst == AxiBurstFixed || ax.burst == 2'b11) begin
      fail($sformatf("%s burst type %0d", ch, ax.burst));
    end
    if (ax.burst == AxiBurstWrap && (ax.len != 8'd3 || ax.addr[3:0] != 4'd0)) begin
      fail($sformatf("%s WRAP len %0d addr %h", ch, ax.len, ax.addr));
    end
    if (ax.burst == AxiBurstIncr && ax.len == 8'd3 && ax.addr[5:0] != 6'd0) begin
      fail($sformatf("%s INCR line burst not line aligned: %h", ch, ax.addr));
    end
    if (ax.len > 8'd3) fail($sformatf("%s len %0d", ch, ax.len));
    if (ax.lock != 1'b0 || ax.qos != 4'd0) fail($sformatf("%s lock/qos not zero", ch));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumIdSlots; i++) begin
        id_state[i] = 0;
        rd_beats[i] = 0;
      end
      w_left_q.delete();
      w_early = 0;
      prev_ar_wait <= 1'b0;
      prev_aw_wait <= 1'b0;
      prev_w_wait <= 1'b0;
    end else begin
      if ($isunknown(
              {req_i.ar_valid, req_i.aw_valid, req_i.w_valid, req_i.r_ready, req_i.b_ready}
          )) begin
        fail("X on an AXI valid or ready output");
      end
      if (req_i.r_ready !== 1'b1) fail("RREADY not high");
      // Valid held until ready, payload stable
      if (prev_ar_wait && (!req_i.ar_valid || req_i.ar != prev_ar)) begin
        fail("AR valid dropped or payload changed before ready");
      end
      if (prev_aw_wait && (!req_i.aw_valid || req_i.aw != prev_aw)) begin
        fail("AW valid dropped or payload changed before ready");
      end
      if (prev_w_wait && (!req_i.w_valid || req_i.w != prev_w)) begin
        fail("W valid dropped or payload changed before ready");
      end
      prev_ar_wait <= req_i.ar_valid && !rsp_i.ar_ready;
      prev_aw_wait <= req_i.aw_valid && !rsp_i.aw_ready;
      prev_w_wait <= req_i.w_valid && !rsp_i.w_ready;
      prev_ar <= req_i.ar;
      prev_aw <= req_i.aw;
      prev_w <= req_i.w;
      // Requests are checked before the responses of the same cycle: the BIU frees an ID only
      // after it has registered the last beat, so an AR or AW in the cycle of that beat with
      // the same ID was allocated while the ID was still outstanding.
      if (req_i.ar_valid && rsp_i.ar_ready) begin
        check_ax(req_i.ar, "AR");
        if (id_state[req_i.ar.id] != 0) begin
          fail($sformatf("AR reuses ID %0d while it is outstanding", req_i.ar.id));
        end
        id_state[req_i.ar.id] = 1;
        rd_beats[req_i.ar.id] = int'(req_i.ar.len) + 1;
        if (int'(req_i.ar.id) < int'(MaxAxiIds)) id_use_o[req_i.ar.id]++;
      end
      if (req_i.aw_valid && rsp_i.aw_ready) begin
        check_ax(req_i.aw, "AW");
        if (req_i.aw.burst == AxiBurstWrap) fail("AW with a WRAP burst");
        if (id_state[req_i.aw.id] != 0) begin
          fail($sformatf("AW reuses ID %0d while it is outstanding", req_i.aw.id));
        end
        id_state[req_i.aw.id] = 2;
        if (int'(req_i.aw.id) < int'(MaxAxiIds)) id_use_o[req_i.aw.id]++;
        w_left_q.push_back(int'(req_i.aw.len) + 1);
        // W beats that came before this AW belong to it (their WLAST is checked by the
        // testbench's beat matching)
        while (w_early != 0 && w_left_q.size() != 0) begin
          w_early--;
          w_left_q[0]--;
          if (w_left_q[0] == 0) void'(w_left_q.pop_front());
        end
      end
      if (rsp_i.r_valid && req_i.r_ready) begin
        if (id_state[rsp_i.r.id] != 1) begin
          fail($sformatf("R beat with ID %0d that has no outstanding read", rsp_i.r.id));
        end else begin
          rd_beats[rsp_i.r.id]--;
          if (rsp_i.r.last != (rd_beats[rsp_i.r.id] == 0)) begin
            fail($sformatf("RLAST %0b with %0d beats left", rsp_i.r.last, rd_beats[rsp_i.r.id]));
          end
          if (rd_beats[rsp_i.r.id] == 0) id_state[rsp_i.r.id] = 0;
        end
      end
      if (rsp_i.b_valid && req_i.b_ready) begin
        if (id_state[rsp_i.b.id] != 2) begin
          fail($sformatf("B with ID %0d that has no outstanding write", rsp_i.b.id));
        end else begin
          id_state[rsp_i.b.id] = 0;
        end
      end
      // W beats pair with AWs in AW order; a beat may precede its AW
      if (req_i.w_valid && rsp_i.w_ready) begin
        if (w_left_q.size() == 0) begin
          w_early++;
          if (w_early > 8) fail("more than 8 W beats ahead of their AW");
        end else begin
          w_left_q[0]--;
          if (req_i.w.last != (w_left_q[0] == 0)) begin
            fail($sformatf("WLAST %0b with %0d beats left", req_i.w.last, w_left_q[0]));
          end
          if (w_left_q[0] == 0) void'(w_left_q.pop_front());
        end
      end
    end
  end

  initial begin
    errs = 0;
    for (int i = 0; i < MaxAxiIds; i++) id_use_o[i] = 0;
  end

endmodule
