/*
 * mut_jalr_lsb.S - JALR whose sum rs1 + offset is odd: the target is the sum with bit 0
 * cleared (unprivileged specification, JALR), so the jump lands on the even address and
 * no exception is taken. Compared with Spike on every retired instruction (pc and
 * register values), and self-checking on the link values.
 * Checked:
 *   1  odd rs1, offset 0;
 *   2  even rs1, offset 1;
 *   3  odd rs1, offset 2 (rs1 + offset odd again);
 *   4  odd rs1, negative odd offset -3 (rs1 + offset even: the plain case, for contrast);
 *   5  a return through a return address with bit 0 set (ret, rd = x0);
 *   6  c.jr and c.jalr with bit 0 of rs1 set;
 *   7  an odd JALR target in a loop of 16 iterations (target predicted after the first);
 *   8  rd = rs1 with an odd sum: the link value replaces rs1.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)

  /* 1: odd rs1, offset 0 */
  la    t0, 1f
  addi  t0, t0, 1
  jalr  t1, 0(t0)
11:
  j     fail_jump
1:
  la    t2, 11b
  CHECK_REG(t1, t2, 1)

  /* 2: even rs1, offset 1 */
  la    t0, 2f
  jalr  t1, 1(t0)
12:
  j     fail_jump
2:
  la    t2, 12b
  CHECK_REG(t1, t2, 2)

  /* 3: odd rs1, offset 2 */
  la    t0, 3f - 1
  jalr  t1, 2(t0)
13:
  j     fail_jump
3:
  la    t2, 13b
  CHECK_REG(t1, t2, 3)

  /* 4: odd rs1, offset -3: the sum is even */
  la    t0, 4f + 3
  jalr  t1, -3(t0)
14:
  j     fail_jump
4:
  la    t2, 14b
  CHECK_REG(t1, t2, 4)

  /* 5: return through a return address with bit 0 set */
  li    a0, 5
  call  odd_ret
  CHECK(a0, 6, 5)

  /* 6: c.jr and c.jalr with bit 0 of rs1 set */
  .option push
  .option rvc
  la    t0, 6f + 1
  c.jr  t0
  j     fail_jump
6:
  la    t0, 16f + 1
  c.jalr t0
26:
  j     fail_jump
16:
  la    t2, 26b
  CHECK_REG(ra, t2, 6)
  .option pop

  /* 7: the same odd target 16 times */
  li    s1, 0
  li    s2, 0
7:
  la    t0, 17f + 1
  jalr  t1, 0(t0)
  j     fail_jump
17:
  addi  s2, s2, 3
  addi  s1, s1, 1
  li    t2, 16
  blt   s1, t2, 7b
  CHECK(s2, 48, 7)

  /* 8: rd = rs1, odd sum */
  la    t0, 8f - 7
  jalr  t0, 8(t0)
18:
  j     fail_jump
8:
  la    t2, 18b
  CHECK_REG(t0, t2, 8)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

fail_jump:
  li    t5, 99
  j     elm_fail

/* odd_ret(x) = x + 1, returning through ra | 1 */
odd_ret:
  addi  a0, a0, 1
  ori   ra, ra, 1
  ret
