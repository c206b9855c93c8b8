/*
 * cov_hwerr_su.S - hardware error (cause 19, uncorrectable register-file error) taken from
 * S-mode and from U-mode.
 *
 * Directed test for the trap covergroup of the test plan (exception causes per privilege).
 * Run with  --no-spike +safety_allow_faults +safety_expect_uncorrected
 * (Spike has no safety CSRs and no cause 19; the program checks itself, the testbench checks
 * the fault outputs.)
 * M-mode arms a one-shot double-bit flip (bits 9 and 10) of the next integer register-file
 * write (any index) with the injection CSRs, then 64 NOPs (no register write) and MRET (its
 * wrong path a jump to itself) to a loop in S-mode (then U-mode) whose first write is an LI
 * read by an instruction that also waits for a divide, so the value is read from the array,
 * not from a bypass. The error is
 * taken at that reader as cause 19, to M (not delegated). A write of a squashed wrong-path
 * instruction may take the injection instead (the register is then never read): the loop
 * runs eight times and returns to M with a service call, which arms again, up to eight times.
 * Checks: one cause-19 trap per mode, mstatus.MPP = S, then U, in the handler, mepc inside
 * the loop; the error record of the register file has severity uncorrected; after the
 * records are cleared the injection is disarmed.
 * Handler: s7 count, s8 mcause, s9 mepc, s10 MPP; a cause-19 trap resumes in M-mode at the
 * address in s6. A trap with a7 = 1 is a service call: back to M-mode at the address in a0.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define INJ_CTL       (INJ_ARM | INJ_ANY | INJ_DBL | (9 << 8))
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
  csrw  medeleg, zero
  csrw  mideleg, zero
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
  CHECK(s10, MSTATUS_MPP_S, 13)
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
  TEST_PASS

fail_epc:
  TEST_FAIL(30)               /* mepc outside the loop */

/* The register file's error record: present, severity uncorrected; then clear all records
 * and check that nothing is left armed. Clobbers t0 to t3, a5. */
check_record:
  RF_RECORD_CHECK

/* ---------------------------------------------------------------------------------------
 * M-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_SERVICE_DISPATCH
  csrr  s8, mcause
  li    t3, CAUSE_HW_ERR
  bne   s8, t3, m_other
  addi  s7, s7, 1
  csrr  s9, mepc
  csrr  s10, mstatus
  li    t3, MSTATUS_MPP
  and   s10, s10, t3
  csrs  mstatus, t3           /* resume in M at s6 */
  csrw  mepc, s6
  mret
m_other:
  TEST_FAIL(50)               /* no other trap is expected */
m_service:
  M_SERVICE_RETURN
