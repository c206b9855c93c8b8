// elm_f1_predict: F1 prediction select of one fetch packet. Takes the BTB hits of every way at
// or after the first fetched parcel and the gshare direction per parcel: a way predicts taken
// for a jump, call, return or indirect jump, and for a conditional branch its counter predicts
// taken. The taken way with the lowest end parcel wins (lowest way on a tie); a return takes
// the return-stack top as target. Also gives the packet's history contribution: the mask of
// the conditional branches the BTB knows from the first parcel, their count (the packet
// predicted not taken) and the count up to and including the taken instruction.
// Purely combinational (F1); clk_i and rst_ni only clock the assertions.
module elm_f1_predict
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset (assertions only)
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Packet in F1: first fetched parcel, BTB ways, gshare directions, return-stack top
    input  elm_parcel_idx_t                        first_i,
    input  logic            [Cfg.BtbWays-1:0]      btb_hit_i,
    input  elm_parcel_idx_t [Cfg.BtbWays-1:0]      btb_offset_i,  // end parcel per way
    input  elm_cf_e         [Cfg.BtbWays-1:0]      btb_cf_i,
    input  elm_pc_t         [Cfg.BtbWays-1:0]      btb_target_i,
    input  logic            [FetchParcels-1:0]     ctr_taken_i,   // gshare direction per parcel
    input  elm_pc_t                                ras_top_i,
    // Prediction
    output logic                                   taken_o,       // some instruction is taken
    output elm_parcel_idx_t                        end_o,         // its last parcel
    output elm_cf_e                                cf_o,
    output elm_pc_t                                target_o,
    // History contribution
    output logic            [FetchParcels-1:0]     br_mask_o,     // BTB-known branches, by end
    output logic            [NbrW-1:0]             n_nt_o,        // all of them
    output logic            [NbrW-1:0]             n_o,           // up to the taken instruction
    output logic                                   t_br_o         // the taken one is a branch
);

  localparam int unsigned Ways = Cfg.BtbWays;

  if (Ways < 1) begin : gen_chk_ways
    $fatal(1, "elm_f1_predict: BtbWays must be at least 1");
  end

  // Taken hits at or after the first fetched parcel; the lowest offset wins.
  logic [Ways-1:0] way_taken;
  logic [Ways-1:0] way_sel;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_taken[w] = btb_hit_i[w] && (btb_offset_i[w] >= first_i) && (btb_cf_i[w] != CfNone) &&
          ((btb_cf_i[w] != CfBranch) || ctr_taken_i[btb_offset_i[w]]);
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_sel[w] = way_taken[w];
      for (int unsigned v = 0; v < Ways; v++) begin
        if (way_taken[v] && ((btb_offset_i[v] < btb_offset_i[w]) ||
                             ((btb_offset_i[v] == btb_offset_i[w]) && (v < w)))) begin
          way_sel[w] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    taken_o  = 1'b0;
    end_o    = '0;
    cf_o     = CfNone;
    target_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (way_sel[w]) begin
        taken_o  = 1'b1;
        end_o    = btb_offset_i[w];
        cf_o     = btb_cf_i[w];
        target_o = (btb_cf_i[w] == CfRet) ? ras_top_i : btb_target_i[w];
      end
    end
  end

  // History contribution: one bit per conditional branch the BTB knows, up to the taken
  // instruction (0 for the not-taken ones, 1 for a taken branch).
  always_comb begin
    br_mask_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (btb_hit_i[w] && (btb_cf_i[w] == CfBranch) && (btb_offset_i[w] >= first_i)) begin
        br_mask_o[btb_offset_i[w]] = 1'b1;
      end
    end
  end

  assign n_nt_o = elm_fe_count(br_mask_o);
  assign t_br_o = taken_o && (cf_o == CfBranch);
  assign n_o    = taken_o ? (elm_fe_count(br_mask_o & elm_fe_below(end_o)) + NbrW'(t_br_o)) :
      n_nt_o;

`ifndef SYNTHESIS
  a_way_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_sel))
  else $error("elm_f1_predict: way select is not one-hot");
`endif

endmodule
