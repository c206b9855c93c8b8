// elm_fe_inflight: bookkeeping of the fetch requests in flight. The F1 packet's entry (address,
// kind, history field, F1 prediction, resume-buffer entry) is pushed into a FIFO of one entry
// per fetch-queue slot and popped by its I-cache response (in order); a count of the accepted
// requests not yet through F3 gives the front end its fetch-queue room check.
// Latency: an entry pushed in F1 is at the FIFO output in F2 (the earliest response cycle).
// Handshakes: the FIFO never fills (the front end requests only with room for every packet in
// flight); kill_i drops every entry and request in flight, except the request of its cycle.
module elm_fe_inflight
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned FqCntW = $clog2(Cfg.FetchQueueEntries + 1)
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    kill_i,        // F1 to F3 and the requests are dropped
    // F0 request accepted; F1 packet and its prediction
    input  logic                    fire_i,
    input  logic                    f1_valid_i,
    input  elm_pc_t                 f1_pc_i,
    input  elm_fe_kind_e            f1_kind_i,
    input  logic [GhistW-1:0]       f1_hist_i,     // history field
    input  logic [FetchParcels-1:0] f1_ctr_taken_i,
    input  logic [FetchParcels-1:0] f1_br_mask_i,  // BTB conditional branches
    input  logic                    f1_taken_i,    // predicted taken (F1 redirect)
    input  elm_parcel_idx_t         f1_end_i,
    input  elm_pc_t                 f1_target_i,
    input  logic [RbIdxW-1:0]       f1_rb_idx_i,   // entry of a bubble or target packet
    input  logic                    rb_alloc_i,    // entry of the F1 taken branch
    input  logic                    nt_alloc_i,    // ... of a weakly not-taken branch
    input  logic [RbIdxW-1:0]       rb_alloc_idx_i,
    input  elm_parcel_idx_t         nt_end_i,
    // I-cache response (F2)
    input  logic                    rsp_valid_i,
    input  elm_pc_t                 rsp_vaddr_i,
    input  logic                    ic_flush_i,    // responses of this cycle are dropped
    output logic                    rsp_take_o,    // the response is taken
    output elm_fe_meta_t            f2_meta_o,     // ... with its packet's entry
    // F3 and the room count
    input  logic                    f3_go_i,       // a packet left F3
    output logic [FqCntW-1:0]       inflight_o     // accepted requests not yet through F3
);

  localparam int unsigned FqEntries = Cfg.FetchQueueEntries;

  elm_fe_meta_t      f1_meta;
  logic              f2_meta_valid;
  logic              inflight_ready;
  logic [FqCntW-1:0] inflight_count;
  logic [FqCntW-1:0] inflight_q;

  always_comb begin
    f1_meta             = '0;
    f1_meta.pc          = f1_pc_i;
    f1_meta.kind        = f1_kind_i;
    f1_meta.ghist       = f1_hist_i;
    f1_meta.ctr_taken   = f1_ctr_taken_i;
    f1_meta.btb_br      = f1_br_mask_i;
    f1_meta.pred_taken  = f1_taken_i;
    f1_meta.pred_end    = f1_end_i;
    f1_meta.pred_target = f1_target_i;
    f1_meta.rb_nt_end   = nt_end_i;
    if ((f1_kind_i == KindBubble) || (f1_kind_i == KindTarget)) begin
      f1_meta.rb_valid = 1'b1;
      f1_meta.rb_idx   = f1_rb_idx_i;
    end else begin
      f1_meta.rb_valid = rb_alloc_i || nt_alloc_i;
      f1_meta.rb_nt    = nt_alloc_i;
      f1_meta.rb_idx   = rb_alloc_idx_i;
    end
  end

  assign rsp_take_o = rsp_valid_i && !ic_flush_i;

  // The bookkeeping FIFO never fills: it has one entry per packet of fetch-queue room.
  elm_fifo #(
      .T          (elm_fe_meta_t),
      .Depth      (FqEntries),
      .FallThrough(1'b0)
  ) u_inflight_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i),
      .in_valid_i (f1_valid_i && !kill_i),
      .in_ready_o (inflight_ready),
      .in_data_i  (f1_meta),
      .out_valid_o(f2_meta_valid),
      .out_ready_i(rsp_take_o),
      .out_data_o (f2_meta_o),
      .count_o    (inflight_count)
  );

  // In-flight count: +1 per accepted request, -1 per packet through F3 (any kind)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (kill_i) begin
      inflight_q <= FqCntW'(fire_i);
    end else begin
      inflight_q <= inflight_q + FqCntW'(fire_i) - FqCntW'(f3_go_i);
    end
  end

  assign inflight_o = inflight_q;

  // The FIFO status is implied by the room check; the response address is only checked.
  logic unused_bits;

  assign unused_bits = inflight_ready ^ ^inflight_count ^ ^rsp_vaddr_i;

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_take_o |-> f2_meta_valid)
  else $error("elm_fe_inflight: I-cache response without an outstanding request");

  a_rsp_vaddr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_take_o |-> rsp_vaddr_i[PcW-1:4] == f2_meta_o.pc[PcW-1:4])
  else $error("elm_fe_inflight: I-cache response out of request order");

  a_inflight_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight_q) <= FqEntries)
  else $error("elm_fe_inflight: more requests in flight than bookkeeping entries");

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (f1_valid_i && !kill_i) |-> inflight_ready)
  else $error("elm_fe_inflight: bookkeeping FIFO full");
`endif

endmodule
