/*
 * cov_hazard_multi.S - several consumers of one multiply or divide result, so that the
 * younger ones lose the select to the older ones and issue one, two or three cycles after
 * the earliest cycle.
 *
 * Directed test for the hazard covergroup of the test plan (distances 0 to 3). A consumer
 * that is ready in the queue when its producer wakes issues at distance 0; cov_hazard_dist
 * moves one consumer against its producer, which leaves the bins where the consumer must be
 * held back by the issue rules: a divide result towards load addresses at 1 to 3, towards a
 * multiply at 2 and a divide at 3, a multiply result towards a divide at 2. Here the
 * consumers are dispatched long before the producer's result (the divides run the full
 * recurrence: quotient = buf, not an early out) and compete for the same port:
 * - eight loads of x5 (the address pipes take one or two a cycle): distances 0 to 3;
 * - one to four multiplies of x5 (one a cycle on the multiply/divide port): 0 to 3;
 * - one to three multiplies of x5, then a divide of x5: the multiplies take the port in the
 *   cycles the divide could be selected, so it follows them (3 after a divide producer,
 *   2 after two multiplies of a multiply producer).
 * The whole block runs twice, the first time with a cold I-cache. Spike compares every
 * retired instruction.
 * Registers: x10 = address of buf, x13 = 3 * buf, x15 = 3, x11 = 1, x5 producer result
 * (= buf), x16 to x23 consumer results, x25 = 1 (from the last divide), x30 pass count.
 */
#include "elm_test.h"

/* producers: x5 = address of buf */
.macro prod_div
  divu  x5, x13, x15
.endm
.macro prod_mul
  mul   x5, x10, x11
.endm

/* eight loads of x5 */
.macro loads8
  ld    x16, 0(x5)
  ld    x17, 8(x5)
  ld    x18, 16(x5)
  ld    x19, 24(x5)
  ld    x20, 32(x5)
  ld    x21, 40(x5)
  ld    x22, 48(x5)
  ld    x23, 56(x5)
.endm

/* n multiplies of x5 (n = 0 to 4) */
.macro muls n
  .if \n > 0
  mul   x16, x5, x11
  .endif
  .if \n > 1
  mul   x17, x5, x15
  .endif
  .if \n > 2
  mul   x18, x5, x11
  .endif
  .if \n > 3
  mul   x19, x5, x15
  .endif
.endm

/* a divide of x5: quotient buf / 3 */
.macro div_of_x5
  divu  x20, x5, x15
.endm

/* results of a block, so that Spike sees them used */
.macro sum
  add   x24, x16, x17
  add   x24, x24, x18
  add   x24, x24, x19
  add   x24, x24, x20
.endm

  .option norvc
  .text
  .globl main
main:
  la    x10, buf
  li    x11, 1
  li    x15, 3
  mul   x13, x10, x15
  li    x30, 2
1:
  /* a divide producer towards eight loads */
  prod_div
  loads8
  sum
  /* a divide producer towards one to four multiplies */
  .irp n, 1, 2, 3, 4
  prod_div
  muls  \n
  sum
  .endr
  /* a divide producer towards zero to three multiplies, then a divide */
  .irp n, 0, 1, 2, 3
  prod_div
  muls  \n
  div_of_x5
  sum
  .endr
  /* a multiply producer towards zero to three multiplies, then a divide; the producer
   * reads the previous divide's result (x25 = 1), so that the divider is free again when
   * this block's divide becomes ready */
  .irp n, 0, 1, 2, 3
  sltu  x25, x0, x20
  mul   x5, x10, x25
  muls  \n
  div_of_x5
  sum
  .endr
  /* a multiply producer towards eight loads */
  prod_mul
  loads8
  sum
  addi  x30, x30, -1
  bnez  x30, 1b
  /* x5 = buf; the last loads read buf[0] and buf[7] */
  CHECK_REG(x5, x10, 1)
  CHECK(x16, 0x11, 2)
  CHECK(x23, 0x88, 3)
  TEST_PASS

  .data
  .balign 64
buf:
  .dword 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77, 0x88
