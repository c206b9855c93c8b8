/*
 * device_ld_irq.S - an interrupt raised while a device load is outstanding is taken only
 * after the load has retired.
 *
 * Run on the core with --no-spike and
 *   +irq_m_timer_set=4000 +irq_m_timer_clr=4100 +axi_lat_min=400 +axi_lat_max=400
 * The program waits (reading the time CSR, which counts the same reference cycles as the
 * interrupt BFM) until time >= 3940, then loads a doubleword from the device region
 * (0x6000_0100, written before). With 400 core cycles (100 reference cycles) of memory
 * latency the load is still outstanding when the timer line rises at 4000. Device loads
 * are performed once, at the ROB head, so the interrupt must not be taken at the load
 * (mepc = the load would re-execute a device read); it is taken after the load retires,
 * at the first instruction that did not retire with it: the dependent ADD, or the CSR read
 * after it when the ADD retired in the load's group (a CSR access retires alone, so the
 * group ends there). As in irq_timer, the program also sets
 * Spike's CLINT mtimecmp (to 5000: Spike advances time in steps of 50) so that it passes on
 * Spike (run_test.py --spike-only), where the load is not outstanding: there the interrupt
 * comes later, in the wait loop, which the checks accept only if the time read after the
 * load is below 4004 (the load finished before the line rose at 4000, give or take the
 * synchronizer). (Spike runs with Zicntr.)
 * Checks: one interrupt, mcause = 2^63 + 7; the load started before the line rose; mepc is
 * not the load; mepc = the ADD with the loaded value already in a0, or the CSR read with a0
 * and the ADD's a1 in place, or (load done before the line rose) a later instruction of the
 * wait loop; a0 and a1 are right afterwards.
 * Handler: s7 count, s8 mcause, s9 mepc, a6 = a0 and a7 = a1 at entry.
 */
#include "elm_test.h"
#define T_SET         4000
#define T_SPIKE       5000
#define T_SPIN        (T_SET - 60)
#define T_LIMIT       60000
#define MTIMECMP      0x02004000
#define DEV_ADDR      0x60000100
#define MAGIC         0x0123456789abcdef
#define MIP_MTIP      0x80
#define MSTATUS_MIE   0x8
#define CAUSE_MTI     0x8000000000000007
  .option rvc
  .text
  .globl main
main:
  li    s7, 0
  li    s4, DEV_ADDR
  li    t1, MAGIC
  sd    t1, 0(s4)
  li    t0, MTIMECMP
  li    t1, T_SPIKE
  sd    t1, 0(t0)
  csrr  t0, time
  li    t1, T_SET - 500
  bltu  t0, t1, 1f
  TEST_FAIL(1)                /* started too late */
1:
  li    t0, MIP_MTIP
  csrs  mie, t0
  csrsi mstatus, MSTATUS_MIE
  li    a0, 0
  li    a1, 0
  li    s2, -1
  li    t1, T_SPIN
  j     spin
  .balign 64
spin:
  csrr  t0, time
  bltu  t0, t1, spin
  csrr  s1, time
ld_pc:
  ld    a0, 0(s4)
ld_next:
  addi  a1, a0, 1
rd_s2:
  csrr  s2, time
wait:
  csrr  t0, time
  li    t1, T_LIMIT
  bgeu  t0, t1, timeout
  beqz  s7, wait
wait_end:
  CHECK(s7, 1, 10)
  CHECK(s8, CAUSE_MTI, 11)
  li    t0, T_SET
  bltu  s1, t0, 2f
  TEST_FAIL(12)               /* the load started after the line rose: window missed */
2:
  la    t0, ld_pc
  bne   s9, t0, 3f
  TEST_FAIL(13)               /* taken at the outstanding device load */
3:
  li    t1, MAGIC
  la    t0, ld_next
  bne   s9, t0, 7f
  beq   a6, t1, 5f
  TEST_FAIL(14)               /* mepc after the load, but the loaded value is missing */
7:
  la    t0, rd_s2
  bne   s9, t0, 4f
  bne   a6, t1, 11f
  addi  t1, t1, 1
  beq   a7, t1, 5f
11:
  TEST_FAIL(22)               /* mepc after the ADD, but a0 or a1 is missing */
4:
  bltu  s9, t0, 6f
  la    t0, wait_end
  bgeu  s9, t0, 6f
  li    t0, T_SET + 4
  bltu  s2, t0, 5f
  TEST_FAIL(15)               /* pending during the load, not taken right after it */
6:
  TEST_FAIL(16)               /* mepc outside the load sequence */
5:
  li    t1, MAGIC
  CHECK_REG(a0, t1, 17)
  addi  t1, t1, 1
  CHECK_REG(a1, t1, 18)
  csrr  t0, mip
  andi  t0, t0, MIP_MTIP
  CHECK(t0, 0, 19)
  csrci mstatus, MSTATUS_MIE
  li    a0, 0
  ret
timeout:
  TEST_FAIL(20)               /* no interrupt */

/* Handler: record, clear the source, wait until mip.MTIP is low, return. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  addi  s7, s7, 1
  csrr  s8, mcause
  csrr  s9, mepc
  mv    a6, a0
  mv    a7, a1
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
  li    t5, 21                /* the line never fell */
  j     elm_fail
2:
  mret
