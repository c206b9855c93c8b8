// elm_trap_vec: trap vector of the trap controller. The target of a trap entry is the tvec
// base of the mode it enters (mtvec, or stvec when delegated), plus 4 * cause for an interrupt
// in vectored mode. Full width: a vector beyond PcW bits is entered, and its fetch faults
// (fits_o low). The interrupt vectors depend on registers only (the tvec CSRs and the
// registered interrupt candidate), so their adders and fit checks are off the path of the
// trap decision, which only selects (irq_i, to_s_i).
// Latency: combinational.
module elm_trap_vec
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;
(
    // CSR state (mtvec, stvec) and the registered interrupt candidate's cause
    input  elm_trap_csr_t csr_i,
    input  logic [4:0]    irq_cause_i,
    // The trap of this cycle: an interrupt, delegated to S
    input  logic          irq_i,
    input  logic          to_s_i,
    // Trap target and whether it fits in PcW bits
    output logic [63:0]   target_o,
    output logic          fits_o
);

  logic [63:0] m_irq_vec;
  logic [63:0] s_irq_vec;
  logic        m_irq_vec_fits;
  logic        s_irq_vec_fits;
  logic        m_exc_vec_fits;
  logic        s_exc_vec_fits;

  assign m_irq_vec = csr_i.mtvec_base +
      (csr_i.mtvec_vec ? 64'({irq_cause_i, 2'b00}) : 64'd0);
  assign s_irq_vec = csr_i.stvec_base +
      (csr_i.stvec_vec ? 64'({irq_cause_i, 2'b00}) : 64'd0);
  assign m_irq_vec_fits = elm_pc_fits(m_irq_vec);
  assign s_irq_vec_fits = elm_pc_fits(s_irq_vec);
  assign m_exc_vec_fits = elm_pc_fits(csr_i.mtvec_base);
  assign s_exc_vec_fits = elm_pc_fits(csr_i.stvec_base);

  always_comb begin
    if (irq_i) begin
      target_o = to_s_i ? s_irq_vec : m_irq_vec;
      fits_o   = to_s_i ? s_irq_vec_fits : m_irq_vec_fits;
    end else begin
      target_o = to_s_i ? csr_i.stvec_base : csr_i.mtvec_base;
      fits_o   = to_s_i ? s_exc_vec_fits : m_exc_vec_fits;
    end
  end

  // Only the tvec fields of the CSR state are used here.
  logic unused_csr;
  assign unused_csr = ^csr_i;

endmodule
