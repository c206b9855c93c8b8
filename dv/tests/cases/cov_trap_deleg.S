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
#define CSR_ERRSEL    0x7C0
#define CSR_ERRINFO   0x7C1
#define CSR_ERRSTATUS 0x7C4
#define CSR_INJSEL    0x7C6
#define CSR_INJCTL    0x7CA
#define INJ_INT_RF    6
#define SRC_INT_RF    6
#define CAUSE_HW_ERR  19
#define CLEAR_ALL     (1 << 16)
#define INJ_ANY       4
#define INJ_DBL       2
#define INJ_ARM       1
#define INJ_CTL       (INJ_ARM | INJ_ANY | INJ_DBL | (9 << 8))
#define MSTATUS_MPP   0x1800
#define MSTATUS_MPP_S 0x800
#define SSTATUS_SPP   0x100
#define CAUSE_ECALL_S 9
#define DELEG_HW_ERR  (1 << CAUSE_HW_ERR)
#define DELEG_ECALL_S (1 << CAUSE_ECALL_S)
#define TRIES         8
#define LOOPS         8

/* Arm the injection and enter the loop at label with MPP = mpp: no register write between
 * the arming CSR write and the MRET, and none after the MRET on its wrong path (a jump to
 * itself), so that the loop's first write takes the injection. */
#define ARM_AND_ENTER(label, mpp)   \
  li    s4, LOOPS;                  \
  li    t0, MSTATUS_MPP;            \
  csrc  mstatus, t0;                \
  li    t0, mpp;                    \
  csrs  mstatus, t0;                \
  la    t0, label;                  \
  csrw  mepc, t0;                   \
  li    t0, INJ_INT_RF;             \
  csrw  CSR_INJSEL, t0;             \
  li    t0, INJ_CTL;                \
  csrw  CSR_INJCTL, t0;             \
  .rept 64;                         \
  nop;                              \
  .endr;                            \
  mret;                             \
1:                                  \
  j     1b

/* The loop run in S or U: every register written is read by the next instruction; the
 * first write (a0) is read together with the divide's result. Back to M at `back`. */
#define READ_LOOP(lbl, back)        \
lbl:                                \
  li    a0, 0x234;                  \
  divu  a5, s10, s11;               \
  add   a1, a0, a5;                 \
  addi  a2, a1, 1;                  \
  addi  s4, s4, -1;                 \
  bnez  s4, lbl;                    \
  la    a0, back;                   \
  li    a7, 1;                      \
  ecall

/* Rewrite the registers the loop writes (one of them may hold the flipped value) */
#define REWRITE                     \
  li    a0, 0;                      \
  li    a1, 0;                      \
  li    a2, 0;                      \
  li    a5, 0;                      \
  li    s4, 0;                      \
  li    t0, 0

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
  li    t0, -1
  csrw  pmpaddr0, t0
  li    t0, 0x1f
  csrw  pmpcfg0, t0
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0

  /* ---- from S ---- */
  la    s6, s_recover
  li    s5, TRIES
s_try:
  ARM_AND_ENTER(s_loop, MSTATUS_MPP_S)
  READ_LOOP(s_loop, s_retry)
s_loop_end:
s_retry:
  addi  s5, s5, -1
  bnez  s5, s_try
  TEST_FAIL(10)               /* no cause 19 from S */
s_recover:
  REWRITE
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
  ARM_AND_ENTER(u_loop, 0)
  READ_LOOP(u_loop, u_retry)
u_loop_end:
u_retry:
  addi  s5, s5, -1
  bnez  s5, u_try
  TEST_FAIL(20)               /* no cause 19 from U */
u_recover:
  REWRITE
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
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  la    t0, s_ecall
  csrw  mepc, t0
  mret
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
  li    t0, 0
  li    a5, 0
1:
  csrw  CSR_ERRSEL, t0
  csrr  t1, CSR_ERRINFO
  andi  t2, t1, 1
  beqz  t2, 2f
  srli  t2, t1, 8
  andi  t2, t2, 0xF
  li    t3, SRC_INT_RF
  bne   t2, t3, 2f
  mv    a5, t1
  j     3f
2:
  addi  t0, t0, 1
  li    t2, 8
  bltu  t0, t2, 1b
  TEST_FAIL(40)               /* no record of the register file */
3:
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, 1, 41)            /* severity uncorrected */
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  csrr  t0, CSR_INJSEL
  srli  t0, t0, 8
  CHECK(t0, 0, 42)            /* nothing armed */
  ret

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
  li    t3, 1
  beq   a7, t3, m_service
  TEST_FAIL(50)               /* no other trap is expected */
m_service:
  li    a7, 0
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3
  csrw  mepc, a0
  mret
