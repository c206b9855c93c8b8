// elm_commit_monitor_bind: binds elm_commit_monitor into every elm_core instance. Uses the
// hierarchical references u_commit.retire_o (retire slots), u_exu.u_int_rf.rf_q (integer
// physical register file), u_fp_exu.u_fp_rf.rf_q (FP physical register file), the CSR
// registers of u_commit.u_csr_file (priv_q, fflags_q, frm_q, the read views mstatus_rd and
// sstatus_rd, medeleg_q, mideleg_q, mie_q, mip_rd, mtvec_base/mtvec_vec, stvec_base/stvec_vec,
// mepc, sepc, mcounteren_q, scounteren_q, menvcfg_fiom_q, senvcfg_fiom_q, satp_mode_q,
// satp_asid_q, satp_ppn_q and its trap command cmd_i.trap; mscratch_q, sscratch_q, mcause_q,
// scause_q, mtval_q and stval_q of its u_trap_csrs), the PMP state u_commit.pmp_o, and
// the configuration fields Cfg.CommitWidth, Cfg.IntPhysRegs and Cfg.FpPhysRegs of the core's
// parameter. Compiled only into testbench builds.
module elm_commit_monitor_bind;
  bind elm_core elm_commit_monitor #(
      .CommitWidth(Cfg.CommitWidth),
      .IntPhysRegs(Cfg.IntPhysRegs),
      .FpPhysRegs(Cfg.FpPhysRegs),
      .retire_t(elm_pkg::elm_retire_t)
  ) u_mon (
      .clk_i       (clk_core),
      .rst_ni      (rst_ni),
      .hart_id_i   (hart_id_i),
      .retire_i    (u_commit.retire_o),
      .rf_i        (u_exu.u_int_rf.rf_q),
      .fp_rf_i     (u_fp_exu.u_fp_rf.rf_q),
      .priv_i      (u_commit.u_csr_file.priv_q),
      .fflags_i    (u_commit.u_csr_file.fflags_q),
      .frm_i       (u_commit.u_csr_file.frm_q),
      .mstatus_i   (u_commit.u_csr_file.mstatus_rd),
      .sstatus_i   (u_commit.u_csr_file.sstatus_rd),
      .medeleg_i   (64'(u_commit.u_csr_file.medeleg_q)),
      .mideleg_i   (64'(u_commit.u_csr_file.mideleg_q)),
      .mie_i       (64'(u_commit.u_csr_file.mie_q)),
      .mip_i       (64'(u_commit.u_csr_file.mip_rd)),
      .mtvec_i     ({u_commit.u_csr_file.mtvec_base[63:2], 1'b0, u_commit.u_csr_file.mtvec_vec}),
      .stvec_i     ({u_commit.u_csr_file.stvec_base[63:2], 1'b0, u_commit.u_csr_file.stvec_vec}),
      .mscratch_i  (u_commit.u_csr_file.u_trap_csrs.mscratch_q),
      .sscratch_i  (u_commit.u_csr_file.u_trap_csrs.sscratch_q),
      .mepc_i      (u_commit.u_csr_file.mepc),
      .sepc_i      (u_commit.u_csr_file.sepc),
      .mcause_i    (u_commit.u_csr_file.u_trap_csrs.mcause_q),
      .scause_i    (u_commit.u_csr_file.u_trap_csrs.scause_q),
      .mtval_i     (u_commit.u_csr_file.u_trap_csrs.mtval_q),
      .stval_i     (u_commit.u_csr_file.u_trap_csrs.stval_q),
      .mcounteren_i(64'(u_commit.u_csr_file.mcounteren_q)),
      .scounteren_i(64'(u_commit.u_csr_file.scounteren_q)),
      .menvcfg_i   (64'(u_commit.u_csr_file.menvcfg_fiom_q)),
      .senvcfg_i   (64'(u_commit.u_csr_file.senvcfg_fiom_q)),
      .satp_i      ({
        u_commit.u_csr_file.satp_mode_q,
        u_commit.u_csr_file.satp_asid_q,
        u_commit.u_csr_file.satp_ppn_q
      }),
      .pmp_i       (u_commit.pmp_o),
      .csr_trap_i  (u_commit.u_csr_file.cmd_i.trap)
  );
endmodule
