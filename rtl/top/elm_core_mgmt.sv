// elm_core_mgmt: the Management configuration of elm_core, with the default AXI4 and snoop
// structs of elm_pkg. Synthesis and testbench top of that configuration; no logic of its own.
// Latency and handshakes: those of elm_core.
module elm_core_mgmt
  import elm_pkg::*;
(
    // Clocks, reset and identity
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clk_ref_i,
    input  logic           [63:0] hart_id_i,
    input  logic           [63:0] boot_addr_i,
    // AXI4 master
    output elm_axi_req_t          axi_req_o,
    input  elm_axi_rsp_t          axi_rsp_i,
    // Snoop channel from the cluster L2
    input  elm_snoop_req_t        snoop_req_i,
    output elm_snoop_rsp_t        snoop_rsp_o,
    // Interrupts and time
    input  logic                  irq_m_ext_i,
    input  logic                  irq_s_ext_i,
    input  logic                  irq_m_timer_i,
    input  logic                  irq_s_timer_i,
    input  logic                  irq_m_soft_i,
    input  logic                  irq_s_soft_i,
    input  logic           [63:0] time_i,
    // Fault interface and safe state (clk_ref_i domain)
    output logic                  fault_corrected_o,
    input  logic                  fault_corrected_ack_i,
    output logic                  fault_uncorrected_o,
    input  logic                  fault_uncorrected_ack_i,
    output logic                  fault_fatal_o,
    input  logic                  fault_fatal_ack_i,
    output logic                  safe_state_req_o,
    input  logic                  safe_state_gnt_i,
    // Debug Module Interface
    input  elm_dmi_req_t          dmi_req_i,
    output elm_dmi_rsp_t          dmi_rsp_o
);

  // The fault-class counts are compared by the lockstep top only.
  elm_fault_cls_t unused_fault_cls;

  elm_core #(
      .Cfg        (ElmCfgManagement),
      .axi_req_t  (elm_axi_req_t),
      .axi_rsp_t  (elm_axi_rsp_t),
      .snoop_req_t(elm_snoop_req_t),
      .snoop_rsp_t(elm_snoop_rsp_t),
      .dmi_req_t  (elm_dmi_req_t),
      .dmi_rsp_t  (elm_dmi_rsp_t)
  ) u_core (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .clk_ref_i              (clk_ref_i),
      .hart_id_i              (hart_id_i),
      .boot_addr_i            (boot_addr_i),
      .axi_req_o              (axi_req_o),
      .axi_rsp_i              (axi_rsp_i),
      .snoop_req_i            (snoop_req_i),
      .snoop_rsp_o            (snoop_rsp_o),
      .irq_m_ext_i            (irq_m_ext_i),
      .irq_s_ext_i            (irq_s_ext_i),
      .irq_m_timer_i          (irq_m_timer_i),
      .irq_s_timer_i          (irq_s_timer_i),
      .irq_m_soft_i           (irq_m_soft_i),
      .irq_s_soft_i           (irq_s_soft_i),
      .time_i                 (time_i),
      .fault_corrected_o      (fault_corrected_o),
      .fault_corrected_ack_i  (fault_corrected_ack_i),
      .fault_uncorrected_o    (fault_uncorrected_o),
      .fault_uncorrected_ack_i(fault_uncorrected_ack_i),
      .fault_fatal_o          (fault_fatal_o),
      .fault_fatal_ack_i      (fault_fatal_ack_i),
      .safe_state_req_o       (safe_state_req_o),
      .safe_state_gnt_i       (safe_state_gnt_i),
      .fault_cls_o            (unused_fault_cls),
      .dmi_req_i              (dmi_req_i),
      .dmi_rsp_o              (dmi_rsp_o)
  );

endmodule
