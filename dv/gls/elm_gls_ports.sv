// elm_gls_ports: the fields of the core's struct ports as separate signals, for the gate-level
// checks of dv/gls (the netlist has each struct port as one vector). AXI request fields and
// the control bits out, the AXI response assembled from its fields. Written in
// SystemVerilog with the package types; the gls targets convert it to plain Verilog with
// Yosys (read_slang) for Icarus, which does not read the package. Combinational, no clock.
// ctrl_o: every control output of the core, known after reset: [0] aw_valid, [1] w_valid,
// [2] b_ready, [3] ar_valid, [4] r_ready, [5] snoop ac_ready, [6] cr_valid, [7] cd_valid,
// [8] DMI req_ready, [9] DMI rsp_valid, [10] fault_corrected_o, [11] fault_uncorrected_o,
// [12] fault_fatal_o, [13] safe_state_req_o.
module elm_gls_ports
  import elm_pkg::*;
(
    // Core outputs (the netlist's vectors)
    input  elm_axi_req_t                axi_req_i,
    input  elm_snoop_rsp_t              snoop_rsp_i,
    input  elm_dmi_rsp_t                dmi_rsp_i,
    input  logic                        fault_corrected_i,
    input  logic                        fault_uncorrected_i,
    input  logic                        fault_fatal_i,
    input  logic                        safe_state_req_i,
    output logic [13:0]                 ctrl_o,
    // AXI request fields
    output logic [AxiIdW-1:0]           aw_id_o,
    output logic [AxiAddrW-1:0]         aw_addr_o,
    output logic [7:0]                  aw_len_o,
    output logic [2:0]                  aw_size_o,
    output logic [1:0]                  aw_burst_o,
    output logic [AxiDataW-1:0]         w_data_o,
    output logic [AxiStrbW-1:0]         w_strb_o,
    output logic                        w_last_o,
    output logic [AxiIdW-1:0]           ar_id_o,
    output logic [AxiAddrW-1:0]         ar_addr_o,
    output logic [7:0]                  ar_len_o,
    output logic [2:0]                  ar_size_o,
    output logic [1:0]                  ar_burst_o,
    // AXI response fields in, the core's response vector out
    input  logic                        aw_ready_i,
    input  logic                        w_ready_i,
    input  logic                        b_valid_i,
    input  logic [AxiIdW-1:0]           b_id_i,
    input  logic [1:0]                  b_resp_i,
    input  logic                        ar_ready_i,
    input  logic                        r_valid_i,
    input  logic [AxiIdW-1:0]           r_id_i,
    input  logic [AxiDataW-1:0]         r_data_i,
    input  logic [1:0]                  r_resp_i,
    input  logic                        r_last_i,
    output elm_axi_rsp_t                axi_rsp_o
);

  assign ctrl_o[0]  = axi_req_i.aw_valid;
  assign ctrl_o[1]  = axi_req_i.w_valid;
  assign ctrl_o[2]  = axi_req_i.b_ready;
  assign ctrl_o[3]  = axi_req_i.ar_valid;
  assign ctrl_o[4]  = axi_req_i.r_ready;
  assign ctrl_o[5]  = snoop_rsp_i.ac_ready;
  assign ctrl_o[6]  = snoop_rsp_i.cr_valid;
  assign ctrl_o[7]  = snoop_rsp_i.cd_valid;
  assign ctrl_o[8]  = dmi_rsp_i.req_ready;
  assign ctrl_o[9]  = dmi_rsp_i.rsp_valid;
  assign ctrl_o[10] = fault_corrected_i;
  assign ctrl_o[11] = fault_uncorrected_i;
  assign ctrl_o[12] = fault_fatal_i;
  assign ctrl_o[13] = safe_state_req_i;

  assign aw_id_o    = axi_req_i.aw.id;
  assign aw_addr_o  = axi_req_i.aw.addr;
  assign aw_len_o   = axi_req_i.aw.len;
  assign aw_size_o  = axi_req_i.aw.size;
  assign aw_burst_o = axi_req_i.aw.burst;
  assign w_data_o   = axi_req_i.w.data;
  assign w_strb_o   = axi_req_i.w.strb;
  assign w_last_o   = axi_req_i.w.last;
  assign ar_id_o    = axi_req_i.ar.id;
  assign ar_addr_o  = axi_req_i.ar.addr;
  assign ar_len_o   = axi_req_i.ar.len;
  assign ar_size_o  = axi_req_i.ar.size;
  assign ar_burst_o = axi_req_i.ar.burst;

  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready_i;
    axi_rsp_o.w_ready  = w_ready_i;
    axi_rsp_o.b_valid  = b_valid_i;
    axi_rsp_o.b.id     = b_id_i;
    axi_rsp_o.b.resp   = b_resp_i;
    axi_rsp_o.ar_ready = ar_ready_i;
    axi_rsp_o.r_valid  = r_valid_i;
    axi_rsp_o.r.id     = r_id_i;
    axi_rsp_o.r.data   = r_data_i;
    axi_rsp_o.r.resp   = r_resp_i;
    axi_rsp_o.r.last   = r_last_i;
  end

endmodule
