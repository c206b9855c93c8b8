/*
 * mut_load_miss_use.S - integer consumers issued right behind the load wakeup of a load
 * that then does not return its data in the hit latency (the wakeup is withdrawn): the
 * consumers must run again with the loaded value. Each load reads a line that no earlier
 * access touched (a D-cache miss), and its consumers already wait in the integer queue.
 * Compared with Spike on every retired instruction, and self-checking on sums computed
 * from the table (each line holds 0x1000 + 3 * i in its first double word).
 * Checked:
 *   1  64 missing loads, each with an add on the loaded value and an add of that into a
 *      running sum (sum of 2 * (0x1000 + 3 * i));
 *   2  64 missing loads with a shift, an xor and a compare on the loaded value (the
 *      compare's count of values above the middle);
 *   3  a store followed by a wider load of the same double word (forwarding cannot
 *      serve it) with an add on the loaded value.
 */
#include "elm_test.h"
#define LINES    64
#define LINE_B   64

  .option norvc
  .text
  .globl main
main:
  /* 1: missing loads, add on the value, add into a sum */
  la    a1, tab_a
  li    s1, LINES
  li    s2, 0
1:
  ld    t1, 0(a1)
  add   t2, t1, t1
  add   s2, s2, t2
  addi  a1, a1, LINE_B
  addi  s1, s1, -1
  bnez  s1, 1b
  /* sum over i < 64 of 2 * (0x1000 + 3 * i) = 2 * (64 * 0x1000 + 3 * 2016) */
  li    t0, 2 * (LINES * 0x1000 + 3 * 2016)
  CHECK_REG(s2, t0, 1)

  /* 2: missing loads, shift, xor and compare on the value */
  la    a1, tab_b
  li    s1, LINES
  li    s3, 0
  li    s4, 0
  li    s5, 0x1000 + 3 * 32
2:
  ld    t1, 0(a1)
  slli  t2, t1, 3
  xor   s3, s3, t2
  sltu  t3, s5, t1
  add   s4, s4, t3
  addi  a1, a1, LINE_B
  addi  s1, s1, -1
  bnez  s1, 2b
  /* values 0x1000 + 3 * i above 0x1000 + 96: i = 33 .. 63 */
  CHECK(s4, 31, 2)

  /* 3: store of a word, wider load of its double word, add on the value */
  la    a1, fwd
  li    s6, 0
  li    s1, 16
3:
  li    t0, 0x5a5a5a5a
  sw    t0, 4(a1)
  ld    t1, 0(a1)
  add   t2, t1, s1
  add   s6, s6, t2
  addi  a1, a1, 8
  addi  s1, s1, -1
  bnez  s1, 3b
  /* each double word: 0x5a5a5a5a in the upper word, 0x11 in the lower; plus 16 .. 1:
   * (16 * 0x5a5a5a5a00000011 + 136) mod 2^64 */
  li    t0, 0xa5a5a5a000000198
  CHECK_REG(s6, t0, 3)

  li    a0, 0
  ret

  .data
  .balign LINE_B
tab_a:
  .set i, 0
  .rept LINES
  .dword 0x1000 + 3 * i
  .fill (LINE_B / 8) - 1, 8, 0
  .set i, i + 1
  .endr
tab_b:
  .set i, 0
  .rept LINES
  .dword 0x1000 + 3 * i
  .fill (LINE_B / 8) - 1, 8, 0
  .set i, i + 1
  .endr
  .balign LINE_B
fwd:
  .fill 16, 8, 0x11
