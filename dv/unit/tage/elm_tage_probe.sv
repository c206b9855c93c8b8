// elm_tage_probe: counts of the TAGE front end over the whole run, printed at the end:
//   PERF tage: packets <n> override <n> f3_corrections <n> updates <n> no_record <n>
// packets: F1 predicted packets; override: those whose final TAGE direction differs from the
// base direction on a conditional branch the BTB knows (F3 then corrects the packet unless
// the difference lies behind the packet's taken instruction; the final directions come one
// cycle after the F1 ones, in F2); f3_corrections: every F3
// correction (overrides, BTB misses and wrong targets); updates: resolved conditional
// branches that train; no_record: those without a prediction record (they do not update the
// tables). Bound into elm_frontend in the app_tage model only (elm_tage_probe_bind); reads
// the front end's own signals.
module elm_tage_probe (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       f1_predict_i,     // F1 packet predicted
    input logic [7:0] f1_base_i,        // base directions (F1 prediction)
    input logic [7:0] f2_final_i,       // final directions, F2 (checked in F3)
    input logic [7:0] f1_br_mask_i,     // BTB conditional-branch hits
    input logic       f3_correction_i,  // F3 redirect
    input logic       train_i,          // conditional-branch resolution
    input logic       train_rec_i       // ... with a valid prediction record
);
  longint unsigned n_pkt;
  longint unsigned n_override;
  longint unsigned n_f3;
  longint unsigned n_train;
  longint unsigned n_norec;
  logic            f2_predict_q;
  logic [7:0]      f2_base_q;
  logic [7:0]      f2_br_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_pkt      <= 0;
      n_override <= 0;
      n_f3       <= 0;
      n_train    <= 0;
      n_norec    <= 0;
      f2_predict_q <= 1'b0;
    end else begin
      f2_predict_q <= f1_predict_i;
      f2_base_q    <= f1_base_i;
      f2_br_mask_q <= f1_br_mask_i;
      if (train_i) n_train <= n_train + 1;
      if (train_i && !train_rec_i) n_norec <= n_norec + 1;
      if (f1_predict_i) n_pkt <= n_pkt + 1;
      if (f2_predict_q && (((f2_base_q ^ f2_final_i) & f2_br_mask_q) != 0)) begin
        n_override <= n_override + 1;
      end
      if (f3_correction_i) n_f3 <= n_f3 + 1;
    end
  end

  final begin
    $display("PERF tage: packets %0d override %0d f3_corrections %0d updates %0d no_record %0d",
             n_pkt, n_override, n_f3, n_train, n_norec);
  end
endmodule
