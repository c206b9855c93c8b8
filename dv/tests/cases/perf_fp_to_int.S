/*
 * perf_fp_to_int.S - FP-to-integer throughput: 128 rounds of 16 independent
 * FP-to-integer uops (FMV.X.D, FCVT.L.D, FEQ.D, FCLASS.D, FLT.D, FCVT.W.D,
 * FMV.X.W, FLE.D, each twice per round) on registers loaded once, with no
 * integer consumer in the round. Every such result goes through the one integer
 * write slot of the multiplier/divider port, so the measured part (mcycle and
 * minstret of the 2048 uops) gives the write rate: one per cycle is 2048 cycles
 * plus the loop. The testbench's FP probe prints PERF fp_to_int (results and
 * results written in the cycle after another). Every register write is compared
 * with Spike; the last round's results are checked here too.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  li    t0, 3
  fcvt.d.l fs0, t0            /* 3.0 */
  li    t0, -7
  fcvt.d.l fs1, t0            /* -7.0 */
  li    t0, 0x40490fdb        /* 3.14159274f */
  fmv.w.x fs2, t0

  csrr  s4, mcycle
  csrr  s5, minstret
  li    s2, 128
1:
  fmv.x.d  a0, fs0
  fcvt.l.d a1, fs1, rtz
  feq.d    a2, fs0, fs1
  fclass.d a3, fs1
  flt.d    a4, fs1, fs0
  fcvt.w.d a5, fs0, rtz
  fmv.x.w  a6, fs2
  fle.d    a7, fs0, fs0
  fmv.x.d  t0, fs1
  fcvt.l.d s9, fs0, rtz
  feq.d    s10, fs0, fs0
  fclass.d s11, fs0
  flt.d    t4, fs0, fs1
  fcvt.w.d s6, fs1, rtz
  fmv.x.w  s7, fs2
  fle.d    s8, fs1, fs0
  addi  s2, s2, -1
  bnez  s2, 1b
  PERF_END(s4, s5)
  CHECK(a0, 0x4008000000000000, 1)
  CHECK(a1, -7, 2)
  CHECK(a2, 0, 3)
  CHECK(a3, 0x2, 4)           /* negative normal */
  CHECK(a4, 1, 5)
  CHECK(a5, 3, 6)
  CHECK(a6, 0x40490fdb, 7)
  CHECK(a7, 1, 8)
  CHECK(t0, 0xc01c000000000000, 9)
  CHECK(s9, 3, 10)
  CHECK(s10, 1, 11)
  CHECK(s11, 0x40, 12)         /* positive normal */
  CHECK(t4, 0, 13)
  CHECK(s6, -7, 14)
  CHECK(s7, 0x40490fdb, 15)
  CHECK(s8, 1, 16)
  li    a0, 0
  ret
