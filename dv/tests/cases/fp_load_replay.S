/*
 * fp_load_replay.S - FP loads whose speculative wakeup is withdrawn, with FP
 * consumers (FADD.D, FMUL.D, FMADD.D, FMV.X.D, FP store data) selected on that
 * wakeup, so that they are cancelled and issue again on the load's replay:
 *   1. misses: loads to 48 lines not touched before, each with its consumers;
 *   2. MSHR full: 16 independent loads to 16 new lines back to back;
 *   3. bank conflicts: pairs of loads to one bank in two sets (address bits
 *      [5:4] equal, set bits different) that issue together on both pipes;
 *   4. store-forwarding waits: an FP load of the address of an older store whose
 *      data (an FDIV.D result, an integer multiply) is not ready yet;
 *   5. a flush in the replay window: a missing FP load, its consumers and a
 *      data-dependent branch after them that mispredicts in about half the
 *      rounds (the bits of a fixed pseudo-random word).
 * The testbench's FP probe counts the cancels (COVER fp_load_cancel), the
 * replays of FP queue entries (COVER fp_spec_replay) and the flushes and
 * mispredicts while an FP queue entry waits for its load (COVER
 * fp_flush_in_shadow). Every register write is compared with Spike; the sums
 * are checked here too.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  li    t0, 1
  fcvt.d.l fs0, t0            /* 1.0 */
  li    t0, 2
  fcvt.d.l fs1, t0            /* 2.0 */
  fcvt.d.l fs2, zero          /* running sum */

  /* fill the cold area (not read before part 1): word 8 * k holds (double) k at the start
   * of each 64-byte line, k = 0..63 */
  la    s0, cold
  li    t0, 0
1:
  fcvt.d.l ft0, t0
  slli  t1, t0, 6
  add   t1, t1, s0
  fsd   ft0, 0(t1)
  fsd   ft0, 8(t1)
  addi  t0, t0, 1
  li    t2, 64
  blt   t0, t2, 1b
  /* evict the cold area from the L1: read 48 KB of other lines (more than the 32 KB) */
  la    t0, evict
  li    t1, 768
2:
  ld    t2, 0(t0)
  addi  t0, t0, 64
  addi  t1, t1, -1
  bnez  t1, 2b

  /* part 1: misses, one line after the other, consumers on each */
  la    s1, outbuf
  mv    a0, s0
  li    s2, 48
3:
  fld   ft0, 0(a0)
  fadd.d fs2, fs2, ft0
  fmul.d ft1, ft0, fs1
  fsd   ft0, 0(s1)
  fmadd.d ft2, ft0, fs1, fs0
  fmv.x.d a1, ft0
  addi  a0, a0, 64
  addi  s2, s2, -1
  bnez  s2, 3b
  /* sum of 0..47 = 1128 */
  fcvt.l.d a2, fs2
  CHECK(a2, 1128, 1)
  fcvt.l.d a2, ft2            /* 2 * 47 + 1 */
  CHECK(a2, 95, 2)

  /* part 2: lines 48..63, 16 misses at once (8 MSHRs), consumers after all loads */
  li    t0, 48 * 64
  add   a0, s0, t0
  fld   ft0, 0 * 64(a0)
  fld   ft1, 1 * 64(a0)
  fld   ft2, 2 * 64(a0)
  fld   ft3, 3 * 64(a0)
  fld   ft4, 4 * 64(a0)
  fld   ft5, 5 * 64(a0)
  fld   ft6, 6 * 64(a0)
  fld   ft7, 7 * 64(a0)
  fld   ft8, 8 * 64(a0)
  fld   ft9, 9 * 64(a0)
  fld   ft10, 10 * 64(a0)
  fld   ft11, 11 * 64(a0)
  fld   fa0, 12 * 64(a0)
  fld   fa1, 13 * 64(a0)
  fld   fa2, 14 * 64(a0)
  fld   fa3, 15 * 64(a0)
  fadd.d fa4, ft0, ft1
  fadd.d fa5, ft2, ft3
  fadd.d fa6, ft4, ft5
  fadd.d fa7, ft6, ft7
  fadd.d fs3, ft8, ft9
  fadd.d fs4, ft10, ft11
  fadd.d fs5, fa0, fa1
  fadd.d fs6, fa2, fa3
  fadd.d fa4, fa4, fa5
  fadd.d fa6, fa6, fa7
  fadd.d fs3, fs3, fs4
  fadd.d fs5, fs5, fs6
  fadd.d fa4, fa4, fa6
  fadd.d fs3, fs3, fs5
  fadd.d fa4, fa4, fs3
  /* sum of 48..63 = 888 */
  fcvt.l.d a2, fa4
  CHECK(a2, 888, 3)

  /* part 3: bank conflicts, two loads to bank 0 of two sets per pair, 32 rounds */
  la    s3, warm
  li    s2, 32
  fcvt.d.l fs2, zero
4:
  fld   ft0, 0(s3)
  fld   ft1, 64(s3)
  fadd.d fs2, fs2, ft1
  fmul.d ft3, ft0, fs1
  fld   ft4, 128(s3)
  fld   ft5, 192(s3)
  fadd.d fs2, fs2, ft5
  fsd   ft4, 8(s1)
  addi  s2, s2, -1
  bnez  s2, 4b
  fcvt.l.d a2, fs2            /* warm is zero */
  CHECK(a2, 0, 4)

  /* part 4: store-forwarding waits, 16 rounds */
  li    s2, 16
  li    t3, 3
  fcvt.d.l fs2, zero
5:
  fdiv.d ft6, fs1, fs0        /* 2.0, long latency */
  fsd   ft6, 16(s1)
  fld   ft7, 16(s1)
  fadd.d fs2, fs2, ft7
  mul   t4, t3, t3            /* 9 */
  sd    t4, 24(s1)
  fld   ft8, 24(s1)
  fmv.x.d t5, ft8
  fsd   ft8, 32(s1)
  addi  s2, s2, -1
  bnez  s2, 5b
  fcvt.l.d a2, fs2            /* 16 * 2.0 */
  CHECK(a2, 32, 5)
  ld    a2, 32(s1)
  CHECK(a2, 9, 6)

  /* part 5: FP loads (misses past the part of the evict area read before, hits in it), their
   * consumers and a data-dependent branch in the replay window, 64 rounds */
  la    a0, evict
  li    s2, 64
  li    s4, 0x5a3c96e1
  li    s5, 0
  fcvt.d.l fs2, zero
6:
  fld   ft0, 8(a0)
  fadd.d fs2, fs2, ft0
  fmul.d ft1, ft0, fs1
  andi  t0, s4, 1
  srli  s4, s4, 1
  beqz  t0, 7f
  addi  s5, s5, 1
7:
  addi  a0, a0, 64 * 12
  addi  s2, s2, -1
  bnez  s2, 6b
  fcvt.l.d a2, fs2            /* evict is zero */
  CHECK(a2, 0, 7)
  /* 0x5a3c96e1 has 16 bits set in its low 32; 64 rounds shift in zeros after them */
  CHECK(s5, 16, 8)
  li    a0, 0
  ret

  .bss
  .balign 4096
cold:
  .zero 64 * 64
warm:
  .zero 256
outbuf:
  .zero 64
  .balign 64
evict:
  .zero 64 * 768 + 64 * 12 * 64
