// elm_exu_bypass: E1 operand bypass of the integer ports of elm_exu.
// The operands read in I1 (e1_rs1_i, e1_rs2_i, registered by elm_exu) are replaced in E1 by a
// result bus of the cycle: a port write-back register by destination-tag compare, a load pipe
// (ld_wb_i, bus_i[NumAlu + p]) by a select registered in I1, so that neither the valid nor the
// tag of a load result is on the path into the ALUs and the multiplier's first stage.
// Load select: a load that wakes its consumers in M0 (cycle m, ld_wakeup_i) writes back in
// m + 3 (the LSU's M3 register), when a consumer selected on that wakeup is in E1; that
// consumer is in I1 in m + 2 and meets the wakeup there, two cycles delayed. A wakeup
// withdrawn in M2 (the load's cancel in m + 2) kills that consumer in E1, so a select whose
// load does not write back picks data only for a dead uop; a killed load's register has no
// live reader before it is allocated again.
// The address pipes and the store data (M0, the same distance from I1) select the load buses
// the same way from ld_wakeup_d2_o (elm_exu_mem).
// Latency: the select registers in I1 (enabled by the port's issue valid); E1 combinational.
module elm_exu_bypass
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned NumWb = Cfg.NumAlu + Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                                   clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Load wakeups (M0)
    input  elm_wakeup_t     [Cfg.NumAddrPipes-1:0] ld_wakeup_i,
    // I1: issue packets of the integer ports
    input  logic            [Cfg.NumAlu-1:0]       i1_valid_i,
    input  elm_uop_t        [Cfg.NumAlu-1:0]       i1_uop_i,
    // E1: uops (live, sources) and their register values read in I1
    input  logic            [Cfg.NumAlu-1:0]       e1_live_i,
    input  elm_uop_t        [Cfg.NumAlu-1:0]       e1_uop_i,
    input  logic            [Cfg.NumAlu-1:0][63:0] e1_rs1_i,
    input  logic            [Cfg.NumAlu-1:0][63:0] e1_rs2_i,
    // Result buses of the cycle: port write-back registers, then the load pipes
    input  elm_wb_t         [NumWb-1:0]            bus_i,
    // Bypassed operands; the load wakeups of two cycles before (the load selects of the
    // address pipes and the store data, elm_exu_mem)
    output logic            [Cfg.NumAlu-1:0][63:0] op1_o,
    output logic            [Cfg.NumAlu-1:0][63:0] op2_o,
    output elm_wakeup_t     [Cfg.NumAddrPipes-1:0] ld_wakeup_d2_o
);

  localparam int unsigned P = Cfg.NumAlu;
  localparam int unsigned A = Cfg.NumAddrPipes;

  function automatic logic [63:0] bypass_e1(input logic [A-1:0] ldsel, input elm_preg_t preg,
                                            input logic [63:0] rf_val);
    logic [63:0] v;
    logic [63:0] ld;
    v  = rf_val;
    ld = '0;
    for (int unsigned w = 0; w < P; w++) begin
      if (bus_i[w].valid && (bus_i[w].pdst == preg) && (preg != '0)) begin
        v = bus_i[w].data;
      end
    end
    for (int unsigned p = 0; p < A; p++) begin
      ld |= {64{ldsel[p]}} & bus_i[P+p].data;
    end
    return (ldsel != '0) ? ld : v;
  endfunction

  elm_wakeup_t [1:0][A-1:0]      lwk_q;       // load wakeups of the two cycles before
  logic     [P-1:0][1:0][A-1:0] i1_ldsel;    // rs1, rs2 from load pipe p
  logic     [P-1:0][1:0][A-1:0] e1_ldsel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lwk_q <= '0;
    end else begin
      lwk_q[0] <= ld_wakeup_i;
      lwk_q[1] <= lwk_q[0];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      for (int unsigned p = 0; p < A; p++) begin
        i1_ldsel[k][0][p] = lwk_q[1][p].valid && !lwk_q[1][p].fp &&
            (lwk_q[1][p].pdst == i1_uop_i[k].prs1) && (i1_uop_i[k].prs1 != '0);
        i1_ldsel[k][1][p] = lwk_q[1][p].valid && !lwk_q[1][p].fp &&
            (lwk_q[1][p].pdst == i1_uop_i[k].prs2) && (i1_uop_i[k].prs2 != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < P; k++) begin
      if (i1_valid_i[k]) begin
        e1_ldsel_q[k] <= i1_ldsel[k];
      end
    end
  end

  assign ld_wakeup_d2_o = lwk_q[1];

  for (genvar k = 0; k < P; k++) begin : gen_port
    assign op1_o[k] = bypass_e1(e1_ldsel_q[k][0], e1_uop_i[k].prs1, e1_rs1_i[k]);
    assign op2_o[k] = bypass_e1(e1_ldsel_q[k][1], e1_uop_i[k].prs2, e1_rs2_i[k]);
  end

  // Fields of the uops that the bypass does not use.
  logic unused_uops;
  assign unused_uops = (^i1_uop_i) ^ (^e1_uop_i);

`ifndef SYNTHESIS
  // The load select of I1 picks exactly the load bus that carries a used source of a live uop.
  for (genvar k = 0; k < P; k++) begin : gen_sva_ldsel
    for (genvar p = 0; p < A; p++) begin : gen_pipe
      a_ldsel_rs1 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (e1_live_i[k] && (e1_uop_i[k].rs1_type == RtInt) && (e1_uop_i[k].prs1 != '0)) |->
          (e1_ldsel_q[k][0][p] == (bus_i[P+p].valid && (bus_i[P+p].pdst == e1_uop_i[k].prs1))))
      else $error("elm_exu_bypass: load bypass select of rs1 (port %0d, pipe %0d) wrong", k, p);
      a_ldsel_rs2 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (e1_live_i[k] && (e1_uop_i[k].rs2_type == RtInt) && (e1_uop_i[k].prs2 != '0)) |->
          (e1_ldsel_q[k][1][p] == (bus_i[P+p].valid && (bus_i[P+p].pdst == e1_uop_i[k].prs2))))
      else $error("elm_exu_bypass: load bypass select of rs2 (port %0d, pipe %0d) wrong", k, p);
    end
  end
`endif

endmodule
