// elm_fe_f3: F3 stage of the front end. The F2 -> F3 register takes the I-cache response with
// the bookkeeping entry of its packet and the directions F3 checks; F3 scans the packet
// (elm_predecode_f3: boundaries, RVC expansion, branches, direct-target check, the redirect
// of an F3 correction), forms its fetch-queue packet and the history after it, and, for a
// predicted-taken conditional branch before the last parcel, scans the fall-through tail of
// the packet for the branch's resume-buffer entry. It also gives the resume-buffer fill and
// the capture data of the packet.
// Latency: one cycle from the response (F2) to the scan (F3); the scan is combinational in
// F3. Handshakes: none; the response is taken whole (rsp_take_i), kill_i drops the F3 packet.
module elm_fe_f3
  import elm_pkg::*;
  import elm_fe_pkg::*;
(
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // F2: the I-cache response and its packet's bookkeeping entry
    input  logic                    rsp_take_i,       // response taken this cycle
    input  elm_ic_rsp_t             rsp_i,
    input  elm_fe_meta_t            meta_i,
    input  logic [FetchParcels-1:0] ctr_taken_i,      // directions checked in F3
    // Front-end state of this cycle
    input  logic                    kill_i,           // the F3 packet is dropped
    input  logic                    halt_i,           // a faulting packet was queued
    input  logic                    straddle_i,       // a 32-bit instruction straddles in
    input  logic [ParcelW-1:0]      last_parcel_i,    // ... its first parcel
    input  elm_pc_t                 ras_top_i,        // return-stack top
    input  logic [RasPtrW-1:0]      ras_ptr_i,
    input  elm_pc_t                 ind_target_i,     // last resolved indirect target
    // F3 packet
    output logic                    go_o,             // processed this cycle (any kind)
    output logic                    predict_o,        // ... as a normally predicted packet
    output logic                    bubble_o,         // a bubble or target packet
    output logic                    pf_done_o,        // the prefetched packet left F3
    output elm_fe_meta_t            meta_o,           // its bookkeeping entry
    output logic                    fault_o,          // its fetch fault
    output elm_f3_scan_t            scan_o,
    output elm_fe_packet_t          pkt_o,            // fetch-queue packet
    output logic                    rb_pass_o,        // its resume-buffer entry is kept
    output logic [GhistW-1:0]       ghist_fix_o,      // history after it (F3 correction)
    // Resume buffer and capture
    output logic                    tail_o,           // fills its entry with its tail
    output elm_rb_data_t            rb_fill_data_o,   // entry of a bubble, target or tail
    output elm_rb_data_t            cap_data_o        // capture of the packet
);

  localparam elm_parcel_idx_t LastParcel = elm_parcel_idx_t'(FetchParcels - 1);

  // ---------------------------------------------------------------------------------------------
  // F2 -> F3 register
  // ---------------------------------------------------------------------------------------------
  logic         f3_valid_q;
  elm_ic_rsp_t  f3_rsp_q;
  elm_fe_meta_t f3_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
    end else begin
      f3_valid_q <= rsp_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take_i) begin
      f3_rsp_q            <= rsp_i;
      f3_meta_q           <= meta_i;
      f3_meta_q.ctr_taken <= ctr_taken_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // F3: scan, fetch-queue packet, history after the packet
  // ---------------------------------------------------------------------------------------------
  logic         f3_go;
  logic         f3_predict;
  logic         f3_bubble;
  logic         pf_done;
  elm_f3_scan_t scan;

  assign f3_go      = f3_valid_q && !kill_i;
  assign pf_done    = f3_go && (f3_meta_q.kind == KindTarget);
  assign f3_bubble  = (f3_meta_q.kind == KindBubble) || (f3_meta_q.kind == KindTarget);
  assign f3_predict = f3_go && (f3_meta_q.kind == KindPredict) && !halt_i;

  elm_predecode_f3 u_predecode_f3 (
      .bubble_i     (f3_bubble),
      .pc_i         ((f3_meta_q.kind == KindBubble) ? {f3_meta_q.pc[PcW-1:4], 4'b0000} :
                     f3_meta_q.pc),
      .parcel_i     (f3_rsp_q.data),
      .pdc_i        (f3_rsp_q.pdc),
      .fault_i      (f3_rsp_q.fault),
      .cause_i      (f3_rsp_q.cause),
      .straddle_i   (straddle_i && !f3_bubble),
      .last_parcel_i(last_parcel_i),
      .pred_taken_i (f3_meta_q.pred_taken),
      .pred_end_i   (f3_meta_q.pred_end),
      .pred_target_i(f3_meta_q.pred_target),
      .ctr_taken_i  (f3_meta_q.ctr_taken),
      .btb_br_i     (f3_meta_q.btb_br),
      .ras_top_i    (ras_top_i),
      .ind_target_i (ind_target_i),
      .scan_o       (scan)
  );

  elm_fe_packet_t f3_pkt;
  logic           f3_rb_keep;  // the taken branch keeps its resume-buffer entry
  logic           f3_nt_keep;  // ... the not-taken branch (it is where F1 saw it)

  assign f3_rb_keep = f3_meta_q.rb_valid && !f3_meta_q.rb_nt && !scan.redirect;
  assign f3_nt_keep = f3_meta_q.rb_valid && f3_meta_q.rb_nt && !scan.redirect &&
      scan.br_found[f3_meta_q.rb_nt_end];

  always_comb begin
    f3_pkt                  = scan.pkt;
    f3_pkt.rb_valid         = f3_rb_keep;
    f3_pkt.rb_nt_valid      = f3_nt_keep;
    f3_pkt.rb_nt_end        = f3_meta_q.rb_nt_end;
    f3_pkt.rb_idx           = f3_meta_q.rb_idx;
    f3_pkt.fe_state.ghist   = f3_meta_q.ghist;
    f3_pkt.fe_state.ras_ptr = ras_ptr_i;
    f3_pkt.fe_state.ras_top = ras_top_i;
  end

  // History after the F3 packet (taken on an F3 correction)
  logic [GhistW-1:0] f3_ghist_fix;

  assign f3_ghist_fix = (f3_meta_q.ghist << scan.n_br) | GhistW'(scan.taken_is_br);

  // Fall-through of a predicted-taken conditional branch before the last parcel: the rest of
  // its own packet, from the parcel after the branch, scanned with the packet's gshare
  // directions (a conditional branch in it may be predicted taken) and no F1 prediction.
  elm_f3_scan_t    tail_scan;
  elm_parcel_idx_t tail_first;
  logic            f3_tail;  // the F3 packet fills its taken branch's entry with its tail

  assign tail_first = f3_meta_q.pred_end + elm_parcel_idx_t'(1);
  assign f3_tail    = f3_go && (f3_meta_q.kind == KindPredict) && f3_meta_q.rb_valid &&
      !f3_meta_q.rb_nt && (f3_meta_q.pred_end != LastParcel);

  elm_predecode_f3 u_predecode_tail (
      .bubble_i     (1'b0),
      .pc_i         ({f3_meta_q.pc[PcW-1:4], tail_first, 1'b0}),
      .parcel_i     (f3_rsp_q.data),
      .pdc_i        (f3_rsp_q.pdc),
      .fault_i      (f3_rsp_q.fault),
      .cause_i      (f3_rsp_q.cause),
      .straddle_i   (1'b0),
      .last_parcel_i(last_parcel_i),
      .pred_taken_i (1'b0),
      .pred_end_i   ('0),
      .pred_target_i('0),
      .ctr_taken_i  (f3_meta_q.ctr_taken),
      .btb_br_i     (f3_meta_q.btb_br & ~elm_fe_below(tail_first)),
      .ras_top_i    (ras_top_i),
      .ind_target_i (ind_target_i),
      .scan_o       (tail_scan)
  );

  // Resume-buffer content: a bubble or target packet, or the tail of the F3 packet. The RVC
  // expansion is the same for both scans of one packet: the main scan's is taken.
  elm_f3_scan_t rb_src;
  elm_rb_data_t rb_fill_data;

  assign rb_src = f3_tail ? tail_scan : scan;

  always_comb begin
    rb_fill_data               = '0;
    rb_fill_data.pkt           = rb_src.pkt;
    rb_fill_data.pkt.exp       = scan.pkt.exp;
    rb_fill_data.taken_is_ret  = rb_src.taken_is_ret;
    rb_fill_data.next_pc       = rb_src.next_pc;
    rb_fill_data.n_br          = rb_src.n_br;
    rb_fill_data.taken_is_br   = rb_src.taken_is_br;
    rb_fill_data.ras_op        = rb_src.ras_op;
    rb_fill_data.ras_push_addr = rb_src.ras_push_addr;
    rb_fill_data.straddle      = rb_src.straddle;
    rb_fill_data.last_parcel   = rb_src.last_parcel;
  end

  // Capture of target packets from the fetch stream: the main scan of a normally predicted
  // packet that starts at its fetch address (no straddle in) and has no fetch fault.
  elm_rb_data_t cap_f3_data;

  always_comb begin
    cap_f3_data               = '0;
    cap_f3_data.pkt           = scan.pkt;
    cap_f3_data.taken_is_ret  = scan.taken_is_ret;
    cap_f3_data.next_pc       = scan.next_pc;
    cap_f3_data.n_br          = scan.n_br;
    cap_f3_data.taken_is_br   = scan.taken_is_br;
    cap_f3_data.ras_op        = scan.ras_op;
    cap_f3_data.ras_push_addr = scan.ras_push_addr;
    cap_f3_data.straddle      = scan.straddle;
    cap_f3_data.last_parcel   = scan.last_parcel;
  end

  assign go_o           = f3_go;
  assign predict_o      = f3_predict;
  assign bubble_o       = f3_bubble;
  assign pf_done_o      = pf_done;
  assign meta_o         = f3_meta_q;
  assign fault_o        = f3_rsp_q.fault;
  assign scan_o         = scan;
  assign pkt_o          = f3_pkt;
  assign rb_pass_o      = f3_rb_keep || f3_nt_keep;
  assign ghist_fix_o    = f3_ghist_fix;
  assign tail_o         = f3_tail;
  assign rb_fill_data_o = rb_fill_data;
  assign cap_data_o     = cap_f3_data;

  // The response address is only checked by the front end's assertion; of the tail scan only
  // the resume-buffer fields are used.
  logic unused_bits;

  assign unused_bits = ^f3_rsp_q.vaddr ^ ^tail_scan ^ ^rb_src;

endmodule
