/*
 * mut_rvc_far.S - C.J with offsets that set bits 8, 9 and 10 of its immediate, forward and
 * backward (RVC: imm[11|4|9:8|10|6|7|3:1|5] in bits 12..2). Short jumps leave these bits
 * equal to the sign and do not tell a wrong expansion of bits 10:8 from the right one.
 * The bytes a jump passes over are C.EBREAK: a wrong target traps, and the default trap
 * handler fails the test. Compared with Spike on every retired instruction.
 * Checked:
 *   1  every jump landed: t0 counts the 5 targets.
 */
#include "elm_test.h"
  .option rvc
  .text
  .globl main
main:
  li    t0, 0

  /* forward +256 (imm bit 8) */
  c.j   1f
  .fill 127, 2, 0x9002
1:
  addi  t0, t0, 1

  /* forward +512 (imm bit 9) */
  c.j   2f
  .fill 255, 2, 0x9002
2:
  addi  t0, t0, 1

  /* forward +1024 (imm bit 10) */
  c.j   3f
  .fill 511, 2, 0x9002
3:
  addi  t0, t0, 1

  /* backward -258 (imm bits 11:9 set, 8 clear) */
  j     5f
4:
  addi  t0, t0, 1
  j     6f
  .fill 125, 2, 0x9002
5:
  c.j   4b
  .fill 8, 2, 0x9002
6:

  /* backward -1540 (imm bits 11, 10 set, 9 clear, 8 set) */
  j     8f
7:
  addi  t0, t0, 1
  j     9f
  .fill 766, 2, 0x9002
8:
  c.j   7b
  .fill 8, 2, 0x9002
9:
  CHECK(t0, 5, 1)
  li    a0, 0
  ret
