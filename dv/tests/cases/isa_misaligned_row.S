/*
 * isa_misaligned_row.S - misaligned loads and stores inside one 16-byte row.
 * The buffer holds byte value (i & 0xff) at byte i, so a little-endian access
 * of n bytes at offset o reads bytes o .. o+n-1. Expected values are written
 * here from that rule. Stores write a known pattern into a zeroed area and are
 * checked with byte loads. Self-checking: Spike traps on misaligned accesses
 * (this core performs them in hardware), so the run has no commit comparison.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  la    s0, buf
  /* fill: byte i = i & 0xff over the whole buffer */
  li    t0, 0
  li    t1, 512
1:
  add   t2, s0, t0
  sb    t0, 0(t2)
  addi  t0, t0, 1
  blt   t0, t1, 1b
  li    t0, 1
  add   t0, t0, s0
  lh    a0, 0(t0)
  CHECK(a0, 0x0000000000000201, 1)
  li    t0, 5
  add   t0, t0, s0
  lhu   a0, 0(t0)
  CHECK(a0, 0x0000000000000605, 2)
  li    t0, 2
  add   t0, t0, s0
  lw    a0, 0(t0)
  CHECK(a0, 0x0000000005040302, 3)
  li    t0, 9
  add   t0, t0, s0
  lwu   a0, 0(t0)
  CHECK(a0, 0x000000000c0b0a09, 4)
  li    t0, 11
  add   t0, t0, s0
  lw    a0, 0(t0)
  CHECK(a0, 0x000000000e0d0c0b, 5)
  li    t0, 1
  add   t0, t0, s0
  ld    a0, 0(t0)
  CHECK(a0, 0x0807060504030201, 6)
  li    t0, 7
  add   t0, t0, s0
  ld    a0, 0(t0)
  CHECK(a0, 0x0e0d0c0b0a090807, 7)
  li    t0, 17
  add   t0, t0, s0
  lh    a0, 0(t0)
  CHECK(a0, 0x0000000000001211, 8)
  li    t0, 38
  add   t0, t0, s0
  lw    a0, 0(t0)
  CHECK(a0, 0x0000000029282726, 9)
  li    t0, 68
  add   t0, t0, s0
  ld    a0, 0(t0)
  CHECK(a0, 0x4b4a494847464544, 10)
  li    t1, 240
  add   t1, t1, s0
  sd    zero, 0(t1)
  sd    zero, 8(t1)
  sd    zero, 16(t1)
  sd    zero, 24(t1)
  sd    zero, 32(t1)
  sd    zero, 40(t1)
  sd    zero, 48(t1)
  sd    zero, 56(t1)
  sd    zero, 64(t1)
  sd    zero, 72(t1)
  /* sh at offset 3 of the zeroed area */
  li    t0, 256 + 3
  add   t0, t0, s0
  li    a1, 0x2211
  sh    a1, 0(t0)
  lbu   a0, -1(t0)
  CHECK(a0, 0x0, 11)
  lbu   a0, 0(t0)
  CHECK(a0, 0x11, 12)
  lbu   a0, 1(t0)
  CHECK(a0, 0x22, 13)
  lbu   a0, 2(t0)
  CHECK(a0, 0x0, 14)
  li    t1, 240
  add   t1, t1, s0
  sd    zero, 0(t1)
  sd    zero, 8(t1)
  sd    zero, 16(t1)
  sd    zero, 24(t1)
  sd    zero, 32(t1)
  sd    zero, 40(t1)
  sd    zero, 48(t1)
  sd    zero, 56(t1)
  sd    zero, 64(t1)
  sd    zero, 72(t1)
  /* sw at offset 5 of the zeroed area */
  li    t0, 256 + 5
  add   t0, t0, s0
  li    a1, 0x44332211
  sw    a1, 0(t0)
  lbu   a0, -1(t0)
  CHECK(a0, 0x0, 15)
  lbu   a0, 0(t0)
  CHECK(a0, 0x11, 16)
  lbu   a0, 1(t0)
  CHECK(a0, 0x22, 17)
  lbu   a0, 2(t0)
  CHECK(a0, 0x33, 18)
  lbu   a0, 3(t0)
  CHECK(a0, 0x44, 19)
  lbu   a0, 4(t0)
  CHECK(a0, 0x0, 20)
  li    t1, 240
  add   t1, t1, s0
  sd    zero, 0(t1)
  sd    zero, 8(t1)
  sd    zero, 16(t1)
  sd    zero, 24(t1)
  sd    zero, 32(t1)
  sd    zero, 40(t1)
  sd    zero, 48(t1)
  sd    zero, 56(t1)
  sd    zero, 64(t1)
  sd    zero, 72(t1)
  /* sd at offset 1 of the zeroed area */
  li    t0, 256 + 1
  add   t0, t0, s0
  li    a1, 0x8877665544332211
  sd    a1, 0(t0)
  lbu   a0, -1(t0)
  CHECK(a0, 0x0, 21)
  lbu   a0, 0(t0)
  CHECK(a0, 0x11, 22)
  lbu   a0, 1(t0)
  CHECK(a0, 0x22, 23)
  lbu   a0, 2(t0)
  CHECK(a0, 0x33, 24)
  lbu   a0, 3(t0)
  CHECK(a0, 0x44, 25)
  lbu   a0, 4(t0)
  CHECK(a0, 0x55, 26)
  lbu   a0, 5(t0)
  CHECK(a0, 0x66, 27)
  lbu   a0, 6(t0)
  CHECK(a0, 0x77, 28)
  lbu   a0, 7(t0)
  CHECK(a0, 0x88, 29)
  lbu   a0, 8(t0)
  CHECK(a0, 0x0, 30)
  li    a0, 0
  ret

  .data
  .balign 4096
buf:
  .space 512
