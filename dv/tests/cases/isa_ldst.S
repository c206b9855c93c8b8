/*
 * isa_ldst.S - loads and stores of every size (byte, half, word, double),
 * sign and zero extension at every byte offset, store merging in one double
 * word, store-to-load forwarding with partial overlap, negative offsets,
 * loads into x0, and accesses in two different cache lines of one page.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  la    s0, buf
  li    s1, 0x8877665544332211
  li    s2, 0xf0e1d2c3b4a59687
  sd    s1, 0(s0)
  sd    s2, 8(s0)

  /* byte loads at every offset of the second double word (sign bit set) */
  lb    a0, 8(s0)
  CHECK(a0, 0xffffffffffffff87, 1)
  lbu   a0, 8(s0)
  CHECK(a0, 0x87, 2)
  lb    a0, 9(s0)
  CHECK(a0, 0xffffffffffffff96, 3)
  lb    a0, 10(s0)
  CHECK(a0, 0xffffffffffffffa5, 4)
  lbu   a0, 11(s0)
  CHECK(a0, 0xb4, 5)
  lb    a0, 12(s0)
  CHECK(a0, 0xffffffffffffffc3, 6)
  lb    a0, 13(s0)
  CHECK(a0, 0xffffffffffffffd2, 7)
  lbu   a0, 14(s0)
  CHECK(a0, 0xe1, 8)
  lb    a0, 15(s0)
  CHECK(a0, 0xfffffffffffffff0, 9)
  lb    a0, 0(s0)
  CHECK(a0, 0x11, 10)

  /* half words */
  lh    a0, 8(s0)
  CHECK(a0, 0xffffffffffff9687, 11)
  lhu   a0, 8(s0)
  CHECK(a0, 0x9687, 12)
  lh    a0, 14(s0)
  CHECK(a0, 0xfffffffffffff0e1, 13)
  lh    a0, 2(s0)
  CHECK(a0, 0x4433, 14)
  lhu   a0, 6(s0)
  CHECK(a0, 0x8877, 15)

  /* words */
  lw    a0, 8(s0)
  CHECK(a0, 0xffffffffb4a59687, 16)
  lwu   a0, 8(s0)
  CHECK(a0, 0xb4a59687, 17)
  lw    a0, 12(s0)
  CHECK(a0, 0xfffffffff0e1d2c3, 18)
  lw    a0, 0(s0)
  CHECK(a0, 0x44332211, 19)
  lwu   a0, 4(s0)
  CHECK(a0, 0x88776655, 20)

  /* double */
  ld    a0, 8(s0)
  CHECK_REG(a0, s2, 21)

  /* store merging: bytes, halves and a word into one double word */
  sd    zero, 16(s0)
  li    t0, 0xab
  sb    t0, 16(s0)
  li    t0, 0x1cd
  sb    t0, 17(s0)
  li    t0, 0x12345678
  sh    t0, 18(s0)
  li    t0, 0x9abcdef0
  sw    t0, 20(s0)
  ld    a0, 16(s0)
  CHECK(a0, 0x9abcdef05678cdab, 22)

  /* forwarding with partial overlap: load wider than the youngest store */
  sd    s1, 24(s0)
  li    t0, 0xee
  sb    t0, 27(s0)
  lw    a0, 24(s0)
  CHECK(a0, 0xffffffffee332211, 23)
  ld    a0, 24(s0)
  CHECK(a0, 0x88776655ee332211, 24)
  /* narrower load from a wider store */
  sd    s2, 32(s0)
  lhu   a0, 36(s0)
  CHECK(a0, 0xd2c3, 25)
  lb    a0, 39(s0)
  CHECK(a0, 0xfffffffffffffff0, 26)

  /* negative offsets and a load into x0 (no write) */
  addi  s3, s0, 64
  sd    s2, -8(s3)
  ld    a0, -8(s3)
  CHECK_REG(a0, s2, 27)
  lw    x0, -8(s3)
  CHECK(x0, 0, 28)
  sw    s1, -16(s3)
  lwu   a0, -16(s3)
  CHECK(a0, 0x44332211, 29)

  /* other cache line, then back to the first one */
  li    t0, 0x5a5a5a5a5a5a5a5a
  sd    t0, 128(s0)
  sh    s2, 130(s0)
  ld    a0, 128(s0)
  CHECK(a0, 0x5a5a5a5a96875a5a, 30)
  ld    a0, 0(s0)
  CHECK_REG(a0, s1, 31)

  /* read back preinitialised .data with all sizes */
  la    s4, pattern
  ld    a0, 0(s4)
  CHECK(a0, 0x0807060504030201, 32)
  lw    a0, 4(s4)
  CHECK(a0, 0x08070605, 33)
  lhu   a0, 2(s4)
  CHECK(a0, 0x0403, 34)
  lbu   a0, 7(s4)
  CHECK(a0, 0x08, 35)
  lb    a0, 8(s4)
  CHECK(a0, -1, 36)

  li    a0, 0
  ret

  .data
  .balign 64
buf:
  .zero 192
pattern:
  .byte 1, 2, 3, 4, 5, 6, 7, 8, 0xff, 0, 0, 0, 0, 0, 0, 0
