// elm_exu_mem: M0 stage of the address pipes and the store-data port of elm_exu.
// I1 -> M0: each address-pipe packet registers its uop and the base register read in I1, the
// store-data packet its uop and the rs2 read. M0 (mem_issue_o, std_issue_o, to the LSU): the
// base and the store data are bypassed from every result bus of the cycle by tag (the port
// write-back registers and the load pipes); an FP store takes fp_std_data_i from the FP side
// instead. A uop is dropped in I1 and in M0 when the registered branch resolution kills it
// (br_kill_i, br_ckpt_i), on flush_i, or when its load speculation is cancelled (ldc_i against
// the mask of age three); the checkpoint cleared by a correct branch leaves its masks.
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
    input  logic                                             rst_ni,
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
    // M0: result buses of the cycle and the FP store data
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
    output elm_uop_t                                         sd_uop_o
);

  localparam int unsigned A = Cfg.NumAddrPipes;

  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    spec_hit = 1'b0;
    for (int unsigned p = 0; p < A; p++) begin
      spec_hit |= m[p*LdShadow+LdShadow-1] & ldc[p];
    end
  endfunction

  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    spec_age = '0;
    for (int unsigned p = 0; p < A; p++) begin
      for (int unsigned a = 1; a < LdShadow; a++) begin
        spec_age[p*LdShadow+a] = m[p*LdShadow+a-1];
      end
    end
  endfunction

  function automatic logic killed(input elm_br_mask_t m);
    return flush_i || (br_kill_i && m[br_ckpt_i]);
  endfunction

  function automatic logic [63:0] bypass(input elm_preg_t preg, input logic [63:0] rf_val);
    bypass = rf_val;
    for (int unsigned w = 0; w < NumWb; w++) begin
      if (bus_i[w].valid && (bus_i[w].pdst == preg) && (preg != '0)) begin
        bypass = bus_i[w].data;
      end
    end
  endfunction

  logic     [A-1:0]            m0_valid_q;
  elm_uop_t [A-1:0]            m0_uop_q;
  logic     [A-1:0][SpecW-1:0] m0_spec_q;
  logic     [A-1:0][63:0]      m0_base_q;
  logic                        sd_valid_q;
  elm_uop_t                    sd_uop_q;
  logic     [SpecW-1:0]        sd_spec_q;
  logic     [63:0]             sd_data_q;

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
      end
    end
    if (iss_std_valid_i) begin
      sd_uop_q         <= iss_std_uop_i;
      sd_uop_q.br_mask <= iss_std_uop_i.br_mask & ~br_clear_mask_i;
      sd_spec_q        <= spec_age(iss_std_spec_i);
      sd_data_q        <= std_i;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < A; p++) begin
      mem_issue_o[p].valid = m0_valid_q[p] && !killed(m0_uop_q[p].br_mask) &&
          !spec_hit(m0_spec_q[p], ldc_i);
      mem_issue_o[p].uop = m0_uop_q[p];
      mem_issue_o[p].uop.br_mask = m0_uop_q[p].br_mask & ~br_clear_mask_i;
      mem_issue_o[p].base = bypass(m0_uop_q[p].prs1, m0_base_q[p]);
    end
    std_issue_o.valid = sd_valid_q && !killed(sd_uop_q.br_mask) && !spec_hit(sd_spec_q, ldc_i);
    std_issue_o.stq_idx = sd_uop_q.stq_idx;
    std_issue_o.rob_idx = sd_uop_q.rob_idx;
    std_issue_o.br_mask = sd_uop_q.br_mask & ~br_clear_mask_i;
    std_issue_o.data = (sd_uop_q.rs2_type == RtFp) ? fp_std_data_i :
        bypass(sd_uop_q.prs2, sd_data_q);
  end

  assign m0_uop_o = m0_uop_q;
  assign sd_uop_o = sd_uop_q;

endmodule
