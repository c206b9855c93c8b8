/*
 * irq_timer.S - machine timer interrupt from the interrupt line irq_m_timer_i.
 *
 * Run on the core with --no-spike and +irq_m_timer_set=2000 +irq_m_timer_clr=2100: the
 * interrupt BFM raises the line at reference cycle 2000 and lowers it at 2100, counted from
 * reset like time_i, so the line behaves as a timer with mtimecmp = 2000 whose handler's
 * clear takes effect at 2100. The program also writes the CLINT mtimecmp of Spike's
 * platform (0x0200_4000; plain device memory on the core): the same program raises the
 * same interrupt on Spike (run_test.py --spike-only). The commit logs are not compared (the
 * interrupt arrives at a different instruction on each). (Spike runs with Zicntr for the time CSR.)
 * Checks: the loop starts before the line rises; the interrupt is taken once, with
 * mcause = 2^63 + 7, mtval = 0, mip.MTIP set, mstatus.MPIE = 1 and MIE = 0 in the handler,
 * time >= 2000 at entry, mepc inside the loop; the handler clears the source (mtimecmp on
 * Spike; on the core it waits until the BFM lowers the line) and returns; the loop's
 * running sum is intact afterwards (the interrupted instruction resumed exactly once), MIE
 * is set again and no second interrupt comes.
 * Handler: s7 count, s8 mcause, s9 mepc, s10 mip, s11 mtval, a6 time, a7 mstatus.
 */
#include "elm_test.h"
#define T_SET         2000
#define T_LIMIT       40000
#define MTIMECMP      0x02004000
#define MIP_MTIP      0x80
#define MSTATUS_MIE   0x8
#define MSTATUS_MPIE  0x80
#define CAUSE_MTI     0x8000000000000007
  .option rvc
  .text
  .globl main
main:
  li    s7, 0
  li    t0, MTIMECMP
  li    t1, T_SET
  sd    t1, 0(t0)
  csrr  t0, time
  li    t1, T_SET - 200
  bltu  t0, t1, 1f
  TEST_FAIL(1)                /* started too late to see the line rise */
1:
  li    t0, MIP_MTIP
  csrs  mie, t0
  csrsi mstatus, MSTATUS_MIE
  la    s0, buf
  li    s1, 0                 /* iterations */
  li    s2, 0                 /* running sum, also kept in memory */
  sd    zero, 0(s0)
loop_begin:
  addi  s1, s1, 1
  add   s2, s2, s1
  ld    t2, 0(s0)
  add   t2, t2, s1
  sd    t2, 0(s0)
  bne   t2, s2, bad_sum
  csrr  t0, time
  li    t1, T_LIMIT
  bgeu  t0, t1, timeout
  li    t1, 1
  bne   s7, t1, loop_begin
loop_end:
  /* run on after the interrupt: no second one */
  li    t3, 200
1:
  addi  s1, s1, 1
  add   s2, s2, s1
  ld    t2, 0(s0)
  add   t2, t2, s1
  sd    t2, 0(s0)
  bne   t2, s2, bad_sum
  addi  t3, t3, -1
  bnez  t3, 1b
  CHECK(s7, 1, 10)
  CHECK(s8, CAUSE_MTI, 11)
  CHECK(s11, 0, 12)
  andi  t0, s10, MIP_MTIP
  CHECK(t0, MIP_MTIP, 13)
  li    t0, MSTATUS_MPIE | MSTATUS_MIE
  and   t0, a7, t0
  CHECK(t0, MSTATUS_MPIE, 14)
  li    t0, T_SET
  bgeu  a6, t0, 2f
  TEST_FAIL(15)               /* taken before the line rose */
2:
  la    t0, loop_begin
  bltu  s9, t0, 3f
  la    t0, loop_end
  bgeu  s9, t0, 3f
  csrr  t0, mstatus
  andi  t0, t0, MSTATUS_MIE
  CHECK(t0, MSTATUS_MIE, 16)
  csrr  t0, mip
  andi  t0, t0, MIP_MTIP
  CHECK(t0, 0, 17)
  /* sum of 1..s1 */
  addi  t0, s1, 1
  mul   t0, t0, s1
  srli  t0, t0, 1
  CHECK_REG(s2, t0, 18)
  csrci mstatus, MSTATUS_MIE
  li    a0, 0
  ret
3:
  TEST_FAIL(19)               /* mepc outside the loop */
bad_sum:
  TEST_FAIL(20)
timeout:
  TEST_FAIL(21)               /* no interrupt */

/* Handler: record, clear the source, wait until mip.MTIP is low, return. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  addi  s7, s7, 1
  csrr  s8, mcause
  csrr  s9, mepc
  csrr  s10, mip
  csrr  s11, mtval
  csrr  a6, time
  csrr  a7, mstatus
  li    t4, MTIMECMP
  li    t6, -1
  sd    t6, 0(t4)
1:
  csrr  t4, mip
  andi  t4, t4, MIP_MTIP
  beqz  t4, 2f
  csrr  t4, time
  li    t6, T_LIMIT
  bltu  t4, t6, 1b
  li    t5, 22                /* the line never fell */
  j     elm_fail
2:
  mret

  .data
  .balign 64
buf:
  .dword 0
