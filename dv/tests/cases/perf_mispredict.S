/*
 * perf_mispredict.S - branch-mispredict probe: 4096 iterations of a
 * data-dependent conditional branch on bit 0 of a xorshift64 sequence
 * (x ^= x << 13; x ^= x >> 7; x ^= x << 17), taken about half of the time
 * with no learnable pattern, plus the loop-closing branch.  The taken count
 * and the final state are checked against an independent host model.
 * raw mcycle/minstret values are stored for the testbench's report.
 */
#include "elm_test.h"
#define N_ITER 4096
  .text
  .globl main
main:
  li    a0, 0x2545f4914f6cdd1d
  li    a1, 0
  li    a2, N_ITER
  csrr  s4, mcycle
  csrr  s5, minstret
1:
  slli  t0, a0, 13
  xor   a0, a0, t0
  srli  t0, a0, 7
  xor   a0, a0, t0
  slli  t0, a0, 17
  xor   a0, a0, t0
  andi  t1, a0, 1
  beqz  t1, 2f
  addi  a1, a1, 1
2:
  addi  a2, a2, -1
  bnez  a2, 1b
  PERF_END(s4, s5)
  CHECK(a1, 2046, 1)
  CHECK(a0, 0x3e801077b9520b3b, 2)
  li    a0, 0
  ret
