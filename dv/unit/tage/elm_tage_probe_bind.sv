// elm_tage_probe_bind: binds elm_tage_probe into the front end (app_tage model only).
module elm_tage_probe_bind;
  bind elm_frontend elm_tage_probe u_tage_probe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .f1_predict_i   (f1_predict),
      .f1_base_i      (f1_ctr_taken),
      .f2_final_i     (u_fe_dir.gen_tage.u_tage.pred_taken_o),
      .f1_br_mask_i   (f1_br_mask),
      .f3_correction_i(f3_predict && scan.redirect),
      .train_i        (gs_train),
      .train_rec_i    (u_fe_dir.gen_tage.u_tage.train_rec_valid)
  );
endmodule
