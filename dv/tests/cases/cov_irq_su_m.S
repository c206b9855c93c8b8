/*
 * cov_irq_su_m.S - the S-level interrupts (software, timer, external) taken from S-mode and
 * from U-mode to M-mode, not delegated.
 *
 * Directed test for the trap covergroup of the test plan (x_irq_s_target, x_irq_u_target:
 * SSIP, STIP and SEIP entering M). An interrupt that is not delegated is always enabled below
 * M; in M it needs mstatus.MIE. Each MRET sets MPIE and copies it into MIE, so after the
 * return of a service call M-mode runs with MIE set and a pending interrupt would be taken in
 * M at once. Here, before each case, M-mode clears MIE and MPIE, makes the interrupt pending
 * and enabled (mie and mip, written by M-mode), and enters S (or U) with MRET at a label
 * that jumps to itself: the interrupt is taken there, from S (or U), and the handler, which
 * records mcause, mepc and mstatus.MPP, clears the software bits of mip and mie and resumes
 * in M-mode at the case's check (MPIE and so MIE stay clear).
 * Spike compares every retired instruction; the program checks the trap count, each cause,
 * epc and MPP.
 * M handler: s7 count, s8 mcause, s9 mepc, s10 MPP; resumes in M-mode at s6.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define MSTATUS_MPIE  0x80
#define IRQ_SW_BITS   0x222
#define IRQ_FLAG      (1 << 63)

/* One case: interrupt `bit` (cause `cause`) pending at the MRET to label `lbl` with
 * MPP = `mpp`; checks with failure codes from `k` */
#define IRQ_FROM(bit, cause, mpp, lbl, k) \
  li    t0, MSTATUS_MIE | MSTATUS_MPIE;   \
  csrc  mstatus, t0;                      \
  la    s6, 2f;                           \
  li    t0, bit;                          \
  csrw  mie, t0;                          \
  csrs  mip, t0;                          \
  li    t0, MSTATUS_MPP;                  \
  csrc  mstatus, t0;                      \
  li    t0, mpp;                          \
  csrs  mstatus, t0;                      \
  la    t0, lbl;                          \
  csrw  mepc, t0;                         \
  mret;                                   \
lbl:                                      \
  j     lbl;                              \
2:                                        \
  li    t1, IRQ_FLAG | cause;             \
  CHECK_REG(s8, t1, k);                   \
  CHECK(s10, mpp, k + 1);                 \
  la    t1, lbl;                          \
  CHECK_REG(s9, t1, k + 2)

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  csrw  medeleg, zero
  csrw  mideleg, zero
  csrw  mie, zero
  /* PMP entry 0: NAPOT over everything, RWX (S and U need one) */
  PMP_ALLOW_ALL

  /* from S */
  IRQ_FROM(0x2, 1, MSTATUS_MPP_S, s_ssip, 10)
  IRQ_FROM(0x20, 5, MSTATUS_MPP_S, s_stip, 20)
  IRQ_FROM(0x200, 9, MSTATUS_MPP_S, s_seip, 30)
  /* from U */
  IRQ_FROM(0x2, 1, 0, u_ssip, 40)
  IRQ_FROM(0x20, 5, 0, u_stip, 50)
  IRQ_FROM(0x200, 9, 0, u_seip, 60)
  CHECK(s7, 6, 70)
  TEST_PASS

/* ---------------------------------------------------------------------------------------
 * M-mode handler: interrupts only
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  s8, mcause
  bgez  s8, m_exc
  addi  s7, s7, 1
  csrr  s9, mepc
  csrr  s10, mstatus
  li    t3, MSTATUS_MPP
  and   s10, s10, t3
  li    t3, IRQ_SW_BITS
  csrc  mip, t3
  csrw  mie, zero
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3           /* resume in M at s6 */
  csrw  mepc, s6
  mret
m_exc:
  TEST_FAIL(80)               /* no exception is expected */
