/*
 * cov_irq_m.S - machine interrupt lines (software, timer, external) taken from M-mode.
 *
 * Directed test for the trap covergroup of the test plan (interrupt causes per privilege).
 * Run on the core with --no-spike (Spike has no model of the testbench's interrupt lines):
 * the suite line has the interrupt BFM raise the machine software line at reference cycle
 * 1200, the timer line at 1800 and the external line at 2400, each for 100 cycles. The
 * program sets mie.MSIE, MTIE and MEIE and mstatus.MIE and waits in M-mode, in a loop that
 * keeps a running sum in a register and in memory, until three interrupts were taken.
 * Checks: three interrupts, one per line (causes 3, 7 and 11, each once), each taken from M
 * (mstatus.MPP = M in the handler) with mstatus.MPIE set, mtval = 0 and mepc inside the
 * waiting loop; the running sum in memory equals the one in the register (the interrupted
 * instruction resumed exactly once). The handler waits until the BFM lowers the line.
 * Waiting loop: s6 target count, s8 iteration bound, s1/s2 running sum (the handler uses t3
 * to t6 only). Handler: s7 count; per interrupt, mcause, mepc, mtval and mstatus stored in
 * the table irq_log.
 */
#include "elm_test.h"
#define MSTATUS_MIE   0x8
#define MSTATUS_MPIE  0x80
#define MSTATUS_MPP   0x1800
#define MIE_LINES     0x888
#define CAUSE_IRQ     0x8000000000000000
#define WAIT_LIMIT    400000
#define CLEAR_LIMIT   100000

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  csrw  mideleg, zero
  la    s0, buf
  li    s1, 0
  li    s2, 0
  sd    zero, 0(s0)
  li    t0, MIE_LINES
  csrw  mie, t0
  csrsi mstatus, MSTATUS_MIE

  li    s6, 3
  li    s8, WAIT_LIMIT
m_loop:
  addi  s1, s1, 1
  add   s2, s2, s1
  ld    t2, 0(s0)
  add   t2, t2, s1
  sd    t2, 0(s0)
  bne   t2, s2, fail_sum
  addi  s8, s8, -1
  beqz  s8, fail_wait
  bne   s7, s6, m_loop
m_loop_end:
  csrci mstatus, MSTATUS_MIE
  csrw  mie, zero

  CHECK(s7, 3, 1)
  la    s3, irq_log
  li    s4, 0                  /* causes seen, one bit each */
  li    s5, 0                  /* entry index */
1:
  ld    t0, 0(s3)              /* mcause */
  li    t1, CAUSE_IRQ
  and   t2, t0, t1
  CHECK(t2, CAUSE_IRQ, 2)
  xor   t0, t0, t1
  li    t1, 3
  beq   t0, t1, 2f
  li    t1, 7
  beq   t0, t1, 2f
  li    t1, 11
  beq   t0, t1, 2f
  TEST_FAIL(3)                 /* not a machine line */
2:
  li    t1, 1
  sll   t1, t1, t0
  and   t2, s4, t1
  CHECK(t2, 0, 4)              /* each line once */
  or    s4, s4, t1
  ld    t0, 16(s3)             /* mtval */
  CHECK(t0, 0, 5)
  ld    t0, 24(s3)             /* mstatus: MPP = M, MPIE set */
  li    t1, MSTATUS_MPP | MSTATUS_MPIE
  and   t0, t0, t1
  CHECK_REG(t0, t1, 6)
  ld    t0, 8(s3)              /* mepc inside the waiting loop */
  la    t1, m_loop
  la    t2, m_loop_end
  bgeu  t0, t1, 3f
  TEST_FAIL(7)
3:
  bltu  t0, t2, 4f
  TEST_FAIL(8)
4:
  addi  s3, s3, 32
  addi  s5, s5, 1
  li    t0, 3
  bne   s5, t0, 1b
  li    t0, 0x888
  CHECK_REG(s4, t0, 9)
  ld    t0, 0(s0)
  CHECK_REG(t0, s2, 10)
  TEST_PASS

fail_sum:
  TEST_FAIL(11)
fail_wait:
  TEST_FAIL(12)

/* ---------------------------------------------------------------------------------------
 * M-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  t3, mcause
  bgez  t3, m_exc
  /* log the interrupt: mcause, mepc, mtval, mstatus */
  la    t6, irq_log
  slli  t4, s7, 5
  add   t6, t6, t4
  sd    t3, 0(t6)
  csrr  t4, mepc
  sd    t4, 8(t6)
  csrr  t4, mtval
  sd    t4, 16(t6)
  csrr  t4, mstatus
  sd    t4, 24(t6)
  addi  s7, s7, 1
  /* wait until the BFM lowers the line (mip bit of the cause clear) */
  slli  t3, t3, 1
  srli  t3, t3, 1
  li    t4, 1
  sll   t4, t4, t3
  li    t5, CLEAR_LIMIT
1:
  csrr  t6, mip
  and   t6, t6, t4
  beqz  t6, 2f
  addi  t5, t5, -1
  bnez  t5, 1b
  TEST_FAIL(13)                /* the line stayed high */
2:
  mret
m_exc:
  TEST_FAIL(14)                /* no exception is expected */

  .data
  .balign 8
buf:
  .dword 0
irq_log:
  .fill 16, 8, 0
