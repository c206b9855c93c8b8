/*
 * cov_mshr_wb.S - a load miss to a line whose dirty copy is still in the write-back buffer:
 * the MSHR's refill waits for the write-back to leave, then is sent.
 *
 * Directed test for the MSHR covergroup of the test plan (wb_wait, refill_after_wb). Run with
 * +axi_lat_min=30 +axi_lat_max=40, so that a write-back's response comes at least 30 cycles
 * after its data. For each of four D-cache sets: a store makes line A dirty; then a chain of
 * 16 loads to other lines of A's set (4 KB stride: more than the ways of either
 * configuration, so the round-robin victim choice evicts A), each load's address depending
 * on the previous load's value. After each of them, a load of A whose address depends on
 * that load's value through a divide (a 63-bit quotient, about 36 cycles: the refill of the
 * evicting line has been written and its victim moved to the write-back buffer by then).
 * The first load of A
 * after A's eviction misses while A's write-back is in flight, so its MSHR waits for it.
 * Spike compares every retired instruction (every load of A returns the stored value, every
 * other load the initial image's zero).
 * Registers: s0 line A, s1 set count, s2 stored value, s3 evicting line, s4 evict count,
 * s5 = 1 (divisor), s6 first evicting line of the set, s7 = 2^63 - 1 (dividend offset),
 * t0 to t2 temporaries.
 */
#include "elm_test.h"
#define DATA_BASE     0x89000000
#define EVICT_BASE    0x89100000
#define EVICT_LINES   16
#define SETS          4
#define SET_STEP      0x2c0

  .option norvc
  .text
  .globl main
main:
  li    s5, 1
  li    s7, -1
  srli  s7, s7, 1
  li    s1, SETS
  li    s0, DATA_BASE + 0x40
  li    s6, EVICT_BASE + 0x40
  li    s2, 0x5a5a0000c3c30001
1:
  /* line A dirty */
  sd    s2, 8(s0)
  fence
  ld    t0, 8(s0)
  CHECK_REG(t0, s2, 1)
  /* the evicting chain, a load of A after each load */
  mv    s3, s6
  li    s4, EVICT_LINES
2:
  ld    t1, 0(s3)              /* zero: the initial image */
  CHECK(t1, 0, 2)
  add   t2, t1, s7
  divu  t2, t2, s5             /* 63-bit quotient: about 36 cycles */
  sub   t2, t2, s7
  add   t2, t2, s0
  ld    t0, 8(t2)              /* line A: the stored value, possibly after its write-back */
  CHECK_REG(t0, s2, 3)
  li    t2, 0x1000
  add   s3, s3, t2
  add   s3, s3, t1
  addi  s4, s4, -1
  bnez  s4, 2b
  /* next set, next value */
  addi  s0, s0, SET_STEP
  addi  s6, s6, SET_STEP
  addi  s2, s2, 1
  addi  s1, s1, -1
  bnez  s1, 1b
  TEST_PASS
