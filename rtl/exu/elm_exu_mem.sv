// elm_exu_mem: M0 stage of the address pipes and the store-data port of elm_exu.
// I1 -> M0: each address-pipe packet registers its uop and the base register read in I1, the
// store-data packet its uop and the rs2 read. M0 (mem_issue_o, std_issue_o, to the LSU): the
// base and the store data are bypassed from every result bus of the cycle: the port
// write-back registers by tag, the load pipes by a select registered in I1 from the load
// wakeups of two cycles before (ld_wakeup_d2_i; as for E1 in elm_exu_bypass, a consumer in M0
// meets its load on ld_wb_i), so that the valid and tag of ld_wb_i do not gate the base into
// the LSU's address add; an FP store takes fp_std_data_i from the FP side instead. A uop is
// dropped in I1 when the registered branch resolution kills it (br_kill_i, br_ckpt_i) or on
// flush_i, and in I1 and M0 when its load speculation is cancelled (ldc_i against the mask of
// age three); the checkpoint cleared by a correct branch leaves its masks. The address-pipe
// valid of M0 (mem_issue_o) is not killed by the resolution or the flush of the M0 cycle:
// the LSU kills its M0 access itself, and its load wakeup must not wait for the kill
// (elm_lsu_pipe); m0_live_o is the valid with that kill (ECC check of the base). The store
// data (std_issue_o) keeps the kill.
// Latency: one cycle from I1 to M0. No handshake: the LSU takes every M0 uop.
module elm_exu_mem
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned SpecW = LdShadow * Cfg.NumAddrPipes,
    localparam int unsigned NumWb = Cfg.NumAlu + Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                             clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // I1: address-pipe packets and their base register values
    input  logic            [Cfg.NumAddrPipes-1:0]           iss_mem_valid_i,
    input  elm_uop_t        [Cfg.NumAddrPipes-1:0]           iss_mem_uop_i,
    input  logic            [Cfg.NumAddrPipes-1:0][SpecW-1:0] iss_mem_spec_i,
    input  logic            [Cfg.NumAddrPipes-1:0][63:0]     base_i,
    // I1: store-data packet and its rs2 value
    input  logic                                             iss_std_valid_i,
    input  elm_uop_t                                         iss_std_uop_i,
    input  logic            [SpecW-1:0]                      iss_std_spec_i,
    input  logic            [63:0]                           std_i,
    // I1: load wakeups of two cycles before; M0: result buses of the cycle, FP store data
    input  elm_wakeup_t     [Cfg.NumAddrPipes-1:0]           ld_wakeup_d2_i,
    input  elm_wb_t         [NumWb-1:0]                      bus_i,
    input  logic            [63:0]                           fp_std_data_i,
    // Registered branch resolution (kill, checkpoint, correct-branch clear), flush, cancels
    input  logic                                             br_kill_i,
    input  elm_ckpt_t                                        br_ckpt_i,
    input  elm_br_mask_t                                     br_clear_mask_i,
    input  logic                                             flush_i,
    input  logic            [Cfg.NumAddrPipes-1:0]           ldc_i,
    // M0 to the LSU, and the M0 uops (register-file ECC check of their operands)
    output elm_mem_issue_t  [Cfg.NumAddrPipes-1:0]           mem_issue_o,
    output elm_std_issue_t                                   std_issue_o,
    output elm_uop_t        [Cfg.NumAddrPipes-1:0]           m0_uop_o,
    output logic            [Cfg.NumAddrPipes-1:0]           m0_live_o,
    output elm_uop_t                                         sd_uop_o
);

  localparam int unsigned A = Cfg.NumAddrPipes;

  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  // Load-speculation mask helpers of elm_pkg at this module's mask width
  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    return SpecW'(elm_spec_age(elm_spec_t'(m)));
  endfunction

  function automatic logic killed(input elm_br_mask_t m);
    return flush_i || (br_kill_i && m[br_ckpt_i]);
  endfunction

  // Port write-back buses by tag, load buses by the select of I1 (one bit per load pipe)
  function automatic logic [63:0] bypass(input logic [A-1:0] ldsel, input elm_preg_t preg,
                                         input logic [63:0] rf_val);
    logic [63:0] v;
    logic [63:0] ld;
    v  = rf_val;
    ld = '0;
    for (int unsigned w = 0; w < Cfg.NumAlu; w++) begin
      if (bus_i[w].valid && (bus_i[w].pdst == preg) && (preg != '0)) begin
        v = bus_i[w].data;
      end
    end
    for (int unsigned p = 0; p < A; p++) begin
      ld |= {64{ldsel[p]}} & bus_i[Cfg.NumAlu+p].data;
    end
    return (ldsel != '0) ? ld : v;
  endfunction

  // The load pipe q carries preg in the M0 cycle of a uop that reads preg in I1 now.
  function automatic logic [A-1:0] ld_select(input elm_preg_t preg);
    for (int unsigned q = 0; q < A; q++) begin
      ld_select[q] = ld_wakeup_d2_i[q].valid && !ld_wakeup_d2_i[q].fp &&
          (ld_wakeup_d2_i[q].pdst == preg) && (preg != '0);
    end
  endfunction

  logic     [A-1:0]            m0_valid_q;
  elm_uop_t [A-1:0]            m0_uop_q;
  logic     [A-1:0][SpecW-1:0] m0_spec_q;
  logic     [A-1:0][63:0]      m0_base_q;
  logic     [A-1:0][A-1:0]     m0_ldsel_q;  // base from load pipe q
  logic                        sd_valid_q;
  elm_uop_t                    sd_uop_q;
  logic     [SpecW-1:0]        sd_spec_q;
  logic     [63:0]             sd_data_q;
  logic     [A-1:0]            sd_ldsel_q;  // store data from load pipe q

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m0_valid_q <= '0;
      sd_valid_q <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < A; p++) begin
        m0_valid_q[p] <= iss_mem_valid_i[p] && !killed(iss_mem_uop_i[p].br_mask) &&
            !spec_hit(iss_mem_spec_i[p], ldc_i);
      end
      sd_valid_q <= iss_std_valid_i && !killed(
          iss_std_uop_i.br_mask
      ) && !spec_hit(
          iss_std_spec_i, ldc_i
      );
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < A; p++) begin
      if (iss_mem_valid_i[p]) begin
        m0_uop_q[p]         <= iss_mem_uop_i[p];
        m0_uop_q[p].br_mask <= iss_mem_uop_i[p].br_mask & ~br_clear_mask_i;
        m0_spec_q[p]        <= spec_age(iss_mem_spec_i[p]);
        m0_base_q[p]        <= base_i[p];
        m0_ldsel_q[p]       <= ld_select(iss_mem_uop_i[p].prs1);
      end
    end
    if (iss_std_valid_i) begin
      sd_uop_q         <= iss_std_uop_i;
      sd_uop_q.br_mask <= iss_std_uop_i.br_mask & ~br_clear_mask_i;
      sd_spec_q        <= spec_age(iss_std_spec_i);
      sd_data_q        <= std_i;
      sd_ldsel_q       <= ld_select(iss_std_uop_i.prs2);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < A; p++) begin
      mem_issue_o[p].valid = m0_valid_q[p] && !spec_hit(m0_spec_q[p], ldc_i);
      m0_live_o[p] = mem_issue_o[p].valid && !killed(m0_uop_q[p].br_mask);
      mem_issue_o[p].uop = m0_uop_q[p];
      mem_issue_o[p].uop.br_mask = m0_uop_q[p].br_mask & ~br_clear_mask_i;
      mem_issue_o[p].base = bypass(m0_ldsel_q[p], m0_uop_q[p].prs1, m0_base_q[p]);
    end
    std_issue_o.valid = sd_valid_q && !killed(sd_uop_q.br_mask) && !spec_hit(sd_spec_q, ldc_i);
    std_issue_o.stq_idx = sd_uop_q.stq_idx;
    std_issue_o.rob_idx = sd_uop_q.rob_idx;
    std_issue_o.br_mask = sd_uop_q.br_mask & ~br_clear_mask_i;
    std_issue_o.data = (sd_uop_q.rs2_type == RtFp) ? fp_std_data_i :
        bypass(sd_ldsel_q, sd_uop_q.prs2, sd_data_q);
  end

  assign m0_uop_o = m0_uop_q;
  assign sd_uop_o = sd_uop_q;

`ifndef SYNTHESIS
  // The load select of I1 picks exactly the load bus that carries the base or the integer
  // store data of a uop that leaves M0.
  for (genvar p = 0; p < A; p++) begin : gen_sva_pipe
    for (genvar q = 0; q < A; q++) begin : gen_ld
      a_base_ldsel :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (m0_live_o[p] && (m0_uop_q[p].rs1_type == RtInt) &&
           (m0_uop_q[p].prs1 != '0)) |->
          (m0_ldsel_q[p][q] == (bus_i[Cfg.NumAlu+q].valid &&
                                (bus_i[Cfg.NumAlu+q].pdst == m0_uop_q[p].prs1))))
      else $error("elm_exu_mem: load select of the base (pipe %0d, load pipe %0d) wrong", p, q);
    end
  end
  for (genvar q = 0; q < A; q++) begin : gen_sva_std
    a_std_ldsel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (std_issue_o.valid && (sd_uop_q.rs2_type == RtInt) && (sd_uop_q.prs2 != '0)) |->
        (sd_ldsel_q[q] == (bus_i[Cfg.NumAlu+q].valid &&
                           (bus_i[Cfg.NumAlu+q].pdst == sd_uop_q.prs2))))
    else $error("elm_exu_mem: load select of the store data (load pipe %0d) wrong", q);
  end
`endif

endmodule
