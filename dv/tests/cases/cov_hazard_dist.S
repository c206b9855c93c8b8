/*
 * cov_hazard_dist.S - multiply and divide producers with consumers dispatched 0 to 40
 * instructions after them.
 *
 * Directed test for the hazard covergroup of the test plan (producer multiply or divide;
 * consumer ALU, multiply, divide, load address, store address or store data; distances 0 to
 * 3 cycles). hazard_pairs puts up to 12 independent instructions between producer and
 * consumer, about three dispatch cycles: less than a divide takes, so its divide consumers
 * wait in the queue and issue at distance 0. Here each producer (writing x5) is followed by
 * 0, 2, ..., 40 independent FP sign injections and then its consumer (reading x5), so the
 * consumer arrives from before to after the producer's wakeup and is selected at every
 * distance of the bins (the fillers take dispatch slots, not the integer ports the consumer
 * needs: integer fillers, older than the consumer, would win the select). The divides are
 * REMU by all ones (quotient 0: the divider's early out, four cycles), so that the dependent
 * divide of one pair does not hold the divider for the next pair's producer. Then, for the
 * two-source consumers, the other source comes from a chain of 0 to 14 dependent ALU
 * instructions issued alongside the producer, so that the consumer becomes ready 0 to about
 * 14 cycles after the producer's result. The whole block runs twice, the first time with a
 * cold I-cache.
 * Spike compares every retired instruction (the consumers' results, loaded values and stored
 * data follow from the producers' values).
 * Registers: x10 = address of buf, x11 = 1, x12 = 3, x14 = all ones, x6 chain (all ones),
 * x5 producer result, x7 consumer result, f20 to f23 fillers (copies of f24 = 3), x30 pass
 * count.
 */
#include "elm_test.h"

/* producers: x5 = address of buf */
.macro prod_mul
  mul   x5, x10, x11
.endm
.macro prod_div
  remu  x5, x10, x14
.endm

/* consumers of x5 */
.macro cons_alu
  add   x7, x5, x12
.endm
.macro cons_mul
  mul   x7, x5, x12
.endm
.macro cons_div
  remu  x7, x5, x14
.endm
.macro cons_load
  ld    x7, 8(x5)
.endm
.macro cons_st_addr
  sd    x12, 16(x5)
.endm
.macro cons_st_data
  sd    x5, 24(x10)
.endm

/* n independent fillers: FP sign injections (FP issue queue and ports), so that they take
 * dispatch slots but no integer issue port from the consumer */
.macro fill n
  .if \n > 0
  fsgnj.d f20, f24, f24
  .endif
  .if \n > 1
  fsgnj.d f21, f24, f24
  .endif
  .if \n > 2
  fsgnj.d f22, f24, f24
  .endif
  .if \n > 3
  fsgnj.d f23, f24, f24
  .endif
  .if \n > 4
  fill  (\n - 4)
  .endif
.endm

/* one producer, n fillers, one consumer */
.macro pair p, c, n
  prod_\p
  fill  \n
  cons_\c
.endm

/* every filler count for one producer and consumer */
.macro sweep p, c
  .irp n, 0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 30, 32, 34, 36, 38, 40
  pair  \p, \c, \n
  .endr
.endm

/* n ALU instructions ending in x6 = x14 (all ones), from x14; none: x6 as it is (x14) */
.macro chain n
  .if \n > 0
  addi  x6, x14, 0
  .endif
  .if \n > 1
  .rept \n - 1
  addi  x6, x6, 0
  .endr
  .endif
.endm

/* consumers of x5 and of x6, the end of a chain issued alongside the producer */
.macro ccons_alu
  add   x7, x5, x6
.endm
.macro ccons_mul
  mul   x7, x5, x6
.endm
.macro ccons_div
  remu  x7, x5, x6
.endm

/* one producer, a chain of n in parallel, one consumer of both */
.macro cpair p, c, n
  prod_\p
  chain \n
  ccons_\c
.endm

/* every chain length for one producer and two-source consumer */
.macro csweep p, c
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14
  cpair \p, \c, \n
  .endr
.endm

/* every consumer for one producer */
.macro producer p
  sweep \p, alu
  sweep \p, mul
  sweep \p, div
  sweep \p, load
  sweep \p, st_addr
  sweep \p, st_data
.endm

  .option norvc
  .text
  .globl main
main:
  la    x10, buf
  li    x11, 1
  li    x12, 3
  li    x14, -1
  li    x6, -1
  fmv.d.x f24, x12
  li    x30, 2
1:
  producer mul
  producer div
  csweep mul, div
  csweep mul, mul
  csweep div, alu
  csweep div, mul
  csweep div, div
  addi  x30, x30, -1
  bnez  x30, 1b
  /* the last consumers: store data x5 = buf at buf + 24, store address 3 at buf + 16 */
  ld    x7, 24(x10)
  CHECK_REG(x7, x10, 1)
  ld    x7, 16(x10)
  CHECK(x7, 3, 2)
  fmv.x.d x7, f23
  CHECK(x7, 3, 3)
  TEST_PASS

  .data
  .balign 64
buf:
  .fill 8, 8, 0
