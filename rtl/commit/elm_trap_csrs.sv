// elm_trap_csrs: trap setup and trap handling CSRs of M- and S-mode inside elm_csr_file:
// mtvec, stvec, mscratch, sscratch, mepc, sepc, mcause, scause, mtval and stval.
// A trap entry (cmd_i.trap) writes epc, cause and tval of the mode it enters (cmd_i.to_s)
// and wins over a CSR write of the same register (the trap controller never lets both
// happen in one cycle). mepc and sepc do not store bit 0; mcause and scause keep every value
// written (WLRL); the tvec MODE field keeps bit 0 only (direct or vectored).
// Every register is reset to 0 (software and the debugger may read one before its first
// write; in the lockstep top both copies must read the same value).
// Latency: rdata_o and the trap state outputs are combinational from the registers; writes
// and trap entries take effect at the next edge. Access checks belong to elm_csr_file.
module elm_trap_csrs
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;
(
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // CSR read port
    input  logic [CsrAddrW-1:0] raddr_i,
    output logic                hit_o,        // raddr_i is one of these CSRs
    output logic [63:0]         rdata_o,
    // CSR write port (already checked for legality)
    input  logic                we_i,
    input  logic [CsrAddrW-1:0] waddr_i,
    input  logic [63:0]         wdata_i,
    // Trap entry from the trap controller
    input  elm_commit_cmd_t     cmd_i,
    // Trap state toward the trap controller
    output logic [63:0]         mtvec_base_o,
    output logic                mtvec_vec_o,
    output logic [63:0]         stvec_base_o,
    output logic                stvec_vec_o,
    output logic [63:0]         mepc_o,
    output logic [63:0]         sepc_o
);

  // ---------------------------------------------------------------------------------------
  // State (reset to 0)
  // ---------------------------------------------------------------------------------------
  logic [63:2] mtvec_base_q;
  logic        mtvec_vec_q;
  logic [63:2] stvec_base_q;
  logic        stvec_vec_q;
  logic [63:0] mscratch_q;
  logic [63:0] sscratch_q;
  logic [63:1] mepc_q;
  logic [63:1] sepc_q;
  logic [63:0] mcause_q;
  logic [63:0] scause_q;
  logic [63:0] mtval_q;
  logic [63:0] stval_q;

  // ---------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------
  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    unique case (raddr_i)
      CsrStvec:    rdata_o = {stvec_base_q, 1'b0, stvec_vec_q};
      CsrSscratch: rdata_o = sscratch_q;
      CsrSepc:     rdata_o = {sepc_q, 1'b0};
      CsrScause:   rdata_o = scause_q;
      CsrStval:    rdata_o = stval_q;
      CsrMtvec:    rdata_o = {mtvec_base_q, 1'b0, mtvec_vec_q};
      CsrMscratch: rdata_o = mscratch_q;
      CsrMepc:     rdata_o = {mepc_q, 1'b0};
      CsrMcause:   rdata_o = mcause_q;
      CsrMtval:    rdata_o = mtval_q;
      default:     hit_o = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Write and trap entry
  // ---------------------------------------------------------------------------------------
  function automatic logic wr(csr_addr_e a);
    return we_i && (waddr_i == a);
  endfunction

  logic        trap_m;
  logic        trap_s;
  logic [63:0] trap_cause;  // cause value of a trap entry
  logic [63:0] epc_sext;

  assign trap_m     = cmd_i.trap && !cmd_i.to_s;
  assign trap_s     = cmd_i.trap && cmd_i.to_s;
  assign trap_cause = {cmd_i.irq, 58'd0, cmd_i.cause};
  assign epc_sext   = cmd_i.epc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtvec_base_q <= '0;
      mtvec_vec_q  <= 1'b0;
      stvec_base_q <= '0;
      stvec_vec_q  <= 1'b0;
      mscratch_q   <= '0;
      sscratch_q   <= '0;
      mepc_q       <= '0;
      sepc_q       <= '0;
      mcause_q     <= '0;
      scause_q     <= '0;
      mtval_q      <= '0;
      stval_q      <= '0;
    end else begin
      if (wr(CsrMtvec)) begin
        mtvec_base_q <= wdata_i[63:2];
        mtvec_vec_q  <= wdata_i[0];
      end
      if (wr(CsrStvec)) begin
        stvec_base_q <= wdata_i[63:2];
        stvec_vec_q  <= wdata_i[0];
      end
      if (wr(CsrMscratch)) mscratch_q <= wdata_i;
      if (wr(CsrSscratch)) sscratch_q <= wdata_i;
      if (trap_m) begin
        mepc_q   <= epc_sext[63:1];
        mcause_q <= trap_cause;
        mtval_q  <= cmd_i.tval;
      end else begin
        if (wr(CsrMepc)) mepc_q <= wdata_i[63:1];
        if (wr(CsrMcause)) mcause_q <= wdata_i;
        if (wr(CsrMtval)) mtval_q <= wdata_i;
      end
      if (trap_s) begin
        sepc_q   <= epc_sext[63:1];
        scause_q <= trap_cause;
        stval_q  <= cmd_i.tval;
      end else begin
        if (wr(CsrSepc)) sepc_q <= wdata_i[63:1];
        if (wr(CsrScause)) scause_q <= wdata_i;
        if (wr(CsrStval)) stval_q <= wdata_i;
      end
    end
  end

  assign mtvec_base_o = {mtvec_base_q, 2'b00};
  assign mtvec_vec_o  = mtvec_vec_q;
  assign stvec_base_o = {stvec_base_q, 2'b00};
  assign stvec_vec_o  = stvec_vec_q;
  assign mepc_o       = {mepc_q, 1'b0};
  assign sepc_o       = {sepc_q, 1'b0};

  // epc bit 0 is zero (mepc and sepc do not store it); the other fields of cmd_i belong to
  // elm_csr_file and the trap controller.
  logic unused_cmd;
  assign unused_cmd = ^{epc_sext[0], cmd_i};

`ifndef SYNTHESIS
  a_no_write_with_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !cmd_i.trap)
  else $error("elm_trap_csrs: CSR write in the cycle of a trap entry");
`endif

endmodule
