// elm_irq_sel: interrupt selection of the trap controller. From the pending and enabled
// interrupts (csr_i.irq_pend = mip & mie), the delegation and the privilege mode it picks the
// interrupt to take: M-level (not delegated) interrupts first, in the order MEI, MSI, MTI, SEI,
// SSI, STI, bus error (16); M-level ones are enabled below M or with mstatus.MIE, delegated
// ones below S or in S with mstatus.SIE.
// Latency: cand_o and any_o are registered (one cycle). Every change of priv, mstatus, mie or
// mideleg is followed by a flush cycle or covered by the trap controller's CSR block, so the
// one-cycle-old candidate is never stale when it is used.
module elm_irq_sel
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;
(
    // Clock and reset
    input  logic          clk_i,
    input  logic          rst_ni,
    // CSR state: privilege, interrupt enables, delegation and pending interrupts
    input  elm_trap_csr_t csr_i,
    // Registered selection: the interrupt to take, and any pending interrupt (WFI wake-up)
    output elm_irq_cand_t cand_o,
    output logic          any_o
);

  localparam int unsigned NumPrio = 7;
  localparam logic [4:0] IrqPrio[NumPrio] = '{
      5'(IrqMExt),
      5'(IrqMSoft),
      5'(IrqMTimer),
      5'(IrqSExt),
      5'(IrqSSoft),
      5'(IrqSTimer),
      5'(IrqBusErr)
  };

  elm_irq_cand_t cand_d;
  elm_irq_cand_t cand_q;
  logic          any_q;

  always_comb begin
    logic [IrqW-1:0] m_pend;
    logic [IrqW-1:0] s_pend;
    logic            m_en;
    logic            s_en;
    m_pend = csr_i.irq_pend & ~csr_i.mideleg;
    s_pend = csr_i.irq_pend & csr_i.mideleg;
    m_en   = (csr_i.priv != PrivM) || csr_i.mie;
    s_en   = (csr_i.priv == PrivU) || ((csr_i.priv == PrivS) && csr_i.sie);
    cand_d = '0;
    for (int i = NumPrio - 1; i >= 0; i--) begin
      if (s_en && s_pend[IrqPrio[i]]) begin
        cand_d = '{valid: 1'b1, to_s: 1'b1, cause: IrqPrio[i]};
      end
    end
    if (m_en && (m_pend != '0)) begin
      for (int i = NumPrio - 1; i >= 0; i--) begin
        if (m_pend[IrqPrio[i]]) begin
          cand_d = '{valid: 1'b1, to_s: 1'b0, cause: IrqPrio[i]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
      any_q  <= 1'b0;
    end else begin
      cand_q <= cand_d;
      any_q  <= (csr_i.irq_pend != '0);
    end
  end

  assign cand_o = cand_q;
  assign any_o  = any_q;

  // Only the interrupt fields of the CSR state are used here.
  logic unused_csr;
  assign unused_csr = ^{csr_i.tw, csr_i.tsr, csr_i.tvm, csr_i.medeleg, csr_i.fetch_sv39,
                        csr_i.mtvec_base, csr_i.mtvec_vec, csr_i.stvec_base, csr_i.stvec_vec,
                        csr_i.mepc, csr_i.sepc, csr_i.dbg, csr_i.trig, csr_i.trig_m_en};

`ifndef SYNTHESIS
  a_cand_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_o.valid |-> any_o)
  else $error("elm_irq_sel: interrupt selected without a pending interrupt");
`endif

endmodule
