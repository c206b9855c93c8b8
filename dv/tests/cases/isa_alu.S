/*
 * isa_alu.S - integer register/immediate arithmetic, logic, shifts and
 * compares, including the RV64 W forms (32-bit result sign-extended), LUI and
 * AUIPC.  Each check fails the test with its own code.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  li    s0, 0x0123456789abcdef
  li    s1, 0xfedcba9876543210
  li    s2, -1
  li    s3, 0x7fffffffffffffff
  li    s4, 0x8000000000000000

  add   a0, s0, s1
  CHECK(a0, 0xffffffffffffffff, 1)
  add   a0, s3, 1
  CHECK(a0, 0x8000000000000000, 2)
  sub   a0, s0, s1
  CHECK(a0, 0x02468acf13579bdf, 3)
  sub   a0, zero, s2
  CHECK(a0, 1, 4)
  addi  a0, s0, -1
  CHECK(a0, 0x0123456789abcdee, 5)
  addi  a0, zero, -2048
  CHECK(a0, -2048, 6)
  addw  a0, s3, s3
  CHECK(a0, -2, 7)
  li    t0, 0x7fffffff
  addiw a0, t0, 1
  CHECK(a0, 0xffffffff80000000, 8)
  subw  a0, zero, s4
  CHECK(a0, 0, 9)
  li    t0, 0x80000000
  subw  a0, t0, s2
  CHECK(a0, 0xffffffff80000001, 10)
  addiw a0, s1, 0
  CHECK(a0, 0x76543210, 11)

  li    s5, 0x0f0f1234ff00a5a5
  and   a0, s0, s5
  CHECK(a0, 0x01030024890085a5, 20)
  or    a0, s0, s5
  CHECK(a0, 0x0f2f5777ffabedef, 21)
  xor   a0, s0, s5
  CHECK(a0, 0x0e2c575376ab684a, 22)
  andi  a0, s0, -16
  CHECK(a0, 0x0123456789abcde0, 23)
  ori   a0, zero, 0x7ff
  CHECK(a0, 0x7ff, 24)
  xori  a0, s0, -1
  CHECK(a0, 0xfedcba9876543210, 25)

  sll   a0, s0, s2
  CHECK(a0, 0x8000000000000000, 30)
  li    t0, 68
  sll   a0, s0, t0
  CHECK(a0, 0x123456789abcdef0, 31)
  srl   a0, s4, t0
  CHECK(a0, 0x0800000000000000, 32)
  sra   a0, s4, t0
  CHECK(a0, 0xf800000000000000, 33)
  slli  a0, s0, 63
  CHECK(a0, 0x8000000000000000, 34)
  srli  a0, s2, 63
  CHECK(a0, 1, 35)
  srai  a0, s4, 63
  CHECK(a0, -1, 36)
  sllw  a0, s0, t0
  CHECK(a0, 0xffffffff9abcdef0, 37)
  li    t1, 33
  srlw  a0, s2, t1
  CHECK(a0, 0x7fffffff, 38)
  sraw  a0, s1, t1
  CHECK(a0, 0x3b2a1908, 39)
  slliw a0, s0, 31
  CHECK(a0, 0xffffffff80000000, 40)
  srliw a0, s2, 0
  CHECK(a0, -1, 41)
  srliw a0, s4, 4
  CHECK(a0, 0, 42)
  li    t0, 0x80000000
  sraiw a0, t0, 31
  CHECK(a0, -1, 43)
  srliw a0, t0, 31
  CHECK(a0, 1, 44)

  slt   a0, s4, s3
  CHECK(a0, 1, 50)
  slt   a0, s3, s4
  CHECK(a0, 0, 51)
  sltu  a0, s4, s3
  CHECK(a0, 0, 52)
  sltu  a0, zero, s2
  CHECK(a0, 1, 53)
  slti  a0, s2, 0
  CHECK(a0, 1, 54)
  slti  a0, s2, -1
  CHECK(a0, 0, 55)
  sltiu a0, s3, -1
  CHECK(a0, 1, 56)
  sltiu a0, zero, 1
  CHECK(a0, 1, 57)
  sltu  a0, s0, s0
  CHECK(a0, 0, 58)

  lui   a0, 0x80000
  CHECK(a0, 0xffffffff80000000, 60)
  lui   a0, 0x7ffff
  CHECK(a0, 0x7ffff000, 61)
1:
  auipc a0, 0
  la    a1, 1b
  CHECK_REG(a0, a1, 62)
2:
  auipc a0, 0x1
  la    a1, 2b
  sub   a0, a0, a1
  CHECK(a0, 0x1000, 63)
  /* x0 stays zero */
  addi  x0, s2, 5
  CHECK(x0, 0, 64)

  li    a0, 0
  ret
