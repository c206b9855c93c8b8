// elm_fe_f1: the BTB and the F1 stage of the front end. The BTB is indexed by the request
// accepted in F0 and read in F1; its training takes the taken branches and mispredicted jumps
// at resolution, else the F3 corrections. The F1 register holds the accepted request (address,
// kind, lookup history, resume-buffer entry of a bubble or target packet); elm_f1_predict picks
// the taken BTB hit with the F1 directions. A predicted-taken instruction of a normally
// predicted packet redirects F0 (the request of that cycle is the fall-through bubble); a taken
// conditional branch gets a fall-through entry of the resume buffer when one is free (for a
// branch in the last parcel only with the bubble request of the same cycle, which fills it).
// The next-fetch predictor (elm_fe_nfp) gives F0 the target of a taken prediction one cycle
// earlier; F1 checks it and redirects F0 only when it differs (no bubble when it agrees).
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
    input  logic                                  nfp_used_i,      // successor from the NFP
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
    // Next-fetch predictor lookup of the F0 request
    output logic                                  nfp_hit_o,
    output elm_pc_t                               nfp_target_o,
    // BTB ways of the F1 packet
    output logic            [Ways-1:0]            btb_hit_o,
    output elm_parcel_idx_t [Ways-1:0]            btb_offset_o,
    output elm_cf_e         [Ways-1:0]            btb_cf_o,
    output elm_pc_t         [Ways-1:0]            btb_target_o,
    // F1 prediction and history contribution
    output logic                                  predict_o,       // normally predicted packet
    output logic                                  taken_o,         // some instruction taken
    output logic                                  pred_taken_o,    // ... of a normal packet
    output logic                                  redirect_o,      // F0 takes redirect_pc_o
    output elm_pc_t                               redirect_pc_o,
    output elm_parcel_idx_t                       end_o,
    output elm_pc_t                               target_o,
    output logic            [FetchParcels-1:0]    br_mask_o,
    output logic            [NbrW-1:0]            n_o,
    output logic                                  t_br_o,
    output logic            [NbrW-1:0]            fwd_n_o,         // the F1 packet's history
    output logic                                  fwd_t_br_o,      // ... for the next lookup
    // Fall-through entry of the F1 taken branch
    output logic                                  rb_alloc_o
);

  localparam elm_parcel_idx_t LastParcel = elm_parcel_idx_t'(FetchParcels - 1);

  elm_cf_e         f1_cf;  // class of the taken instruction
  logic [NbrW-1:0] n_nt;   // BTB-known branches of the packet
  // Next-fetch entry of the F0 request; write and clear of the F1 request's entry
  elm_parcel_idx_t nfp_end;
  logic [NbrW-1:0] nfp_n;
  logic            nfp_t_br;
  logic            nfp_wr;
  logic            nfp_clr;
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
  logic              f1_nfp_q;       // the request's successor came from the NFP entry below
  elm_parcel_idx_t   f1_nfp_end_q;
  elm_pc_t           f1_nfp_target_q;
  logic [NbrW-1:0]   f1_nfp_n_q;
  logic              f1_nfp_t_br_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_nfp_q   <= 1'b0;
    end else begin
      f1_valid_q <= fire_i;
      f1_nfp_q   <= nfp_used_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (nfp_used_i) begin
      f1_nfp_end_q    <= nfp_end;
      f1_nfp_target_q <= nfp_target_o;
      f1_nfp_n_q      <= nfp_n;
      f1_nfp_t_br_q   <= nfp_t_br;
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

  // Next-fetch predictor (read in F0 with the request address)
  localparam int unsigned NfpEntries = 4 * Cfg.DecodeWidth;

  elm_fe_nfp #(
      .Entries(NfpEntries)
  ) u_nfp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lookup_pc_i(fire_pc_i),
      .hit_o      (nfp_hit_o),
      .end_o      (nfp_end),
      .target_o   (nfp_target_o),
      .n_o        (nfp_n),
      .t_br_o     (nfp_t_br),
      .wr_i       (nfp_wr),
      .clr_i      (nfp_clr),
      .wr_pc_i    (f1_pc_q),
      .wr_end_i   (end_o),
      .wr_target_i(target_o),
      .wr_n_i     (n_o),
      .wr_t_br_i  (t_br_o)
  );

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
      .n_nt_o      (n_nt),
      .n_o         (n_o),
      .t_br_o      (t_br_o)
  );

  // F1 check. Without a next-fetch prediction a taken instruction redirects F0 (the request of
  // this cycle is the bubble). With one, the request of this cycle is its target: F0 is
  // redirected only when the F1 prediction differs in any field of the entry (to the F1 target,
  // or to the sequential packet when F1 predicts no taken instruction).
  logic    nfp_agree;
  elm_pc_t seq_pc;

  assign nfp_agree = taken_o && (end_o == f1_nfp_end_q) && (target_o == f1_nfp_target_q) &&
      (n_o == f1_nfp_n_q) && (t_br_o == f1_nfp_t_br_q);
  assign seq_pc    = {f1_pc_q[PcW-1:4] + (PcW - 4)'(1), 4'b0000};

  assign predict_o     = f1_valid_q && !kill_i && (f1_kind_q == KindPredict);
  assign pred_taken_o  = predict_o && taken_o;
  assign redirect_o    = predict_o && (f1_nfp_q ? !nfp_agree : taken_o);
  assign redirect_pc_o = taken_o ? target_o : seq_pc;

  // Lookup history forwarded to the request of this cycle: its predecessor in F1 with the
  // next-fetch entry's contribution, else with every BTB-known branch not taken (the request
  // next to a redirect is dropped, so its history is not used)
  assign fwd_n_o    = f1_nfp_q ? f1_nfp_n_q : n_nt;
  assign fwd_t_br_o = f1_nfp_q && f1_nfp_t_br_q;

  // NFP training: a taken prediction the entry did not give is written (not a return, whose
  // target is the stack's, nor a conditional branch in the last parcel, whose fall-through
  // entry needs the bubble request); an entry F1 disagrees with is otherwise cleared.
  logic nfp_ok;

  assign nfp_ok  = (f1_cf != CfRet) && !((f1_cf == CfBranch) && (end_o == LastParcel));
  assign nfp_wr  = pred_taken_o && nfp_ok && !(f1_nfp_q && nfp_agree);
  assign nfp_clr = predict_o && f1_nfp_q && !nfp_agree && !nfp_wr;

  // A resume-buffer entry for a taken conditional branch: its fall-through is the rest of its
  // own packet (filled in F3 from the branch's packet) or, for a branch in the last parcel,
  // the next packet (filled by the bubble request, which must be accepted in this cycle and be
  // the sequential packet: after a next-fetch prediction it is the entry's target instead).
  assign rb_alloc_o     = pred_taken_o && (f1_cf == CfBranch) && rb_alloc_ok_i &&
      ((end_o != LastParcel) || (fire_bubble_i && !f1_nfp_q));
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
