/*
 * dbg_halt_amo.S - AMOs under debug halts: a halt request in the cycle an AMO starts is taken
 * before the AMO or after it retires (debug chapter, run control: a halt request is taken
 * like an interrupt; load-store unit chapter, LR, SC and AMOs: performed once).
 *
 * Run on the core with --no-spike and +dbg_seq=halt_gaps (the debugger halts and resumes at
 * random gaps of 10 to 220 cycles; at its last halt it sets s11 = x27 to 1). The loop
 * alternates amoadd.d and amoadd.w of 1 on one counter in main memory, with a short
 * dependent multiply chain between them, until s11 is set (at least 400 AMOs, at most
 * ITER_MAX).
 * Checks: 1 the halts ended within ITER_MAX AMOs, 2 every AMO returned the count of the AMOs
 * before it, 3 the counter equals the number of AMOs (an AMO performed and run again after
 * the halt makes it more).
 */
#include "elm_test.h"
#define ITER_MIN   400
#define ITER_MAX   20000

  .text
  .globl main
main:
  li    s11, 0
  la    s1, counter
  li    s2, 0
  li    s3, 1
  li    s4, 3
loop:
  andi  t0, s2, 1
  bnez  t0, 1f
  amoadd.d t1, s3, (s1)
  j     2f
1:
  amoadd.w t1, s3, (s1)
2:
  beq   t1, s2, 3f
  li    t5, 2
  j     elm_fail
3:
  mul   s4, s4, s4
  mul   s4, s4, s4
  ori   s4, s4, 3
  addi  s2, s2, 1
  li    t0, ITER_MAX
  bgeu  s2, t0, fail_limit
  li    t0, ITER_MIN
  bltu  s2, t0, loop
  beqz  s11, loop
  ld    t0, 0(s1)
  CHECK_REG(t0, s2, 3)
  li    a0, 0
  ret
fail_limit:
  TEST_FAIL(1)

  .data
  .balign 64
counter:
  .dword 0
