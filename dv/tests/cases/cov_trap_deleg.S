/*
 * cov_trap_deleg.S - traps delegated to S: the hardware error (cause 19, uncorrectable
 * register-file error) taken from S-mode and from U-mode with medeleg bit 19 set, and an
 * ECALL from S-mode with medeleg bit 9 set.
 *
 * Directed test for the trap covergroup of the test plan (x_exc_s_target and x_exc_u_target:
 * cause 19 entering S, ECALL from S entering S). Run with  --no-spike +safety_allow_faults
 * +safety_expect_uncorrected  (Spike has no safety CSRs and no cause 19; the program checks
 * itself, the testbench checks the fault outputs.)
 * The injection is that of cov_hwerr_su: M-mode arms a one-shot double-bit flip (bits 9 and
 * 10) of the next integer register-file write, then 64 NOPs and MRET (its wrong path a jump
 * to itself) to a loop in S-mode (then U-mode) whose first write is an LI read by an
 * instruction that also waits for a divide. With medeleg bit 19 set the error enters the
 * S-mode handler, which records scause, sepc and sstatus.SPP and returns to M-mode with a
 * service call. A squashed wrong-path write may take the injection instead: the loop runs
 * eight times and returns to M, which arms again, up to eight times.
 * Then medeleg bit 9: an ECALL in S-mode enters the S-mode handler (scause 9), which records
 * it and returns to M-mode with a service call.
 * Service call: a trap to M-mode with a7 = 1 (an ECALL from U, or from S while bit 9 is
 * clear; from the S-mode handler an M-level CSR read, an illegal instruction, as ECALL from
 * S is then delegated): back to M-mode at the address in a0.
 * Checks: one cause-19 trap in S per mode, SPP = S, then U, sepc inside the loop; the error
 * record of the register file has severity uncorrected; after the records are cleared the
 * injection is disarmed; one ECALL trap in S with scause 9, SPP = S and sepc at the ECALL.
 * S handler: s7 count, s8 scause, s9 sepc, s10 SPP, resumes in M-mode at s6.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define INJ_CTL       (INJ_ARM | INJ_ANY | INJ_DBL | (9 << 8))
#define CAUSE_ECALL_S 9
#define DELEG_HW_ERR  (1 << CAUSE_HW_ERR)
#define DELEG_ECALL_S (1 << CAUSE_ECALL_S)
#define TRIES         8
#define LOOPS         8

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  li    a7, 0
  li    s10, 100
  li    s11, 7                /* divu: 14 */
  li    t0, DELEG_HW_ERR
  csrw  medeleg, t0
  csrw  mideleg, zero
  la    t0, s_trap_vector
  csrw  stvec, t0
  /* PMP entry 0: NAPOT over everything, RWX (S and U need one) */
  PMP_ALLOW_ALL
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0

  /* ---- from S ---- */
  la    s6, s_recover
  li    s5, TRIES
s_try:
  RF_ARM_AND_ENTER(s_loop, MSTATUS_MPP_S, LOOPS, INJ_CTL)
  RF_READ_LOOP(s_loop, s_retry)
s_loop_end:
s_retry:
  addi  s5, s5, -1
  bnez  s5, s_try
  TEST_FAIL(10)               /* no cause 19 from S */
s_recover:
  RF_REWRITE
  CHECK(s7, 1, 11)
  CHECK(s8, CAUSE_HW_ERR, 12)
  CHECK(s10, SSTATUS_SPP, 13)
  la    t0, s_loop
  la    t1, s_loop_end
  bltu  s9, t0, fail_epc
  bgeu  s9, t1, fail_epc
  call  check_record

  /* ---- from U ---- */
  la    s6, u_recover
  li    s5, TRIES
u_try:
  RF_ARM_AND_ENTER(u_loop, 0, LOOPS, INJ_CTL)
  RF_READ_LOOP(u_loop, u_retry)
u_loop_end:
u_retry:
  addi  s5, s5, -1
  bnez  s5, u_try
  TEST_FAIL(20)               /* no cause 19 from U */
u_recover:
  RF_REWRITE
  CHECK(s7, 2, 21)
  CHECK(s8, CAUSE_HW_ERR, 22)
  CHECK(s10, 0, 23)
  la    t0, u_loop
  la    t1, u_loop_end
  bltu  s9, t0, fail_epc
  bgeu  s9, t1, fail_epc
  call  check_record

  /* ---- ECALL from S, delegated ---- */
  li    t0, DELEG_ECALL_S
  csrs  medeleg, t0
  la    s6, e_recover
  MRET_TO_S(s_ecall)
s_ecall:
  ecall
  TEST_FAIL(60)               /* the ECALL returned */
e_recover:
  CHECK(s7, 3, 61)
  CHECK(s8, CAUSE_ECALL_S, 62)
  CHECK(s10, SSTATUS_SPP, 63)
  la    t0, s_ecall
  bne   s9, t0, fail_epc
  csrw  medeleg, zero
  TEST_PASS

fail_epc:
  TEST_FAIL(30)               /* mepc outside the loop */

/* The register file's error record: present, severity uncorrected; then clear all records
 * and check that nothing is left armed. Clobbers t0 to t3, a5. */
check_record:
  RF_RECORD_CHECK

/* ---------------------------------------------------------------------------------------
 * S-mode handler: cause 19 and the ECALL from S (delegated); back to M-mode at s6 with a
 * service call (an M-level CSR read: illegal instruction, not delegated)
 * ------------------------------------------------------------------------------------- */
  .balign 4
s_trap_vector:
  csrr  s8, scause
  li    t3, CAUSE_HW_ERR
  beq   s8, t3, 1f
  li    t3, CAUSE_ECALL_S
  bne   s8, t3, s_other
1:
  addi  s7, s7, 1
  csrr  s9, sepc
  csrr  s10, sstatus
  andi  s10, s10, SSTATUS_SPP
  mv    a0, s6
  li    a7, 1
  csrr  t3, mstatus
s_other:
  li    a7, 0
  TEST_FAIL(51)               /* no other trap enters S */

/* ---------------------------------------------------------------------------------------
 * M-mode handler: only service calls are expected
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_SERVICE_DISPATCH
  TEST_FAIL(50)               /* no other trap is expected */
m_service:
  M_SERVICE_RETURN
