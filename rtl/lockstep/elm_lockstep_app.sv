// elm_lockstep_app: the Application configuration of the split-lock top elm_lockstep, with the
// default AXI4, snoop and DMI structs of elm_pkg, the default delay (2 core cycles) and fault-group
// tolerance. Testbench top of that configuration; no logic of its own.
// Latency and handshakes: those of elm_lockstep.
module elm_lockstep_app
  import elm_pkg::*;
  import elm_ls_pkg::*;
(
    // Clocks, reset, mode and lockstep status
    input  logic                  clk_i,                     // core clock of both cores
    input  logic                  rst_ni,                    // asynchronous reset, active low
    input  logic                  clk_ref_i,                 // safety reference clock
    input  logic                  lock_mode_i,               // static strap: 1 lock, 0 split
    input  logic                  ls_selftest_i,             // comparator self-test (clk_i)
    output elm_ls_status_t        ls_status_o,               // lockstep error record (clk_i)
    // Port set A: identity, AXI4 master, snoop channel
    input  logic           [63:0] hart_id_a_i,
    input  logic           [63:0] boot_addr_a_i,
    output elm_axi_req_t            axi_req_a_o,
    input  elm_axi_rsp_t            axi_rsp_a_i,
    input  elm_snoop_req_t            snoop_req_a_i,
    output elm_snoop_rsp_t            snoop_rsp_a_o,
    input  elm_dmi_req_t          dmi_req_a_i,               // Debug Module Interface
    output elm_dmi_rsp_t          dmi_rsp_a_o,
    // Port set A: interrupts (asynchronous levels) and time (clk_i)
    input  logic                  irq_m_ext_a_i,
    input  logic                  irq_s_ext_a_i,
    input  logic                  irq_m_timer_a_i,
    input  logic                  irq_s_timer_a_i,
    input  logic                  irq_m_soft_a_i,
    input  logic                  irq_s_soft_a_i,
    input  logic           [63:0] time_a_i,
    // Port set A: fault interface and safe state (clk_ref_i domain)
    output logic                  fault_corrected_a_o,
    input  logic                  fault_corrected_ack_a_i,
    output logic                  fault_uncorrected_a_o,
    input  logic                  fault_uncorrected_ack_a_i,
    output logic                  fault_fatal_a_o,
    input  logic                  fault_fatal_ack_a_i,
    output logic                  safe_state_req_a_o,
    input  logic                  safe_state_gnt_a_i,
    // Port set B (split mode only): identity, AXI4 master, snoop channel
    input  logic           [63:0] hart_id_b_i,
    input  logic           [63:0] boot_addr_b_i,
    output elm_axi_req_t            axi_req_b_o,
    input  elm_axi_rsp_t            axi_rsp_b_i,
    input  elm_snoop_req_t            snoop_req_b_i,
    output elm_snoop_rsp_t            snoop_rsp_b_o,
    input  elm_dmi_req_t          dmi_req_b_i,               // Debug Module Interface
    output elm_dmi_rsp_t          dmi_rsp_b_o,
    // Port set B: interrupts and time
    input  logic                  irq_m_ext_b_i,
    input  logic                  irq_s_ext_b_i,
    input  logic                  irq_m_timer_b_i,
    input  logic                  irq_s_timer_b_i,
    input  logic                  irq_m_soft_b_i,
    input  logic                  irq_s_soft_b_i,
    input  logic           [63:0] time_b_i,
    // Port set B: fault interface and safe state (clk_ref_i domain)
    output logic                  fault_corrected_b_o,
    input  logic                  fault_corrected_ack_b_i,
    output logic                  fault_uncorrected_b_o,
    input  logic                  fault_uncorrected_ack_b_i,
    output logic                  fault_fatal_b_o,
    input  logic                  fault_fatal_ack_b_i,
    output logic                  safe_state_req_b_o,
    input  logic                  safe_state_gnt_b_i
);

  elm_lockstep #(
      .Cfg        (ElmCfgApplication),
      .axi_req_t  (elm_axi_req_t),
      .axi_rsp_t  (elm_axi_rsp_t),
      .snoop_req_t(elm_snoop_req_t),
      .snoop_rsp_t(elm_snoop_rsp_t),
      .dmi_req_t  (elm_dmi_req_t),
      .dmi_rsp_t  (elm_dmi_rsp_t)
  ) u_ls (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clk_ref_i(clk_ref_i),
      .lock_mode_i(lock_mode_i),
      .ls_selftest_i(ls_selftest_i),
      .ls_status_o(ls_status_o),
      .hart_id_a_i(hart_id_a_i),
      .boot_addr_a_i(boot_addr_a_i),
      .axi_req_a_o(axi_req_a_o),
      .axi_rsp_a_i(axi_rsp_a_i),
      .snoop_req_a_i(snoop_req_a_i),
      .snoop_rsp_a_o(snoop_rsp_a_o),
      .dmi_req_a_i(dmi_req_a_i),
      .dmi_rsp_a_o(dmi_rsp_a_o),
      .irq_m_ext_a_i(irq_m_ext_a_i),
      .irq_s_ext_a_i(irq_s_ext_a_i),
      .irq_m_timer_a_i(irq_m_timer_a_i),
      .irq_s_timer_a_i(irq_s_timer_a_i),
      .irq_m_soft_a_i(irq_m_soft_a_i),
      .irq_s_soft_a_i(irq_s_soft_a_i),
      .time_a_i(time_a_i),
      .fault_corrected_a_o(fault_corrected_a_o),
      .fault_corrected_ack_a_i(fault_corrected_ack_a_i),
      .fault_uncorrected_a_o(fault_uncorrected_a_o),
      .fault_uncorrected_ack_a_i(fault_uncorrected_ack_a_i),
      .fault_fatal_a_o(fault_fatal_a_o),
      .fault_fatal_ack_a_i(fault_fatal_ack_a_i),
      .safe_state_req_a_o(safe_state_req_a_o),
      .safe_state_gnt_a_i(safe_state_gnt_a_i),
      .hart_id_b_i(hart_id_b_i),
      .boot_addr_b_i(boot_addr_b_i),
      .axi_req_b_o(axi_req_b_o),
      .axi_rsp_b_i(axi_rsp_b_i),
      .snoop_req_b_i(snoop_req_b_i),
      .snoop_rsp_b_o(snoop_rsp_b_o),
      .dmi_req_b_i(dmi_req_b_i),
      .dmi_rsp_b_o(dmi_rsp_b_o),
      .irq_m_ext_b_i(irq_m_ext_b_i),
      .irq_s_ext_b_i(irq_s_ext_b_i),
      .irq_m_timer_b_i(irq_m_timer_b_i),
      .irq_s_timer_b_i(irq_s_timer_b_i),
      .irq_m_soft_b_i(irq_m_soft_b_i),
      .irq_s_soft_b_i(irq_s_soft_b_i),
      .time_b_i(time_b_i),
      .fault_corrected_b_o(fault_corrected_b_o),
      .fault_corrected_ack_b_i(fault_corrected_ack_b_i),
      .fault_uncorrected_b_o(fault_uncorrected_b_o),
      .fault_uncorrected_ack_b_i(fault_uncorrected_ack_b_i),
      .fault_fatal_b_o(fault_fatal_b_o),
      .fault_fatal_ack_b_i(fault_fatal_ack_b_i),
      .safe_state_req_b_o(safe_state_req_b_o),
      .safe_state_gnt_b_i(safe_state_gnt_b_i)
  );

endmodule
