/*
 * mut_jalr_pred.S - a return (JALR with rs1 = ra, rd = x0) whose sum rs1 + offset is odd
 * jumps to the sum with bit 0 cleared (unprivileged specification, JALR): the return
 * address that the return stack predicts is then the right target, not a mispredict.
 * Self-checking with bounds on the branch-mispredict event (selector 11 of mhpmevent, see
 * the register chapter); counter values are the core's own (Spike's hpm counters read
 * zero), so the test runs with --no-spike; the jumps themselves are compared with Spike
 * by mut_jalr_lsb.
 * Checked (N calls each, at most N / 4 mispredicts; predicted returns give one or two):
 *   1  returns through a plain return address (control of the bound);
 *   2  returns through the return address with bit 0 set (ori ra, ra, 1; ret);
 *   3  returns with offset 1 (jalr x0, 1(ra)).
 */
#include "elm_test.h"
#define N        64
#define BOUND    (N / 4)

  .option norvc
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    t0, 11
  csrw  mhpmevent3, t0

  /* 1 (control): plain returns */
  li    a0, 0
  li    s1, N
  csrw  mhpmcounter3, zero
1:
  call  plain_ret
  addi  s1, s1, -1
  bnez  s1, 1b
  csrr  a1, mhpmcounter3
  CHECK(a0, N, 11)
  li    t0, BOUND
  bgeu  a1, t0, fail_10

  /* 2: return address with bit 0 set */
  li    a0, 0
  li    s1, N
  csrw  mhpmcounter3, zero
2:
  call  odd_ret
  addi  s1, s1, -1
  bnez  s1, 2b
  csrr  a1, mhpmcounter3
  CHECK(a0, N, 21)
  li    t0, BOUND
  bgeu  a1, t0, fail_20

  /* 3: return with offset 1 */
  li    a0, 0
  li    s1, N
  csrw  mhpmcounter3, zero
3:
  call  off1_ret
  addi  s1, s1, -1
  bnez  s1, 3b
  csrr  a1, mhpmcounter3
  CHECK(a0, N, 31)
  li    t0, BOUND
  bgeu  a1, t0, fail_30

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

fail_10:
  li    t5, 10
  j     elm_fail
fail_20:
  li    t5, 20
  j     elm_fail
fail_30:
  li    t5, 30
  j     elm_fail

/* a0 += 1, plain return */
plain_ret:
  addi  a0, a0, 1
  ret

/* a0 += 1, returning through ra | 1 */
odd_ret:
  addi  a0, a0, 1
  ori   ra, ra, 1
  ret

/* a0 += 1, returning through ra + 1 */
off1_ret:
  addi  a0, a0, 1
  jalr  zero, 1(ra)
