// elm_cov_trap: functional coverage of commit flushes, trap causes and privileges
// (testbench only). The commit unit decides in cycle t (the trap controller's command to the
// CSR file: trap, interrupt, cause, delegation, MRET, SRET) and flushes in t + 1; this module
// registers the command, the privilege of cycle t (before the trap takes effect) and ROB
// head slot 0 (special entries are handled there alone), and samples at the flush:
//   cp_reason   why the core flushed (exception, interrupt, MRET, SRET, ordering or snoop
//               refetch, FENCE.I, SFENCE.VMA, FENCE, CSR write, other serializing uop; a WFI
//               retires without a flush, decode gives it no flush_after, so it is cg_wfi's)
//   cp_exc_*    every exception cause per privilege the trap was taken from (instruction
//               address misaligned is left out: with the C extension every target is
//               2-byte aligned, so the specification's cause 0 cannot occur; instruction
//               page fault is left out for M: M-mode fetches are never translated)
//   cp_irq_*    every interrupt cause (16: platform bus error) per privilege
//   cp_target   the privilege the trap enters (M, or S when delegated)
//   x_*_target  each exception and interrupt cause taken from S and from U crossed with the
//               privilege it enters (delegated to S or not); a trap taken from M always
//               enters M (delegation does not apply to it), so M has no cross
// cg_wfi samples each WFI retirement (slot 0, alone) in the cycle after it: the core slept
// (wfi_sleep, no interrupt pending) or went on (an interrupt pending but not taken), and the
// privilege it retired in (M or S; WFI is illegal in U).
// Bound into elm_core by elm_cov_bind; reads elm_core's signals and the trap controller's
// command output of the commit unit.
module elm_cov_trap (
    // clock and core-domain reset
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // commit decision of the cycle, current privilege, ROB head slot 0
    input elm_commit_pkg::elm_commit_cmd_t      cmd_i,
    input elm_isa_pkg::priv_e                   priv_i,
    // only some fields of the command, the head entry and the flush are covered
    /* verilator lint_off UNUSEDSIGNAL */
    input elm_pkg::elm_rob_entry_t              head0_i,
    // commit flush (registered, the cycle after the decision)
    input elm_pkg::elm_flush_t                  flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // instructions retired this cycle, WFI sleep
    input logic                         [2:0]   retire_cnt_i,
    input logic                                 wfi_sleep_i
);
  import elm_isa_pkg::*;
  import elm_pkg::*;

  typedef enum logic [3:0] {
    RsnExc      = 4'd0,
    RsnIrq      = 4'd1,
    RsnMret     = 4'd2,
    RsnSret     = 4'd3,
    RsnRefetch  = 4'd4,
    RsnFenceI   = 4'd5,
    RsnSfence   = 4'd6,
    RsnFence    = 4'd7,
    RsnCsr      = 4'd8,
    RsnOther    = 4'd9
  } reason_e;

  // The 5.052 linter sees the sample arguments and unused members (option, __Vint)
  // inside the generated covergroup class: not signals of this module.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_trap with function sample (
      reason_e s_rsn, priv_e s_priv, logic [4:0] s_cause, bit s_to_s
  );
    cp_reason: coverpoint s_rsn {
      bins exception = {RsnExc};
      bins interrupt = {RsnIrq};
      bins mret = {RsnMret};
      bins sret = {RsnSret};
      bins refetch = {RsnRefetch};
      bins fence_i = {RsnFenceI};
      bins sfence_vma = {RsnSfence};
      bins fence = {RsnFence};
      bins csr_write = {RsnCsr};
      bins other_serializing = {RsnOther};
    }
    cp_exc_m: coverpoint s_cause iff ((s_rsn == RsnExc) && (s_priv == PrivM)) {
      bins instr_access = {ExcInstrAccess};
      bins illegal_instr = {ExcIllegalInstr};
      bins breakpoint = {ExcBreakpoint};
      bins load_misaligned = {ExcLoadMisaligned};
      bins load_access = {ExcLoadAccess};
      bins store_misaligned = {ExcStoreMisaligned};
      bins store_access = {ExcStoreAccess};
      bins ecall_m = {ExcEcallM};
      bins load_page = {ExcLoadPage};
      bins store_page = {ExcStorePage};
      bins hw_error = {ExcHwError};
    }
    cp_exc_s: coverpoint s_cause iff ((s_rsn == RsnExc) && (s_priv == PrivS)) {
      bins instr_access = {ExcInstrAccess};
      bins illegal_instr = {ExcIllegalInstr};
      bins breakpoint = {ExcBreakpoint};
      bins load_misaligned = {ExcLoadMisaligned};
      bins load_access = {ExcLoadAccess};
      bins store_misaligned = {ExcStoreMisaligned};
      bins store_access = {ExcStoreAccess};
      bins ecall_s = {ExcEcallS};
      bins instr_page = {ExcInstrPage};
      bins load_page = {ExcLoadPage};
      bins store_page = {ExcStorePage};
      bins hw_error = {ExcHwError};
    }
    cp_exc_u: coverpoint s_cause iff ((s_rsn == RsnExc) && (s_priv == PrivU)) {
      bins instr_access = {ExcInstrAccess};
      bins illegal_instr = {ExcIllegalInstr};
      bins breakpoint = {ExcBreakpoint};
      bins load_misaligned = {ExcLoadMisaligned};
      bins load_access = {ExcLoadAccess};
      bins store_misaligned = {ExcStoreMisaligned};
      bins store_access = {ExcStoreAccess};
      bins ecall_u = {ExcEcallU};
      bins instr_page = {ExcInstrPage};
      bins load_page = {ExcLoadPage};
      bins store_page = {ExcStorePage};
      bins hw_error = {ExcHwError};
    }
    cp_irq_m: coverpoint s_cause iff ((s_rsn == RsnIrq) && (s_priv == PrivM)) {
      bins s_soft = {IrqSSoft};
      bins m_soft = {IrqMSoft};
      bins s_timer = {IrqSTimer};
      bins m_timer = {IrqMTimer};
      bins s_ext = {IrqSExt};
      bins m_ext = {IrqMExt};
      bins bus_err = {IrqBusErr};
    }
    cp_irq_s: coverpoint s_cause iff ((s_rsn == RsnIrq) && (s_priv == PrivS)) {
      bins s_soft = {IrqSSoft};
      bins m_soft = {IrqMSoft};
      bins s_timer = {IrqSTimer};
      bins m_timer = {IrqMTimer};
      bins s_ext = {IrqSExt};
      bins m_ext = {IrqMExt};
      bins bus_err = {IrqBusErr};
    }
    cp_irq_u: coverpoint s_cause iff ((s_rsn == RsnIrq) && (s_priv == PrivU)) {
      bins s_soft = {IrqSSoft};
      bins m_soft = {IrqMSoft};
      bins s_timer = {IrqSTimer};
      bins m_timer = {IrqMTimer};
      bins s_ext = {IrqSExt};
      bins m_ext = {IrqMExt};
      bins bus_err = {IrqBusErr};
    }
    cp_target: coverpoint s_to_s iff ((s_rsn == RsnExc) || (s_rsn == RsnIrq)) {
      bins to_m = {1'b0}; bins to_s = {1'b1};
    }
    x_exc_s_target: cross cp_exc_s, cp_target;
    x_exc_u_target: cross cp_exc_u, cp_target;
    x_irq_s_target: cross cp_irq_s, cp_target;
    x_irq_u_target: cross cp_irq_u, cp_target;
  endgroup

  covergroup cg_wfi with function sample (bit s_slept, priv_e s_priv);
    cp_wfi: coverpoint s_slept {bins sleep = {1'b1}; bins no_sleep = {1'b0};}
    cp_wfi_priv: coverpoint s_priv {bins m = {PrivM}; bins s = {PrivS};}
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  cg_trap cg = new();
  cg_wfi cg_w = new();

  // registered copies of the decision cycle (only some fields are covered)
  /* verilator lint_off UNUSEDSIGNAL */
  elm_commit_pkg::elm_commit_cmd_t cmd_q;
  priv_e priv_q;
  elm_rob_entry_t head0_q;
  /* verilator lint_on UNUSEDSIGNAL */
  bit decided_q;
  bit wfi_ret_q;  // a WFI retired in the previous cycle

  initial begin
    decided_q = 1'b0;
    wfi_ret_q = 1'b0;
  end

  function automatic reason_e reason();
    if (cmd_q.trap) return cmd_q.irq ? RsnIrq : RsnExc;
    if (cmd_q.mret) return RsnMret;
    if (cmd_q.sret) return RsnSret;
    if (head0_q.refetch) return RsnRefetch;
    if (head0_q.sys == SysFenceI) return RsnFenceI;
    if (head0_q.sys == SysSfence) return RsnSfence;
    if (head0_q.sys == SysFence) return RsnFence;
    if (head0_q.is_csr) return RsnCsr;
    return RsnOther;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
      wfi_ret_q <= 1'b0;
    end else begin
      if (flush_i.valid && decided_q) begin
        cg.sample(reason(), priv_q, cmd_q.cause, cmd_q.to_s);
      end
      if (wfi_ret_q) begin
        cg_w.sample(wfi_sleep_i, priv_q);
      end
      wfi_ret_q <= (retire_cnt_i != '0) && (head0_i.sys == SysWfi);
      cmd_q <= cmd_i;
      priv_q <= priv_i;
      head0_q <= head0_i;
      decided_q <= 1'b1;
    end
  end
endmodule
