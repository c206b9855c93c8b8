/*
 * perf_fp_load_use.S - FP load-to-use probe. Part 1: independent pairs of an FP
 * load (FLD) and its consumer (FMUL.D on the FMA port, FADD.D on the misc port,
 * FSD as FP store data), two loads and two FP consumers per group of four, over
 * a 64-double L1-resident table: each consumer can issue as soon as its load's
 * wakeup allows, so the testbench's FP load probe (PERF fp_load_use) sees the
 * load-select to consumer-select distance (3 cycles with the speculative FP load
 * wakeup). Part 2, measured (mcycle/minstret): a dependent chase through a
 * 64-node list whose links are read as doubles, FLD then FMV.X.D into the next
 * address, 512 steps, which must end on node 0; a further 5 steps end on node
 * (5 * 21) mod 64. Every register write is compared with Spike.
 */
#include "elm_test.h"
#define N_NODES 64
#define STRIDE 21
  .text
  .globl main
main:
  /* table: tbl[i] = (double) (i + 1) */
  la    s0, tbl
  li    t0, 0
1:
  addi  t1, t0, 1
  fcvt.d.l ft0, t1
  slli  t2, t0, 3
  add   t2, t2, s0
  fsd   ft0, 0(t2)
  addi  t0, t0, 1
  li    t3, 64
  blt   t0, t3, 1b
  li    t1, 1
  fcvt.d.l fs0, t1            /* fs0 = 1.0 */
  fcvt.d.l fs1, zero          /* fs1 = 0.0 */
  la    s1, outbuf

  /* part 1: 64 rounds of 8 loads with their consumers, the table base moving by 64 bytes
   * modulo 512 so that the loads stay in the L1 */
  li    s2, 64
  li    s3, 0
2:
  add   a0, s0, s3
  fld   ft0, 0(a0)
  fld   ft1, 8(a0)
  fmul.d ft8, ft0, fs0
  fadd.d ft9, ft1, fs1
  fld   ft2, 16(a0)
  fld   ft3, 24(a0)
  fmul.d ft10, ft2, fs0
  fadd.d ft11, ft3, fs1
  fld   ft4, 32(a0)
  fld   ft5, 40(a0)
  fmul.d fa0, ft4, fs0
  fsd   ft5, 0(s1)
  fld   ft6, 48(a0)
  fld   ft7, 56(a0)
  fmul.d fa1, ft6, fs0
  fadd.d fa2, ft7, fs1
  addi  s3, s3, 64
  andi  s3, s3, 511
  addi  s2, s2, -1
  bnez  s2, 2b
  /* last round: base 63 * 64 mod 512 = 448, elements 56..63 hold 57..64 */
  fcvt.l.d a1, ft8
  CHECK(a1, 57, 1)
  fcvt.l.d a1, fa2
  CHECK(a1, 64, 2)
  ld    a1, 0(s1)
  fmv.x.d a2, ft5
  CHECK_REG(a1, a2, 3)

  /* part 2: the list next(i) = &node[(i + STRIDE) & 63], read by FLD */
  la    s0, nodes
  li    t0, 0
3:
  addi  t1, t0, STRIDE
  andi  t1, t1, N_NODES - 1
  slli  t1, t1, 4
  add   t1, t1, s0
  slli  t2, t0, 4
  add   t2, t2, s0
  sd    t1, 0(t2)
  sd    t0, 8(t2)
  addi  t0, t0, 1
  li    t3, N_NODES
  blt   t0, t3, 3b

  /* warm-up lap */
  mv    a0, s0
  li    t0, N_NODES
4:
  fld   ft0, 0(a0)
  fmv.x.d a0, ft0
  addi  t0, t0, -1
  bnez  t0, 4b
  CHECK_REG(a0, s0, 4)

  csrr  s4, mcycle
  csrr  s5, minstret
  li    t0, 512 / 8
5:
  .rept 8
  fld   ft0, 0(a0)
  fmv.x.d a0, ft0
  .endr
  addi  t0, t0, -1
  bnez  t0, 5b
  PERF_END(s4, s5)
  CHECK_REG(a0, s0, 5)

  li    t0, 5
6:
  fld   ft0, 0(a0)
  fmv.x.d a0, ft0
  addi  t0, t0, -1
  bnez  t0, 6b
  ld    a1, 8(a0)
  CHECK(a1, (5 * STRIDE) % N_NODES, 6)
  li    a0, 0
  ret

  .bss
  .balign 64
tbl:
  .zero 512
outbuf:
  .zero 64
nodes:
  .zero N_NODES * 16
