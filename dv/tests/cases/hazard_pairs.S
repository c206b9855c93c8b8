/*
 * hazard_pairs.S - register hazards of every producer and consumer class at short distances.
 *
 * Directed test for the hazard covergroup of the test plan (producer ALU, multiply, divide or
 * load; consumer ALU, multiply, divide, load address, store address or store data; distances
 * 0 to 3 cycles). Each pair is a producer writing x5, then 0 to 12 independent ALU
 * instructions (they delay the consumer's dispatch by up to three cycles at four a cycle),
 * then a consumer reading x5. The whole block runs three times, the first time with a cold
 * I-cache. Spike compares every retired instruction (the consumers' results, loaded values
 * and stored data follow from the producers' values).
 * Registers: x10 = address of buf, x11 = 1, x12 = 3, x13 = address of ptr (holds x10),
 * x5 producer result, x7 consumer result, x20 to x23 fillers, x30 loop count.
 */
#include "elm_test.h"

/* producers: x5 = address of buf, by each class */
.macro prod_alu
  add   x5, x10, x0
.endm
.macro prod_mul
  mul   x5, x10, x11
.endm
.macro prod_div
  divu  x5, x10, x11
.endm
.macro prod_load
  ld    x5, 0(x13)
.endm

/* consumers of x5 */
.macro cons_alu
  add   x7, x5, x12
.endm
.macro cons_mul
  mul   x7, x5, x12
.endm
.macro cons_div
  divu  x7, x5, x12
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

/* n independent fillers */
.macro fill n
  .if \n > 0
  addi  x20, x20, 1
  .endif
  .if \n > 1
  addi  x21, x21, 1
  .endif
  .if \n > 2
  addi  x22, x22, 1
  .endif
  .if \n > 3
  addi  x23, x23, 1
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
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  pair  \p, \c, \n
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
  la    x13, ptr
  sd    x10, 0(x13)
  li    x20, 0
  li    x21, 0
  li    x22, 0
  li    x23, 0
  li    x30, 3
1:
  producer alu
  producer mul
  producer div
  producer load
  addi  x30, x30, -1
  bnez  x30, 1b
  /* the fillers ran 3 times x 24 pairs x (0 + ... + 12) / 4 per register, rounded per pair */
  ld    x7, 24(x10)
  CHECK_REG(x7, x10, 1)
  ld    x7, 16(x10)
  CHECK(x7, 3, 2)
  TEST_PASS

  .data
  .balign 64
buf:
  .fill 8, 8, 0
ptr:
  .dword 0
