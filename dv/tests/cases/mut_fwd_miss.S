/*
 * mut_fwd_miss.S - loads that take some bytes from an older store still in the store queue
 * and the other bytes from a line that misses in the D-cache.
 *
 * Each of 16 lines of buf is touched here for the first time: a byte store to byte 3 of
 * the line's first doubleword, then at once a doubleword load of it. The load finds the
 * store's byte in the store queue and the other seven bytes in a line that is not in the
 * cache: it waits for the refill and must then merge the store's byte again (the refill
 * beat alone is not its result). A halfword store and a word load over it do the same for
 * the second doubleword of the line. Checked against the values the loads must return
 * (checks 1 and 2) and by Spike, which compares every retired load.
 * Registers: s4 = line address, s1 line count, t0/t1 loaded values, t2/t3 expected.
 */
#include "elm_test.h"
#define LINES    16

  .option norvc
  .text
  .globl main
main:
  la    s4, buf
  li    s1, LINES
  li    s2, 0xa5
  li    s3, 0x5a5a
1:
  sb    s2, 3(s4)           /* one byte of the first doubleword */
  ld    t0, 0(s4)           /* seven bytes from the missing line, one from the store */
  sh    s3, 10(s4)          /* two bytes of the second doubleword */
  lwu   t1, 8(s4)           /* two bytes from the line, two from the store */
  /* expected: the line's pattern (0x1111111111111111 in every doubleword) with the
   * stored bytes in place */
  li    t2, 0x11111111a5111111
  bne   t0, t2, fail_1
  li    t3, 0x5a5a1111
  bne   t1, t3, fail_2
  addi  s4, s4, 64
  addi  s1, s1, -1
  bnez  s1, 1b
  TEST_PASS

fail_1:
  TEST_FAIL(1)
fail_2:
  TEST_FAIL(2)

  .data
  .balign 64
buf:
  .rept LINES * 8
  .dword 0x1111111111111111
  .endr
