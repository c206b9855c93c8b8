// elm_rb_prefetch: target prefetch of the resume buffer. In F1 it picks the first conditional
// branch of the predicted packet that the BTB knows, that lies before the predicted-taken
// instruction and whose gshare counter is weakly not taken; with a free resume-buffer entry
// (and no taken-branch entry allocated in the same cycle) the entry is allocated as a target
// entry for the BTB target and the prefetch waits in a one-entry register. The fetch unit
// requests it in a cycle without another request (pf_valid_o, fire_pf_i); its packet is
// scanned in F3 and fills the entry like a fall-through bubble. In the cycle after the
// allocation the target is looked up in the capture slots (elm_rb_capture): on a hit the entry
// is filled from the slot (cap_fill_o) and nothing is requested; on a miss the target becomes
// the capture watch address (watch_o) and the prefetch waits as before.
// Latency: allocation in F1; capture fill one cycle later; else request in the first idle F0
// cycle after that. One prefetch waits and one is in flight at most. Everything pending is dropped
// with the requests in flight
// (kill_i, which comes with an I-cache flush that also releases the entry's fill wait).
module elm_rb_prefetch
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // F1 packet: predicted normally, first parcel, BTB ways, gshare directions, taken pick
    input  logic                              f1_predict_i,
    input  elm_parcel_idx_t                   f1_first_i,
    input  logic            [Cfg.BtbWays-1:0] btb_hit_i,
    input  elm_parcel_idx_t [Cfg.BtbWays-1:0] btb_offset_i,
    input  elm_cf_e         [Cfg.BtbWays-1:0] btb_cf_i,
    input  elm_pc_t         [Cfg.BtbWays-1:0] btb_target_i,
    input  logic            [ FetchParcels-1:0] ctr_taken_i,
    input  logic            [ FetchParcels-1:0] ctr_weak_nt_i,
    input  logic                              f1_taken_i,
    input  elm_parcel_idx_t                   f1_end_i,
    // Resume-buffer allocation
    input  logic                              rb_alloc_ok_i,
    input  logic            [   RbIdxW-1:0]   rb_alloc_idx_i,
    input  logic                              rb_alloc_taken_i,  // taken-branch entry now
    output logic                              nt_alloc_o,        // allocate as target entry
    output elm_parcel_idx_t                   nt_end_o,          // the branch's last parcel
    output elm_pc_t                           nt_target_o,
    // Prefetch request (F0) and its end (F3)
    output logic                              pf_valid_o,
    output elm_pc_t                           pf_pc_o,
    output logic            [   RbIdxW-1:0]   pf_idx_o,
    input  logic                              fire_pf_i,
    input  logic                              pf_done_i,         // its packet left F3
    output logic                              pf_inflight_o,
    // Capture lookup of pf_pc_o (the cycle after the allocation)
    input  logic                              cap_hit_i,
    output logic                              cap_fill_o,        // fill pf_idx_o from it
    output logic                              watch_o,           // capture pf_pc_o next
    // Requests in flight dropped
    input  logic                              kill_i
);

  localparam int unsigned Ways = Cfg.BtbWays;

  // Candidate: the lowest such branch over the ways
  logic            cand;
  elm_parcel_idx_t cand_end;
  elm_pc_t         cand_target;

  always_comb begin
    cand        = 1'b0;
    cand_end    = '0;
    cand_target = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (btb_hit_i[w] && (btb_cf_i[w] == CfBranch) && (btb_offset_i[w] >= f1_first_i) &&
          !ctr_taken_i[btb_offset_i[w]] && ctr_weak_nt_i[btb_offset_i[w]] &&
          (!f1_taken_i || (btb_offset_i[w] < f1_end_i)) &&
          (!cand || (btb_offset_i[w] < cand_end))) begin
        cand        = 1'b1;
        cand_end    = btb_offset_i[w];
        cand_target = btb_target_i[w];
      end
    end
  end

  logic    wait_q;      // a prefetch waits for an idle request cycle
  logic    inflight_q;  // a prefetch was requested and its packet has not left F3
  logic    fresh_q;     // allocated in the previous cycle: capture lookup now
  elm_pc_t pc_q;
  logic [RbIdxW-1:0] idx_q;

  assign nt_alloc_o  = f1_predict_i && cand && rb_alloc_ok_i && !rb_alloc_taken_i && !wait_q;
  assign cap_fill_o  = wait_q && fresh_q && cap_hit_i && !kill_i;
  assign watch_o     = wait_q && fresh_q && !cap_hit_i && !kill_i;
  assign nt_end_o    = cand_end;
  assign nt_target_o = cand_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= 1'b0;
      inflight_q <= 1'b0;
      fresh_q    <= 1'b0;
    end else if (kill_i) begin
      wait_q     <= 1'b0;
      inflight_q <= 1'b0;
      fresh_q    <= 1'b0;
    end else begin
      fresh_q <= nt_alloc_o;
      if (nt_alloc_o) begin
        wait_q <= 1'b1;
      end else if (fire_pf_i || cap_fill_o) begin
        wait_q <= 1'b0;
      end
      if (fire_pf_i) begin
        inflight_q <= 1'b1;
      end else if (pf_done_i) begin
        inflight_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (nt_alloc_o) begin
      pc_q  <= cand_target;
      idx_q <= rb_alloc_idx_i;
    end
  end

  assign pf_valid_o    = wait_q && !inflight_q && !fresh_q;
  assign pf_pc_o       = pc_q;
  assign pf_idx_o      = idx_q;
  assign pf_inflight_o = inflight_q;

`ifndef SYNTHESIS
  a_fire_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_pf_i |-> pf_valid_o)
  else $error("elm_rb_prefetch: prefetch request without a waiting prefetch");

  a_fresh_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_q |-> wait_q)
  else $error("elm_rb_prefetch: capture lookup without a waiting target entry");

  a_done_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_done_i && !kill_i |-> inflight_q)
  else $error("elm_rb_prefetch: prefetch packet without a prefetch in flight");
`endif

endmodule
