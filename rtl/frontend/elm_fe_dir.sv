// elm_fe_dir: direction predictor of the front end's configuration. gshare (BpGshare): its
// counter directions serve the F1 prediction and, through the bookkeeping entry, the F3 check;
// the history field of a packet is the global history. TAGE (BpTage, elm_tage): the base
// directions serve F1; the final directions come in F2 and wait for their packet's response
// in a FIFO beside the bookkeeping FIFO (pushed in F2, one cycle after the packet's entry,
// popped with it, falling through when the response is in the packet's F2 cycle, flushed with
// it); the history field of a packet is its history-ring position, and TAGE's history follows
// the front end's flush, mispredict, F3-correction, chase and F1 updates.
// Latency: F0 lookup, F1 base (gshare: all) directions, F2 final directions (TAGE). Training
// at the branch resolution. Handshakes: none (busy_o: reset sweep, no fetch request).
module elm_fe_dir
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    busy_o,          // reset sweep: no fetch request
    // F0 lookup and F1 directions
    input  logic                    lookup_valid_i,
    input  elm_pc_t                 lookup_pc_i,
    input  logic [GhistW-1:0]       lookup_ghist_i,  // gshare: global history of the lookup
    output logic [FetchParcels-1:0] f1_taken_o,      // F1: direction per parcel
    output logic [FetchParcels-1:0] f1_weak_nt_o,    // F1: ... weakly not taken
    input  logic [GhistW-1:0]       f1_ghist_i,      // gshare: history of the F1 packet
    output logic [GhistW-1:0]       f1_hist_o,       // history field of the F1 packet
    // Bookkeeping of the packets in flight (F1 push, response pop, kill)
    input  logic                    f1_push_i,       // the F1 packet's entry is pushed
    input  logic                    kill_i,          // the packets in flight are dropped
    input  logic                    rsp_take_i,      // the head packet's response is taken
    input  logic [FetchParcels-1:0] f2_meta_dir_i,   // its entry's directions (F1)
    output logic [FetchParcels-1:0] f2_dir_o,        // its directions checked in F3
    // History updates: flush, mispredict with the resumed packet, F3 correction, F1
    input  logic                    flush_i,
    input  logic                    mispredict_i,
    input  elm_br_update_t          br_update_i,
    input  elm_pc_t                 br_end_pc_i,     // resolved instruction's last parcel
    input  logic                    rb_hit_i,
    input  elm_rb_data_t            rb_data_i,       // the resumed packet
    input  logic [GhistW-1:0]       ghist_restored_i,  // gshare: after the resolved branch
    output logic [GhistW-1:0]       rb_hist_o,       // history field of the resumed packet
    input  logic                    f3_fix_i,        // F3 correction of the F3 packet
    input  elm_fe_meta_t            f3_meta_i,
    input  elm_f3_scan_t            f3_scan_i,
    input  logic                    chase_i,         // chased packet (capture slot)
    input  elm_rb_data_t            chase_data_i,
    input  logic [GhistW-1:0]       ghist_i,         // gshare: global history
    output logic [GhistW-1:0]       chase_hist_o,    // history field of the chased packet
    input  logic                    f1_predict_i,    // F1 predicted packet
    input  elm_pc_t                 f1_pc_i,
    input  logic [NbrW-1:0]         f1_n_nt_i,       // forwarded to the next lookup
    input  logic                    f1_fwd_t_br_i,   // ... with this taken bit
    input  logic [NbrW-1:0]         f1_n_i,
    input  logic                    f1_t_br_i,
    input  elm_ckpt_take_t          ckpt_take_i,
    // Training at the resolution of a conditional branch
    input  logic                    train_valid_i,
    input  logic [GhistW-1:0]       train_ghist_i    // gshare: the checkpoint's history
);

  if ((Cfg.BranchPredictor != BpGshare) && (Cfg.BranchPredictor != BpTage)) begin : gen_chk
    $fatal(1, "elm_fe_dir: unknown direction predictor");
  end

  localparam int unsigned FqEntries = Cfg.FetchQueueEntries;
  localparam int unsigned FqCntW = $clog2(FqEntries + 1);

  if (Cfg.BranchPredictor == BpGshare) begin : gen_gshare
    elm_gshare #(
        .Cfg(Cfg)
    ) u_gshare (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .init_busy_o   (busy_o),
        .lookup_valid_i(lookup_valid_i),
        .lookup_pc_i   (lookup_pc_i),
        .lookup_ghist_i(lookup_ghist_i),
        .ctr_taken_o   (f1_taken_o),
        .ctr_weak_nt_o (f1_weak_nt_o),
        .train_valid_i (train_valid_i),
        .train_pc_i    (br_end_pc_i),
        .train_ghist_i (train_ghist_i),
        .train_taken_i (br_update_i.taken)
    );

    assign f1_hist_o    = f1_ghist_i;
    assign rb_hist_o    = ghist_restored_i;
    assign chase_hist_o = ghist_i;
    assign f2_dir_o     = f2_meta_dir_i;

    // The history repair of gshare is the front end's (its global history).
    logic unused_gshare;

    assign unused_gshare = f1_push_i ^ kill_i ^ rsp_take_i ^ flush_i ^ mispredict_i ^
        rb_hit_i ^ ^rb_data_i ^ f3_fix_i ^ ^f3_meta_i ^ ^f3_scan_i ^ f1_predict_i ^
        ^f1_pc_i ^ ^f1_n_nt_i ^ f1_fwd_t_br_i ^ ^f1_n_i ^ f1_t_br_i ^ ^ckpt_take_i ^
        ^br_update_i ^ chase_i ^ ^chase_data_i;
  end

  if (Cfg.BranchPredictor == BpTage) begin : gen_tage
    logic [FetchParcels-1:0] tage_weak_nt;   // final direction weakly not taken (not used)
    logic [FetchParcels-1:0] tage_f2_final;  // final directions of the F2 packet

    elm_tage #(
        .Cfg(Cfg)
    ) u_tage (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .busy_o         (busy_o),
        .lookup_valid_i (lookup_valid_i),
        .lookup_pc_i    (lookup_pc_i),
        .base_taken_o   (f1_taken_o),
        .base_weak_nt_o (f1_weak_nt_o),
        .pred_taken_o   (tage_f2_final),
        .pred_weak_nt_o (tage_weak_nt),
        .f1_pos_o       (f1_hist_o),
        .flush_i        (flush_i),
        .mispredict_i   (mispredict_i),
        .br_update_i    (br_update_i),
        .br_end_pc_i    (br_end_pc_i),
        .rb_hit_i       (rb_hit_i),
        .rb_pc_i        (rb_data_i.pkt.pc),
        .rb_n_br_i      (rb_data_i.n_br),
        .rb_t_br_i      (rb_data_i.taken_is_br),
        .restored_pos_o (rb_hist_o),
        .f3_fix_i       (f3_fix_i),
        .f3_pos_i       (f3_meta_i.ghist),
        .f3_pc_i        (f3_meta_i.pc),
        .f3_n_br_i      (f3_scan_i.n_br),
        .f3_t_br_i      (f3_scan_i.taken_is_br),
        .f3_btb_br_i    (f3_meta_i.btb_br),
        .f3_pred_taken_i(f3_meta_i.pred_taken),
        .f3_pred_end_i  (f3_meta_i.pred_end),
        .chase_i        (chase_i),
        .chase_pc_i     (chase_data_i.pkt.pc),
        .chase_n_br_i   (chase_data_i.n_br),
        .chase_t_br_i   (chase_data_i.taken_is_br),
        .chase_pos_o    (chase_hist_o),
        .f1_predict_i   (f1_predict_i),
        .f1_pc_i        (f1_pc_i),
        .f1_n_nt_i      (f1_n_nt_i),
        .f1_fwd_t_br_i  (f1_fwd_t_br_i),
        .f1_n_i         (f1_n_i),
        .f1_t_br_i      (f1_t_br_i),
        .ckpt_take_i    (ckpt_take_i),
        .train_valid_i  (train_valid_i),
        .train_pc_i     (br_end_pc_i),
        .train_taken_i  (br_update_i.taken)
    );

    // Final directions of the packets in flight
    logic              dir_push_q;
    logic              dir_in_ready;
    logic              dir_valid;
    logic [FqCntW-1:0] dir_count;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dir_push_q <= 1'b0;
      end else begin
        dir_push_q <= f1_push_i && !kill_i;
      end
    end

    elm_fifo #(
        .T          (logic [FetchParcels-1:0]),
        .Depth      (FqEntries),
        .FallThrough(1'b1)
    ) u_dir_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (kill_i),
        .in_valid_i (dir_push_q && !kill_i),
        .in_ready_o (dir_in_ready),
        .in_data_i  (tage_f2_final),
        .out_valid_o(dir_valid),
        .out_ready_i(rsp_take_i),
        .out_data_o (f2_dir_o),
        .count_o    (dir_count)
    );

    // TAGE trains with its own checkpoint copy of the history, not the checkpoint's history
    // field; the bookkeeping entry's F1 directions are replaced by the final ones.
    logic unused_tage;

    assign unused_tage = ^train_ghist_i ^ ^tage_weak_nt ^ ^dir_count ^ ^f2_meta_dir_i ^
        ^lookup_ghist_i ^ ^f1_ghist_i ^ ^ghist_restored_i ^ ^rb_data_i ^ ^f3_meta_i ^
        ^f3_scan_i ^ ^chase_data_i ^ ^ghist_i;

`ifndef SYNTHESIS
    a_dir_push :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dir_push_q && !kill_i) |-> dir_in_ready)
    else $error("elm_fe_dir: final-direction FIFO full");

    a_dir_rsp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_take_i |-> dir_valid)
    else $error("elm_fe_dir: response without the final directions of its packet");
`endif
  end

endmodule
