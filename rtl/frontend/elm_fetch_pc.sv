// elm_fetch_pc: F0 next-PC select and I-cache request. Redirect priority: commit flush, then
// execute mispredict (its target, or the restart address behind a resume-buffer packet), both
// used in the cycle they arrive, then the registered F3 correction, then the F1 taken
// prediction (applied to the register: the request of the F1 cycle is the fall-through
// bubble), then the sequential packet. The request address is one AND-OR select of registers
// (flush pc, branch target, resume restart, F3 correction, prefetch, next-request register)
// whose selects come from few gates of the redirect valids, so that a redirect reaches the
// I-cache RAM addresses in the cycle it arrives; fetch stop and the room check only gate the
// request valid. The boot address is loaded into the register in the first cycle after reset
// (no request in that cycle). Handshake: ic_req_valid_o is raised when there is room for the
// packet and fetch is not stopped; once raised it is held with a stable address until
// ic_req_ready_i, unless a redirect flushes the I-cache in the same cycle (ic_flush_o). An F1
// redirect that meets an unaccepted request waits until that request is accepted (it is then
// discarded). The request of an ic_flush_o cycle is the first of the new path.
// Next fetch: the successor of an accepted request is the next-fetch predictor's target when it
// hits (nfp_used_o), so that a taken branch's target is requested in the next cycle.
// Prefetch: in a cycle without a sequential or redirect request (no room, or stopped) and
// without a held request, a resume-buffer prefetch (pf_i, pf_pc_i) is requested instead; it is
// held like any request until accepted (fire_pf_o) and does not move the next-request address.
module elm_fetch_pc
  import elm_pkg::*;
(
    // Clock and reset
    input  logic        clk_i,
    input  logic        rst_ni,
    input  elm_pc_t     boot_pc_i,        // first fetch after reset
    // Redirects, highest priority first
    input  logic        flush_i,
    input  elm_pc_t     flush_pc_i,
    input  logic        br_i,
    input  elm_pc_t     br_pc_i,          // the resolved target
    input  logic        rs_hit_i,         // ... resumed from the buffer: restart behind it
    input  elm_pc_t     rs_pc_i,
    input  logic        f3_i,
    input  elm_pc_t     f3_pc_i,
    input  logic        f1_i,
    input  elm_pc_t     f1_pc_i,
    // Next-fetch prediction of the request address (F0): the next request is its target
    input  logic        nfp_hit_i,
    input  elm_pc_t     nfp_pc_i,
    output logic        nfp_used_o,       // the accepted request's successor is nfp_pc_i
    // Flow control
    input  logic        room_i,           // room for one more packet (without this cycle's kill)
    input  logic        stop_i,           // no new request
    // Resume-buffer prefetch (an idle cycle's request)
    input  logic        pf_i,
    input  elm_pc_t     pf_pc_i,
    output logic        fire_pf_o,        // the accepted request is the prefetch
    // I-cache request
    output logic        ic_req_valid_o,
    output elm_pc_t     ic_req_addr_o,    // packet address ([3:0] zero)
    input  logic        ic_req_ready_i,
    output logic        ic_flush_o,
    // Accepted request, for F1
    output logic        fire_o,
    output elm_pc_t     fire_pc_o,        // fetch address with the first parcel in [3:1]
    output logic        fire_bubble_o,    // accepted in the cycle of an F1 redirect
    output logic        fire_drop_o       // the delayed fall-through of an F1 redirect
);

  elm_pc_t pc_q;          // address of the next request
  logic    boot_q;        // first cycle after reset: pc_q takes boot_pc_i, no request
  logic    pend_q;        // last request not accepted: hold it
  logic    pf_hold_q;     // ... and it is the prefetch
  logic    f1_pend_q;     // an F1 redirect waits for the held request
  elm_pc_t f1_pend_pc_q;

  logic    redirect_now;
  logic    room;          // with this cycle's flush or mispredict everything in flight is gone
  elm_pc_t cur_pc;
  logic    [PcW-1:4] req_pkt;  // packet address of the request
  logic    valid;
  logic    fire;
  logic    seq_valid;     // sequential, redirect or held normal request
  logic    pf_req;        // the request of this cycle is the prefetch
  logic    pf_sel;        // no normal request can be made: the address is the prefetch's

  assign redirect_now = flush_i || br_i || f3_i;
  assign room         = room_i || flush_i || br_i;

  // One-hot selects of the address sources, a few gates from the redirect valids
  logic s_flush;
  logic s_br;
  logic s_rs;
  logic s_f3;
  logic s_seq;
  logic s_pf;

  assign s_flush = flush_i;
  assign s_br    = !flush_i && br_i && !rs_hit_i;
  assign s_rs    = !flush_i && br_i && rs_hit_i;
  assign s_f3    = !flush_i && !br_i && f3_i;
  assign pf_sel  = pf_hold_q || (!pend_q && !room_i);
  assign s_seq   = !redirect_now && !pf_sel;
  assign s_pf    = !redirect_now && pf_sel;

  // AND-OR selects: cur_pc is the normal request's address (F1 and the next-request register),
  // the request address adds the prefetch.
  always_comb begin
    cur_pc = {PcW{s_flush}} & flush_pc_i;
    cur_pc |= {PcW{s_br}} & br_pc_i;
    cur_pc |= {PcW{s_rs}} & rs_pc_i;
    cur_pc |= {PcW{s_f3}} & f3_pc_i;
    cur_pc |= {PcW{!redirect_now}} & pc_q;
  end

  always_comb begin
    req_pkt = {(PcW - 4) {s_flush}} & flush_pc_i[PcW-1:4];
    req_pkt |= {(PcW - 4) {s_br}} & br_pc_i[PcW-1:4];
    req_pkt |= {(PcW - 4) {s_rs}} & rs_pc_i[PcW-1:4];
    req_pkt |= {(PcW - 4) {s_f3}} & f3_pc_i[PcW-1:4];
    req_pkt |= {(PcW - 4) {s_seq}} & pc_q[PcW-1:4];
    req_pkt |= {(PcW - 4) {s_pf}} & pf_pc_i[PcW-1:4];
  end

  assign pf_req    = !redirect_now && (pf_hold_q || (pf_i && !pend_q && !stop_i && !room));
  assign seq_valid = !pf_req && ((!redirect_now && pend_q) || (room && !stop_i && !boot_q));
  assign valid     = seq_valid || pf_req;
  assign fire      = valid && ic_req_ready_i;

  function automatic elm_pc_t next_packet(logic [PcW-1:4] pkt);
    return {pkt + (PcW - 4)'(1), 4'b0000};
  endfunction

  // Next request address and the waiting F1 redirect
  elm_pc_t pc_d;
  logic    f1_pend_d;
  elm_pc_t f1_pend_pc_d;

  // The successor of an accepted normal request: the next-fetch target on a hit, else the
  // sequential packet; an F1 redirect of the same cycle or a waiting one overrides it.
  elm_pc_t succ_pc;

  assign succ_pc = nfp_hit_i ? nfp_pc_i : next_packet(cur_pc[PcW-1:4]);

  always_comb begin
    pc_d         = (fire && !pf_req) ? succ_pc : cur_pc;
    f1_pend_d    = f1_pend_q;
    f1_pend_pc_d = f1_pend_pc_q;
    if (redirect_now) begin
      f1_pend_d = 1'b0;
    end else if (f1_i) begin
      if (fire || !valid) begin
        pc_d = f1_pc_i;
      end else begin
        f1_pend_d    = 1'b1;
        f1_pend_pc_d = f1_pc_i;
      end
    end else if (f1_pend_q && (fire || !valid)) begin
      pc_d      = f1_pend_pc_q;
      f1_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q    <= 1'b1;
      pend_q    <= 1'b0;
      pf_hold_q <= 1'b0;
      f1_pend_q <= 1'b0;
    end else begin
      boot_q    <= 1'b0;
      pend_q    <= valid && !ic_req_ready_i;
      pf_hold_q <= pf_req && !ic_req_ready_i;
      f1_pend_q <= f1_pend_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (boot_q && !redirect_now) begin
      pc_q <= boot_pc_i;
    end else begin
      pc_q <= pc_d;
    end
    if (f1_pend_d) begin
      f1_pend_pc_q <= f1_pend_pc_d;
    end
  end

  assign ic_req_valid_o = valid;
  assign ic_req_addr_o  = {req_pkt, 4'b0000};
  assign ic_flush_o     = redirect_now;
  assign fire_o         = fire;
  assign fire_pc_o      = pf_req ? pf_pc_i : cur_pc;
  assign fire_pf_o      = fire && pf_req;
  assign fire_bubble_o  = fire && !pf_req && !redirect_now && f1_i;
  assign fire_drop_o    = fire && !pf_req && !redirect_now && !f1_i && f1_pend_q;
  assign nfp_used_o     = fire && !pf_req && nfp_hit_i && (redirect_now || (!f1_i && !f1_pend_q));

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_req_valid_o && !ic_req_ready_i ##1 !ic_flush_o |-> ic_req_valid_o &&
      $stable(
      ic_req_addr_o
  ))
  else $error("elm_fetch_pc: request dropped or changed before it was accepted");

  a_pf_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_hold_q && !redirect_now |-> pf_i)
  else $error("elm_fetch_pc: held prefetch withdrawn");

  a_req_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_req_valid_o |-> ic_req_addr_o[PcW-1:4] == (pf_req ? pf_pc_i[PcW-1:4] : cur_pc[PcW-1:4]))
  else $error("elm_fetch_pc: request address is not the selected source");

  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      {s_flush, s_br, s_rs, s_f3, s_seq, s_pf}
  ))
  else $error("elm_fetch_pc: address selects not one-hot");

  a_one_f1_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_i |-> !f1_pend_q)
  else $error("elm_fetch_pc: F1 redirect while another one waits");
`endif

endmodule
