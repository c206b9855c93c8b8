/*
 * cov_buserr_su.S - the bus-error interrupt (mip/mie bit 16) taken from S-mode and U-mode.
 *
 * Directed test for the trap covergroup of the test plan (interrupt causes per privilege).
 * Run with --no-spike and
 *   +axi_wr_slverr_lo=88000000 +axi_wr_slverr_hi=88001000 +safety_allow_faults
 * (Spike has no bus-error model and no bit 16.) The page at 0x8800_0000 answers reads
 * normally and writes with SLVERR. In S-mode, then in U-mode, the program stores to a line of
 * that page and evicts it with loads to the same D-cache set (4 KB stride, 32 lines: more
 * than the ways of either configuration); the write-back error sets mip bit 16, and with
 * mie bit 16 set (machine interrupts are enabled below M whatever mstatus.MIE) the interrupt
 * is taken to M. The mode waits until the handler has counted it.
 * Checks: one interrupt per phase, mcause = 2^63 + 16, mtval = 0, mstatus.MPP = S, then U;
 * the handler clears mip bit 16 by writing 0 and reads it back as 0; no other trap.
 * Handler: s7 count, s8 mcause, s10 MPP, s11 mtval, a6 mip after the clear. A trap with
 * a7 = 1 is a service call: back to M-mode at the address in a0.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define WR_SLV_PAGE   0x88000000
#define EVICT_BASE    0x88100000
#define EVICT_LINES   32
#define MIP_BUSERR    0x10000
#define CAUSE_BUSERR  0x8000000000000010
#define WAIT_LOOPS    20000

/* Store to line `off` of the SLVERR page, evict its set, wait for interrupt number n */
#define WB_ERROR(off, n, val)   \
  li    t0, WR_SLV_PAGE + off;  \
  li    t1, val;                \
  sd    t1, 8(t0);              \
  fence;                        \
  li    a0, off;                \
  call  evict_set;              \
  li    a0, n;                  \
  call  wait_count

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  li    a7, 0
  li    s3, MIP_BUSERR
  csrw  medeleg, zero
  csrw  mideleg, zero
  /* PMP entry 0: NAPOT over everything, RWX (S and U need one) */
  PMP_ALLOW_ALL
  csrw  mie, s3
  csrci mstatus, 8

  MRET_TO_S(s_phase)
s_phase:
  WB_ERROR(0x40, 1, 0x1111)
  GO_M(m_after_s)
m_after_s:
  CHECK(s7, 1, 1)
  CHECK(s8, CAUSE_BUSERR, 2)
  CHECK(s10, MSTATUS_MPP_S, 3)
  CHECK(s11, 0, 4)
  and   t0, a6, s3
  CHECK(t0, 0, 5)

  MRET_TO_U(u_phase)
u_phase:
  WB_ERROR(0x80, 2, 0x2222)
  GO_M(m_after_u)
m_after_u:
  CHECK(s7, 2, 11)
  CHECK(s8, CAUSE_BUSERR, 12)
  CHECK(s10, 0, 13)
  CHECK(s11, 0, 14)
  and   t0, a6, s3
  CHECK(t0, 0, 15)
  csrw  mie, zero
  csrr  t0, mip
  and   t0, t0, s3
  CHECK(t0, 0, 16)
  TEST_PASS

/* Load EVICT_LINES lines at EVICT_BASE + a0 + k * 4 KB (the set of offset a0), twice. */
evict_set:
  li    t3, 2
1:
  li    t0, EVICT_BASE
  add   t0, t0, a0
  li    t1, EVICT_LINES
2:
  ld    t2, 0(t0)
  li    t4, 0x1000
  add   t0, t0, t4
  addi  t1, t1, -1
  bnez  t1, 2b
  addi  t3, t3, -1
  bnez  t3, 1b
  ret

/* Wait until the trap count s7 reaches a0; back to M to fail with 90 + a0 after WAIT_LOOPS
 * loops. */
wait_count:
  li    t0, WAIT_LOOPS
1:
  beq   s7, a0, 2f
  addi  t0, t0, -1
  bnez  t0, 1b
  addi  a1, a0, 90
  GO_M(fail_wait)
2:
  ret

fail_wait:
  mv    t5, a1
  j     elm_fail

/* ---------------------------------------------------------------------------------------
 * M-mode handler: a service call, or the bus-error interrupt (recorded, mip bit 16
 * cleared); anything else fails.
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  li    t5, 1
  beq   a7, t5, m_service
  csrr  s8, mcause
  li    t5, CAUSE_BUSERR
  bne   s8, t5, m_other
  addi  s7, s7, 1
  csrr  s10, mstatus
  li    t5, MSTATUS_MPP
  and   s10, s10, t5
  csrr  s11, mtval
  csrc  mip, s3
  csrr  a6, mip
  mret
m_other:
  li    t5, 50
  j     elm_fail
m_service:
  li    a7, 0
  li    t5, MSTATUS_MPP
  csrs  mstatus, t5
  csrw  mepc, a0
  mret
