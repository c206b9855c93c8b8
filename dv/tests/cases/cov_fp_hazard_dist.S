/*
 * cov_fp_hazard_dist.S - FP producers of each class with FP consumers of each class
 * dispatched 0 to 40 instructions after them.
 *
 * Directed test for the FP hazard covergroup of the test plan (cg_fp_hazard: producer FMA,
 * FP misc, divide/square root or FP load; consumer FMA, FP misc, divide/square root or FP
 * store data; issue-packet distances 1 to 8 and far). Each producer writes f5 and is followed
 * by 0 to 40 independent integer instructions and then its consumer of f5, so that the
 * consumer arrives from before to well after the producer's wakeup (the fillers take
 * dispatch slots and integer ports, not the FP ports the consumer needs). Each producer reads
 * the previous pair's result (f7), so pairs do not overlap; a second sweep has producers
 * without that link (pairs overlap, which shifts the timing), and a third puts FP fillers
 * between an FP load and the store of its value. The divides take operands with a
 * special result (a zero dividend, a divisor of infinity), which the divide/square-root unit
 * answers two cycles after its start instead of after the recurrence. Then twenty adds of
 * one full-length divide fill the FP issue queue (its full bin). The whole block runs twice,
 * the first time with a cold I-cache.
 * Spike compares every retired instruction (FP results, flags and the stored data).
 * Registers: x10 = address of buf, x11 = 1, f24 = 3.0, f25 = 1.0, f26 = 0.0, f27 = +inf,
 * f5 producer result, f7 consumer result (3.0 at the start), x9 load address, x21 to x24
 * and f20 to f23 fillers, x30 pass count.
 */
#include "elm_test.h"

/* producers of f5; each reads f7, the previous pair's consumer result, so that it starts
 * only when that pair is done (the divide unit is idle again) */
.macro prod_fma
  fmul.d  f5, f7, f25
.endm
.macro prod_misc
  fadd.d  f5, f7, f26
.endm
.macro prod_div
  fdiv.d  f5, f26, f7
.endm
.macro prod_load
  fmv.x.d x9, f7
  and     x9, x9, x0
  add     x9, x9, x10
  fld     f5, 0(x9)
.endm

/* the same producers without the link to the previous pair (pairs overlap: other timing) */
.macro prod_fma_i
  fmul.d  f5, f24, f25
.endm
.macro prod_misc_i
  fadd.d  f5, f24, f26
.endm
.macro prod_div_i
  fdiv.d  f5, f26, f24
.endm
.macro prod_load_i
  fld     f5, 0(x10)
.endm

/* consumers of f5 (the store's pair passes f5 on as f7) */
.macro cons_fma
  fmul.d  f7, f5, f25
.endm
.macro cons_misc
  fadd.d  f7, f5, f26
.endm
.macro cons_div
  fdiv.d  f7, f5, f27
.endm
.macro cons_store
  fsd     f5, 8(x10)
  fsgnj.d f7, f5, f5
.endm

/* n independent integer fillers */
.macro fill n
  .if \n > 0
  addi  x21, x11, 1
  .endif
  .if \n > 1
  addi  x22, x11, 2
  .endif
  .if \n > 2
  addi  x23, x11, 3
  .endif
  .if \n > 3
  addi  x24, x11, 4
  .endif
  .if \n > 4
  fill  (\n - 4)
  .endif
.endm

/* n independent FP fillers (sign injections on the FP misc port) */
.macro fillf n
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
  fillf (\n - 4)
  .endif
.endm

/* an FP load, n FP fillers, an FP store of the loaded value */
.macro pairf n
  prod_load
  fillf \n
  cons_store
.endm

/* one producer, n fillers, one consumer */
.macro pair p, c, n
  prod_\p
  fill  \n
  cons_\c
.endm

/* every filler count for one producer and consumer */
.macro sweep p, c
  .set n, 0
  .rept 41
  pair  \p, \c, n
  .set n, n + 1
  .endr
.endm

/* FP load to FP store data with FP fillers */
.macro sweepf
  .set n, 0
  .rept 41
  pairf n
  .set n, n + 1
  .endr
.endm

/* every consumer for one producer */
.macro producer p
  sweep \p, fma
  sweep \p, misc
  sweep \p, div
  sweep \p, store
.endm

  .option norvc
  .text
  .globl main
main:
  la    x10, buf
  li    x11, 1
  li    x12, 3
  fcvt.d.l f24, x12
  fcvt.d.l f25, x11
  fmv.d.x f26, x0
  li    x12, 0x7ff0000000000000
  fmv.d.x f27, x12
  fsgnj.d f7, f24, f24
  li    x30, 2
1:
  producer fma
  producer misc
  producer div
  producer load
  producer fma_i
  producer misc_i
  producer div_i
  producer load_i
  sweepf
  /* FP queue full: twenty adds of the result of a full-length divide (3.0 / 1.0 is no
   * special case) wait in the FP issue queue, more than its entries */
  fdiv.d  f5, f24, f25
  .rept 20
  fadd.d  f7, f5, f26
  .endr
  addi  x30, x30, -1
  bnez  x30, 1b
  /* the last pair: f5 = buf[0] = 2.0 stored at buf + 8 */
  ld    x7, 8(x10)
  li    x12, 0x4000000000000000
  CHECK_REG(x7, x12, 1)
  TEST_PASS

  .data
  .balign 64
buf:
  .dword 0x4000000000000000, 0
