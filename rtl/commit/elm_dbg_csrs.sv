// elm_dbg_csrs: debug mode state and the debug CSRs of the hart (RISC-V Debug Specification,
// Core Debug Registers): dcsr, dpc, dscratch0, dscratch1, and the data CSRs 0x7B4 / 0x7B5
// that shadow the Debug Module's arg0 / arg1 (hartinfo.dataaccess 0). All of 0x7B0-0x7BF are
// accessible in debug mode only (illegal_o otherwise).
// dcsr: debugver 4, ebreakm/s/u, stepie, stopcount (reset 1), stoptime 0 (time_i is a
// platform timer outside the block), cause, mprven, nmip 0, step, prv (WARL: M, S, U).
// Entry (cmd_i.dbg_enter) writes dpc, cause and prv and sets debug mode; DRET (cmd_i.dret)
// clears it. Both take effect at the end of their cycle, like trap entry. dpc holds the whole
// 64-bit address (bit 0 zero, as mepc), also one beyond the pc width.
// Every register is reset (dpc and dscratch0/1 to 0): the debugger may read one before its
// first write. Latency: rdata_o and hit_o combinational from addr_i; writes at the next edge.
module elm_dbg_csrs
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;
(
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // CSR access (write already checked for legality by the CSR file)
    input  logic [CsrAddrW-1:0] addr_i,
    output logic                hit_o,       // addr_i is a debug CSR
    output logic                illegal_o,   // with hit_o: not in debug mode
    output logic [63:0]         rdata_o,
    input  logic                we_i,
    input  logic [63:0]         wdata_i,
    // Entry and DRET, privilege at entry
    input  elm_commit_cmd_t     cmd_i,
    input  priv_e               priv_i,
    // State
    output elm_dbg_state_t      state_o,
    // Debug Module data registers
    input  logic [1:0][63:0]    dm_data_i,
    output elm_dbg_data_wr_t    dm_data_wr_o
);

  logic           dmode_q;
  priv_e          prv_q;
  logic           step_q;
  logic           stepie_q;
  logic           stopcount_q;
  logic           mprven_q;
  logic           ebreakm_q;
  logic           ebreaks_q;
  logic           ebreaku_q;
  elm_dbg_cause_e cause_q;
  logic [63:1]    dpc_q;
  logic [63:0]    dscratch0_q;
  logic [63:0]    dscratch1_q;

  logic [63:0] dcsr;

  always_comb begin
    dcsr = '0;
    dcsr[DcsrDebugverLo+:4] = DcsrDebugver;
    dcsr[DcsrEbreakm] = ebreakm_q;
    dcsr[DcsrEbreaks] = ebreaks_q;
    dcsr[DcsrEbreaku] = ebreaku_q;
    dcsr[DcsrStepie] = stepie_q;
    dcsr[DcsrStopcount] = stopcount_q;
    dcsr[DcsrCauseLo+:3] = cause_q;
    dcsr[DcsrMprven] = mprven_q;
    dcsr[DcsrStep] = step_q;
    dcsr[DcsrPrvLo+:2] = prv_q;
  end

  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    unique case (addr_i)
      CsrDcsr:      rdata_o = dcsr;
      CsrDpc:       rdata_o = {dpc_q, 1'b0};
      CsrDscratch0: rdata_o = dscratch0_q;
      CsrDscratch1: rdata_o = dscratch1_q;
      CsrDdata0:    rdata_o = dm_data_i[0];
      CsrDdata1:    rdata_o = dm_data_i[1];
      default:      hit_o = 1'b0;
    endcase
  end

  assign illegal_o = !dmode_q;

  function automatic logic wr(logic [CsrAddrW-1:0] a);
    return we_i && (addr_i == a);
  endfunction

  // prv is WARL over M, S and U: the reserved value 2 becomes U.
  function automatic priv_e legal_prv(logic [1:0] p);
    return (p == 2'b10) ? PrivU : priv_e'(p);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dmode_q     <= 1'b0;
      prv_q       <= PrivM;
      step_q      <= 1'b0;
      stepie_q    <= 1'b0;
      stopcount_q <= 1'b1;
      mprven_q    <= 1'b0;
      ebreakm_q   <= 1'b0;
      ebreaks_q   <= 1'b0;
      ebreaku_q   <= 1'b0;
      cause_q     <= DbgCauseNone;
    end else begin
      if (wr(CsrDcsr)) begin
        prv_q       <= legal_prv(wdata_i[DcsrPrvLo+:2]);
        step_q      <= wdata_i[DcsrStep];
        stepie_q    <= wdata_i[DcsrStepie];
        stopcount_q <= wdata_i[DcsrStopcount];
        mprven_q    <= wdata_i[DcsrMprven];
        ebreakm_q   <= wdata_i[DcsrEbreakm];
        ebreaks_q   <= wdata_i[DcsrEbreaks];
        ebreaku_q   <= wdata_i[DcsrEbreaku];
      end
      if (cmd_i.dbg_enter) begin
        dmode_q <= 1'b1;
        prv_q   <= priv_i;
        cause_q <= cmd_i.dbg_cause;
      end else if (cmd_i.dret) begin
        dmode_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dpc_q       <= '0;
      dscratch0_q <= '0;
      dscratch1_q <= '0;
    end else begin
      if (cmd_i.dbg_enter) begin
        dpc_q <= cmd_i.epc[63:1];
      end else if (wr(CsrDpc)) begin
        dpc_q <= wdata_i[63:1];
      end
      if (wr(CsrDscratch0)) dscratch0_q <= wdata_i;
      if (wr(CsrDscratch1)) dscratch1_q <= wdata_i;
    end
  end

  assign dm_data_wr_o.valid = we_i && ((addr_i == CsrDdata0) || (addr_i == CsrDdata1));
  assign dm_data_wr_o.idx   = (addr_i == CsrDdata1);
  assign dm_data_wr_o.wdata = wdata_i;

  always_comb begin
    state_o           = '0;
    state_o.dmode     = dmode_q;
    state_o.prv       = prv_q;
    state_o.step      = step_q;
    state_o.stepie    = stepie_q;
    state_o.stopcount = stopcount_q;
    state_o.mprven    = mprven_q;
    state_o.ebreakm   = ebreakm_q;
    state_o.ebreaks   = ebreaks_q;
    state_o.ebreaku   = ebreaku_q;
    state_o.dpc       = {dpc_q, 1'b0};
  end

  // Bit 0 of cmd_i.epc is zero; the trap fields of cmd_i belong to the CSR file.
  logic unused_cmd;
  assign unused_cmd = ^{cmd_i.epc[0], cmd_i.trap, cmd_i.irq, cmd_i.to_s,
                        cmd_i.cause, cmd_i.tval, cmd_i.mret, cmd_i.sret, cmd_i.fp_dirty,
                        cmd_i.fflags, cmd_i.trig_hit, cmd_i.icount_step, cmd_i.icount_en};

`ifndef SYNTHESIS
  a_enter_not_in_dmode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_i.dbg_enter |-> !dmode_q)
  else $error("elm_dbg_csrs: debug mode entered while in debug mode");

  a_dret_in_dmode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_i.dret |-> dmode_q)
  else $error("elm_dbg_csrs: DRET outside debug mode");
`endif

endmodule
