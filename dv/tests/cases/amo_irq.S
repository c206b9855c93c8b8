/*
 * amo_irq.S - atomics under random interrupts: an interrupt that becomes takeable in the
 * cycle an AMO starts is taken before the AMO or after it retires (load-store unit chapter,
 * LR, SC and AMOs: an atomic is performed once, at the ROB head).
 *
 * Run on the core with --no-spike and random pulses on irq_m_ext
 * (+irq_rand=1 +irq_rand_gap=6: a pulse of one reference cycle after a gap of 1 to 11, about
 * every 24 core cycles). 160 iterations alternate amoadd.d and amoadd.w of 1 on one counter
 * in main memory; the handler counts and returns.
 * Checks: 1 the counter is 160 (an AMO performed and then run again after MRET makes it
 * more), 2 every AMO returned the count of the AMOs before it, 3 at least 20 interrupts were
 * taken (else the run says nothing), 4 every trap was an external interrupt.
 * An exception (not an interrupt) ends the test from the handler with code 50.
 */
#include "elm_test.h"
#include "elm_devpage.h"
#define ITERS    160

  .text
  .globl main
main:
  li    s7, 0
  li    s8, CAUSE_MEI
  la    s1, counter
  li    s2, 0
  li    s3, 1
  li    t0, MIP_MEIP
  csrs  mie, t0
  csrsi mstatus, MSTATUS_MIE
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
  addi  s2, s2, 1
  li    t0, ITERS
  bltu  s2, t0, loop
  csrci mstatus, MSTATUS_MIE
  ld    t0, 0(s1)
  CHECK(t0, ITERS, 1)
  li    t0, 20
  bgeu  s7, t0, 4f
  li    t5, 3
  j     elm_fail
4:
  CHECK(s8, CAUSE_MEI, 4)
  li    a0, 0
  ret

/* Handler: count, keep a cause other than MEI, return (the pulse ends by itself). */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  addi  s7, s7, 1
  csrr  t4, mcause
  bltz  t4, 3f
  li    t5, 50                /* an exception: end the test (no return to it) */
  j     elm_fail
3:
  li    t3, CAUSE_MEI
  beq   t4, t3, 1f
  mv    s8, t4
1:
  mret

  .data
  .balign 64
counter:
  .dword 0
