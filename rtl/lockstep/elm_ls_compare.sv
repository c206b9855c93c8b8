// elm_ls_compare: the core-domain comparator of the lockstep top: one registered compare tree
// (elm_ls_cmp_group) per output group of elm_core (elm_ls_pkg::elm_ls_grp_e), the main core's
// outputs delayed (a) against the checker's (b).
// Latency: grp_mis_o[g] rises three cycles after the inputs of group g differ (stages C0, C1,
// C2 of the lockstep chapter). inject_i (one cycle) makes every group differ once.
// Adding an output port of elm_core: one elm_ls_grp_e value and one group instance here.
// Handshakes: none; valid-qualified payloads (a payload counts only with its valid).
module elm_ls_compare
  import elm_pkg::*;
  import elm_ls_pkg::*;
#(
    parameter elm_cfg_t Cfg         = ElmCfgManagement,
    parameter type      axi_req_t   = elm_axi_req_t,
    parameter type      snoop_rsp_t = elm_snoop_rsp_t,
    parameter type      dmi_rsp_t   = elm_dmi_rsp_t
) (
    input  logic                       clk_i,      // core clock (free running)
    input  logic                       rst_ni,     // asynchronous reset, active low
    input  logic                       en_i,       // lock mode
    input  logic                       inject_i,   // self-test: one-cycle difference
    // main core's outputs, delayed, and the checker's outputs
    input  axi_req_t                   axi_a_i,
    input  axi_req_t                   axi_b_i,
    input  snoop_rsp_t                 snoop_a_i,
    input  snoop_rsp_t                 snoop_b_i,
    input  dmi_rsp_t                   dmi_a_i,
    input  dmi_rsp_t                   dmi_b_i,
    input  elm_fault_cls_t             cls_a_i,
    input  elm_fault_cls_t             cls_b_i,
    // mismatch per core-domain group (registered)
    output logic [LsNumCoreGroups-1:0] grp_mis_o
);

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_ls_compare: configuration does not fit the widths of elm_pkg");
  end
  if (LsNumCoreGroups != int'(LsGrpFault)) begin : gen_chk_groups
    $fatal(1, "elm_ls_compare: the fault group must be the last group");
  end

  localparam int unsigned AxW = $bits(axi_a_i.aw);
  localparam int unsigned WW = $bits(axi_a_i.w);
  localparam int unsigned CrW = $bits(snoop_a_i.cr);
  localparam int unsigned CdW = $bits(snoop_a_i.cd);
  localparam int unsigned DmiW = $bits(dmi_a_i.data) + $bits(dmi_a_i.resp);
  localparam int unsigned ClsW = 2 * FaultClsCntW;  // the uncorrected and fatal counts

  elm_ls_cmp_group #(
      .Width(AxW)
  ) u_grp_aw (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(axi_a_i.aw_valid),
      .data_a_i (axi_a_i.aw),
      .valid_b_i(axi_b_i.aw_valid),
      .data_b_i (axi_b_i.aw),
      .mis_o    (grp_mis_o[LsGrpAxiAw])
  );

  elm_ls_cmp_group #(
      .Width(WW)
  ) u_grp_w (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(axi_a_i.w_valid),
      .data_a_i (axi_a_i.w),
      .valid_b_i(axi_b_i.w_valid),
      .data_b_i (axi_b_i.w),
      .mis_o    (grp_mis_o[LsGrpAxiW])
  );

  elm_ls_cmp_group #(
      .Width(AxW)
  ) u_grp_ar (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(axi_a_i.ar_valid),
      .data_a_i (axi_a_i.ar),
      .valid_b_i(axi_b_i.ar_valid),
      .data_b_i (axi_b_i.ar),
      .mis_o    (grp_mis_o[LsGrpAxiAr])
  );

  elm_ls_cmp_group #(
      .Width(2)
  ) u_grp_axi_rdy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(1'b1),
      .data_a_i ({axi_a_i.b_ready, axi_a_i.r_ready}),
      .valid_b_i(1'b1),
      .data_b_i ({axi_b_i.b_ready, axi_b_i.r_ready}),
      .mis_o    (grp_mis_o[LsGrpAxiRdy])
  );

  elm_ls_cmp_group #(
      .Width(CrW)
  ) u_grp_cr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(snoop_a_i.cr_valid),
      .data_a_i (snoop_a_i.cr),
      .valid_b_i(snoop_b_i.cr_valid),
      .data_b_i (snoop_b_i.cr),
      .mis_o    (grp_mis_o[LsGrpSnpCr])
  );

  elm_ls_cmp_group #(
      .Width(CdW)
  ) u_grp_cd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(snoop_a_i.cd_valid),
      .data_a_i (snoop_a_i.cd),
      .valid_b_i(snoop_b_i.cd_valid),
      .data_b_i (snoop_b_i.cd),
      .mis_o    (grp_mis_o[LsGrpSnpCd])
  );

  elm_ls_cmp_group #(
      .Width(1)
  ) u_grp_snp_rdy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(1'b1),
      .data_a_i (snoop_a_i.ac_ready),
      .valid_b_i(1'b1),
      .data_b_i (snoop_b_i.ac_ready),
      .mis_o    (grp_mis_o[LsGrpSnpRdy])
  );

  elm_ls_cmp_group #(
      .Width(DmiW)
  ) u_grp_dmi_rsp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(dmi_a_i.rsp_valid),
      .data_a_i ({dmi_a_i.data, dmi_a_i.resp}),
      .valid_b_i(dmi_b_i.rsp_valid),
      .data_b_i ({dmi_b_i.data, dmi_b_i.resp}),
      .mis_o    (grp_mis_o[LsGrpDmiRsp])
  );

  elm_ls_cmp_group #(
      .Width(1)
  ) u_grp_dmi_rdy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(1'b1),
      .data_a_i (dmi_a_i.req_ready),
      .valid_b_i(1'b1),
      .data_b_i (dmi_b_i.req_ready),
      .mis_o    (grp_mis_o[LsGrpDmiRdy])
  );

  // Fault classes: the counts of the uncorrected and the fatal class are compared every cycle
  // (the two copies' counts advance Delay cycles apart, exactly). The corrected class is not
  // compared: a correction of one copy alone is no mismatch (the lockstep chapter).
  elm_ls_cmp_group #(
      .Width(ClsW)
  ) u_grp_flt_cls (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .inject_i (inject_i),
      .valid_a_i(1'b1),
      .data_a_i ({cls_a_i[FaultClsFatal], cls_a_i[FaultClsUncorrected]}),
      .valid_b_i(1'b1),
      .data_b_i ({cls_b_i[FaultClsFatal], cls_b_i[FaultClsUncorrected]}),
      .mis_o    (grp_mis_o[LsGrpFltCls])
  );

  logic unused_corr;
  assign unused_corr = ^{cls_a_i[FaultClsCorrected], cls_b_i[FaultClsCorrected]};

endmodule
