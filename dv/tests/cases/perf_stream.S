/*
 * perf_stream.S - streaming-load bandwidth probe: 64 KB read sequentially
 * with 8-byte loads, unrolled by 8 into 4 independent accumulators, so the
 * loop is limited by load bandwidth and line-fill throughput, not by
 * dependences.  The array holds word index i at word i; the sum is checked.
 * raw mcycle/minstret values are stored for the testbench's report.
 */
#include "elm_test.h"
#define N_WORDS 8192
  .text
  .globl main
main:
  la    a0, stream_data
  li    a1, N_WORDS * 8
  add   a1, a1, a0
  li    s0, 0
  li    s1, 0
  li    s2, 0
  li    s3, 0
  csrr  s4, mcycle
  csrr  s5, minstret
1:
  ld    t0, 0(a0)
  ld    t1, 8(a0)
  ld    t2, 16(a0)
  ld    t3, 24(a0)
  ld    t4, 32(a0)
  ld    t5, 40(a0)
  ld    t6, 48(a0)
  ld    a2, 56(a0)
  add   s0, s0, t0
  add   s1, s1, t1
  add   s2, s2, t2
  add   s3, s3, t3
  add   s0, s0, t4
  add   s1, s1, t5
  add   s2, s2, t6
  add   s3, s3, a2
  addi  a0, a0, 64
  bltu  a0, a1, 1b
  PERF_END(s4, s5)
  add   s0, s0, s1
  add   s2, s2, s3
  add   s0, s0, s2
  CHECK(s0, (N_WORDS * (N_WORDS - 1)) / 2, 1)
  li    a0, 0
  ret

  .data
  .balign 64
stream_data:
  .set  idx, 0
  .rept N_WORDS
  .dword idx
  .set  idx, idx + 1
  .endr
