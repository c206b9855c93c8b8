// elm_fe_f1: the BTB and the F1 stage of the front end. The BTB is indexed by the request
// accepted in F0 and read in F1; its training takes the taken branches and mispredicted jumps
// at resolution, else the F3 corrections. The F1 register holds the accepted request (address,
// kind, lookup history, resume-buffer entry of a bubble or target packet); elm_f1_predict picks
// the taken BTB hit with the F1 directions. A predicted-taken instruction of a normally
// predicted packet redirects F0 (the request of that cycle is the fall-through bubble); a taken
// conditional branch gets a fall-through entry of the resume buffer when one is free (for a
// branch in the last parcel only with the bubble request of the same cycle, which fills it).
// Latency: F1 outputs are combinational from the F1 register and the BTB and direction reads.
// Handshakes: none; kill_i drops the F1 packet's prediction in its cycle.
module elm_fe_f1
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned Ways = Cfg.BtbWays
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  kill_i,          // F1 to F3 are dropped
    // F0: the accepted request and its kind
    input  logic                                  fire_i,
    input  elm_pc_t                               fire_pc_i,
    input  logic                                  fire_pf_i,       // resume-buffer prefetch
    input  logic                                  fire_bubble_i,   // next to an F1 redirect
    input  logic                                  fire_drop_i,     // delayed fall-through
    input  logic            [GhistW-1:0]          lookup_ghist_i,
    input  logic            [RbIdxW-1:0]          pf_idx_i,        // entry of the prefetch
    // Training: resolution (ALU0), else the F3 correction of a normal packet
    input  logic                                  br_valid_i,      // resolved, no flush
    input  logic                                  br_taken_i,
    input  logic                                  br_mispredict_i,
    input  elm_cf_e                               br_cf_i,
    input  elm_pc_t                               br_target_i,
    input  elm_pc_t                               br_end_pc_i,     // resolved last parcel
    input  logic                                  f3_train_i,
    input  elm_pc_t                               f3_train_pc_i,
    input  elm_cf_e                               f3_train_cf_i,
    input  elm_pc_t                               f3_train_target_i,
    // F1 inputs: directions, return-stack top, a free resume-buffer entry
    input  logic            [FetchParcels-1:0]    ctr_taken_i,
    input  elm_pc_t                               ras_top_i,
    input  logic                                  rb_alloc_ok_i,
    input  logic            [RbIdxW-1:0]          rb_alloc_idx_i,
    // F1 register
    output logic                                  f1_valid_o,
    output elm_pc_t                               f1_pc_o,
    output elm_fe_kind_e                          f1_kind_o,
    output logic            [GhistW-1:0]          f1_ghist_o,
    output logic            [RbIdxW-1:0]          f1_rb_idx_o,
    // BTB ways of the F1 packet
    output logic            [Ways-1:0]            btb_hit_o,
    output elm_parcel_idx_t [Ways-1:0]            btb_offset_o,
    output elm_cf_e         [Ways-1:0]            btb_cf_o,
    output elm_pc_t         [Ways-1:0]            btb_target_o,
    // F1 prediction and history contribution
    output logic                                  predict_o,       // normally predicted packet
    output logic                                  taken_o,         // some instruction taken
    output logic                                  redirect_o,      // F0 takes target_o
    output elm_parcel_idx_t                       end_o,
    output elm_pc_t                               target_o,
    output logic            [FetchParcels-1:0]    br_mask_o,
    output logic            [NbrW-1:0]            n_o,
    output logic                                  t_br_o,
    output logic            [NbrW-1:0]            n_nt_o,          // all of them
    // Fall-through entry of the F1 taken branch
    output logic                                  rb_alloc_o
);

  localparam elm_parcel_idx_t LastParcel = elm_parcel_idx_t'(FetchParcels - 1);

  elm_cf_e         f1_cf;  // class of the taken instruction
  logic            rb_alloc_bub;  // the fall-through entry is filled by the bubble request

  // BTB training: taken branches and mispredicted jumps at resolution, else F3 corrections.
  logic    btb_train;
  elm_pc_t btb_train_pc;
  elm_cf_e btb_train_cf;
  elm_pc_t btb_train_target;

  always_comb begin
    btb_train        = 1'b0;
    btb_train_pc     = br_end_pc_i;
    btb_train_cf     = br_cf_i;
    btb_train_target = br_target_i;
    if (br_valid_i && br_taken_i && (br_cf_i != CfNone) &&
        ((br_cf_i == CfBranch) || br_mispredict_i)) begin
      btb_train = 1'b1;
    end else if (f3_train_i) begin
      btb_train        = 1'b1;
      btb_train_pc     = f3_train_pc_i;
      btb_train_cf     = f3_train_cf_i;
      btb_train_target = f3_train_target_i;
    end
  end

  elm_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(fire_i),
      .lookup_pc_i   (fire_pc_i),
      .hit_o         (btb_hit_o),
      .offset_o      (btb_offset_o),
      .cf_o          (btb_cf_o),
      .target_o      (btb_target_o),
      .train_valid_i (btb_train),
      .train_pc_i    (btb_train_pc),
      .train_cf_i    (btb_train_cf),
      .train_target_i(btb_train_target)
  );

  // F1 register: control valid reset, the rest written with the accepted request
  logic              f1_valid_q;
  elm_pc_t           f1_pc_q;
  elm_fe_kind_e      f1_kind_q;
  logic [GhistW-1:0] f1_ghist_q;
  logic [RbIdxW-1:0] f1_rb_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= fire_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      f1_pc_q     <= fire_pc_i;
      f1_kind_q   <= fire_pf_i ? KindTarget :
                     fire_bubble_i ? (rb_alloc_bub ? KindBubble : KindDrop) :
                     (fire_drop_i ? KindDrop : KindPredict);
      f1_ghist_q  <= lookup_ghist_i;
      f1_rb_idx_q <= fire_pf_i ? pf_idx_i : rb_alloc_idx_i;
    end
  end

  assign f1_valid_o  = f1_valid_q;
  assign f1_pc_o     = f1_pc_q;
  assign f1_kind_o   = f1_kind_q;
  assign f1_ghist_o  = f1_ghist_q;
  assign f1_rb_idx_o = f1_rb_idx_q;

  // Prediction select: the taken BTB hit with the lowest end parcel, and the packet's history
  // contribution (BTB-known conditional branches up to the taken instruction; F3 finds the
  // branches without a BTB entry, corrects the history and trains the BTB).
  elm_f1_predict #(
      .Cfg(Cfg)
  ) u_f1_predict (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .first_i     (f1_pc_q[3:1]),
      .btb_hit_i   (btb_hit_o),
      .btb_offset_i(btb_offset_o),
      .btb_cf_i    (btb_cf_o),
      .btb_target_i(btb_target_o),
      .ctr_taken_i (ctr_taken_i),
      .ras_top_i   (ras_top_i),
      .taken_o     (taken_o),
      .end_o       (end_o),
      .cf_o        (f1_cf),
      .target_o    (target_o),
      .br_mask_o   (br_mask_o),
      .n_nt_o      (n_nt_o),
      .n_o         (n_o),
      .t_br_o      (t_br_o)
  );

  assign predict_o  = f1_valid_q && !kill_i && (f1_kind_q == KindPredict);
  assign redirect_o = predict_o && taken_o;

  // A resume-buffer entry for a taken conditional branch: its fall-through is the rest of its
  // own packet (filled in F3 from the branch's packet) or, for a branch in the last parcel,
  // the next packet (filled by the bubble request, which must be accepted in this cycle).
  assign rb_alloc_o     = redirect_o && (f1_cf == CfBranch) && rb_alloc_ok_i &&
      ((end_o != LastParcel) || fire_bubble_i);
  assign rb_alloc_bub = rb_alloc_o && (end_o == LastParcel);

`ifndef SYNTHESIS
  a_bubble_with_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_bubble_i |-> redirect_o)
  else $error("elm_fe_f1: bubble request without an F1 redirect");

  a_alloc_needs_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_alloc_o |-> rb_alloc_ok_i)
  else $error("elm_fe_f1: fall-through entry allocated without a free entry");
`endif

endmodule
