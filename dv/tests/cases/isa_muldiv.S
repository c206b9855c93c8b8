/*
 * isa_muldiv.S - M extension: MUL/MULH/MULHSU/MULHU/MULW and the signed and
 * unsigned divide and remainder forms (64-bit and W), including the corner
 * cases the ISA defines without traps: division by zero (quotient all ones,
 * remainder = dividend) and signed overflow (most-negative / -1: quotient =
 * dividend, remainder 0), W forms ignoring the upper 32 operand bits, and
 * back-to-back dependent multiplies and divides.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  li    s0, 0x0123456789abcdef
  li    s1, -0x0fedcba987654321
  li    s2, 0x8000000000000000
  li    s3, -1
  li    s4, 7

  mul    a0, s0, s1
  CHECK(a0, 0xdddc927701a9e731, 1)
  mulh   a0, s0, s1
  CHECK(a0, 0xffede05ff528828b, 2)
  mulhu  a0, s0, s1
  CHECK(a0, 0x011125c77ed4507a, 3)
  mulhsu a0, s0, s1
  CHECK(a0, 0x011125c77ed4507a, 4)
  mulhsu a0, s1, s0
  CHECK(a0, 0xffede05ff528828b, 5)
  mulw   a0, s0, s1
  CHECK(a0, 0x01a9e731, 6)
  mulh   a0, s2, s2
  CHECK(a0, 0x4000000000000000, 7)
  mulhu  a0, s3, s3
  CHECK(a0, 0xfffffffffffffffe, 8)
  mulhsu a0, s3, s3
  CHECK(a0, -1, 9)
  mul    a0, s2, s3
  CHECK_REG(a0, s2, 10)
  li     t0, 0x7fffffff
  mulw   a0, t0, t0
  CHECK(a0, 1, 11)
  li     t0, 0x10000
  mulw   a0, t0, t0
  CHECK(a0, 0, 12)

  div    a0, s1, s4
  CHECK(a0, 0xfdb97530eca86420, 20)
  rem    a0, s1, s4
  CHECK(a0, -1, 21)
  divu   a0, s1, s4
  CHECK(a0, 0x224bbe557ef188b2, 22)
  remu   a0, s1, s4
  CHECK(a0, 1, 23)
  li     t0, 0x80001234
  li     t1, -3
  divw   a0, t0, t1
  CHECK(a0, 0x2aaaa499, 24)
  remw   a0, t0, t1
  CHECK(a0, -1, 25)
  li     t1, 3
  divuw  a0, t0, t1
  CHECK(a0, 0x2aaab0bc, 26)
  remuw  a0, t0, t1
  CHECK(a0, 0, 27)
  li     t0, 0x1234567800000064
  li     t1, 0xffffffff0000000a
  divw   a0, t0, t1
  CHECK(a0, 10, 28)
  remuw  a0, t0, t1
  CHECK(a0, 0, 29)

  /* division by zero */
  div    a0, s0, zero
  CHECK(a0, -1, 40)
  divu   a0, s0, zero
  CHECK(a0, -1, 41)
  rem    a0, s1, zero
  CHECK_REG(a0, s1, 42)
  remu   a0, s1, zero
  CHECK_REG(a0, s1, 43)
  divw   a0, s0, zero
  CHECK(a0, -1, 44)
  divuw  a0, s0, zero
  CHECK(a0, -1, 45)
  remw   a0, s0, zero
  CHECK(a0, 0xffffffff89abcdef, 46)
  remuw  a0, s1, zero
  CHECK(a0, 0x789abcdf, 47)

  /* signed overflow */
  div    a0, s2, s3
  CHECK_REG(a0, s2, 50)
  rem    a0, s2, s3
  CHECK(a0, 0, 51)
  li     t0, 0xffffffff80000000
  divw   a0, t0, s3
  CHECK(a0, 0xffffffff80000000, 52)
  remw   a0, t0, s3
  CHECK(a0, 0, 53)
  divu   a0, s2, s3
  CHECK(a0, 0, 54)
  remu   a0, s2, s3
  CHECK_REG(a0, s2, 55)

  /* dependent chain: ((s0 * 3) / 3) * 5 % 11 */
  li     t1, 3
  li     t2, 5
  li     t3, 11
  mul    a0, s0, t1
  div    a0, a0, t1
  mul    a0, a0, t2
  rem    a0, a0, t3
  li     a1, 0x0123456789abcdef * 5
  rem    a1, a1, t3
  CHECK_REG(a0, a1, 60)
  div    a2, a0, t1
  div    a2, a2, t1
  CHECK(a2, 0, 61)

  li    a0, 0
  ret
