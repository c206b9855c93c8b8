/*
 * cov_wb_full.S - dirty lines of one D-cache set evicted by a burst of independent load
 * misses to the same set, with slow memory: every MSHR waits on a refill and the write-back
 * buffer fills with the victims.
 *
 * Directed test for the occupancy covergroup of the test plan (cg_occupancy_fp_mem: MSHRs
 * and write-back buffer empty, between and full). Lines 4 KiB apart fall in the same set of
 * both configurations (Application 32 KiB in 8 ways, Management 8 KiB in 2 ways). For each of
 * 8 sets: stores make 8 lines of the set dirty, then 8 independent loads of 8 other lines of
 * the set miss together: the MSHRs fill, and each refill evicts a dirty victim into the
 * write-back buffer, whose writes the memory answers 30 to 40 cycles later (the suite line
 * sets the latency). The loaded values are summed and checked (check 1) and Spike compares
 * every retired instruction.
 * Registers: s0 = buf, s1 set offset, s2 set count, t0 pointer, t1 value, t3 to t6 and s3
 * to s5 load pointers, a0 sum.
 */
#include "elm_test.h"
#define WAY      4096
#define SETS     8

  .option norvc
  .text
  .globl main
main:
  la    s0, buf
  li    s1, 0
  li    s2, SETS
  li    a0, 0
1:
  add   t0, s0, s1
  li    t1, 1
  li    t2, WAY
  /* eight dirty lines of the set: buf + set + k * 4 KiB, k = 0..7 */
  .rept 8
  sd    t1, 0(t0)
  add   t0, t0, t2
  addi  t1, t1, 1
  .endr
  /* eight independent load misses to k = 8..15 of the same set (t0 = k 8) */
  li    t3, 1 * WAY
  add   t3, t0, t3
  li    t4, 2 * WAY
  add   t4, t0, t4
  li    t5, 3 * WAY
  add   t5, t0, t5
  li    t6, 4 * WAY
  add   t6, t0, t6
  li    s3, 5 * WAY
  add   s3, t0, s3
  li    s4, 6 * WAY
  add   s4, t0, s4
  li    s5, 7 * WAY
  add   s5, t0, s5
  ld    a1, 0(t0)
  ld    a2, 0(t3)
  ld    a3, 0(t4)
  ld    a4, 0(t5)
  ld    a5, 0(t6)
  ld    a6, 0(s3)
  ld    a7, 0(s4)
  ld    t4, 0(s5)
  add   a0, a0, a1
  add   a0, a0, a2
  add   a0, a0, a3
  add   a0, a0, a4
  add   a0, a0, a5
  add   a0, a0, a6
  add   a0, a0, a7
  add   a0, a0, t4
  /* and the dirty lines read back: 1 + 2 + ... + 8 = 36 per set */
  add   t0, s0, s1
  .rept 8
  ld    t1, 0(t0)
  add   a0, a0, t1
  add   t0, t0, t2
  .endr
  addi  s1, s1, 64
  addi  s2, s2, -1
  bnez  s2, 1b
  /* the other lines are zero (.bss): 8 sets x 36 */
  CHECK(a0, 288, 1)
  TEST_PASS

  .bss
  .balign 4096
buf:
  .skip 16 * WAY
