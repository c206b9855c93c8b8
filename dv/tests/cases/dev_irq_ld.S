/*
 * dev_irq_ld.S - an interrupt that becomes takeable in the cycle a device load starts is
 * taken before the load or after it retires, never with the load performed and not retired.
 *
 * Run on the core with --no-spike and +axi_dev_regs=60001000 (device test page, see
 * elm_devpage.h). 24 rounds k = 0..23 of: a device store that raises irq_m_ext; a load of the
 * slow word (a counted word answered 40 cycles later than other reads); k mod 6 NOPs; a load of
 * a counted word. The line rises while the store is out, so the interrupt meets the device
 * accesses that follow it at the ROB head (load-store unit chapter, Device accesses: no
 * interrupt is taken that would perform an access twice); each round waits until its interrupt
 * was taken. The handler records mepc, clears the line, waits until mip.MEIP is low and
 * returns.
 * Checks: 1 the counted word was read 24 times at the bus (a load performed at an interrupt and
 * again after MRET makes it more) and written once (before the rounds), 2 the last load
 * returned the value written, 3 24 interrupts taken, 4 all external (mcause), 5 each round's
 * interrupt taken within 20000 spins of its wait loop, 6 at least one taken at the slow load
 * (mepc), 7 the slow word read 24 times and written never.
 * An exception (not an interrupt) ends the test from the handler with code 50.
 */
#include "elm_test.h"
#include "elm_devpage.h"
#define ROUNDS   24
#define W_OFF    0x100

  .text
  .globl main
main:
  li    tp, DEV_PAGE
  li    s7, 0
  li    s10, 0
  li    s8, CAUSE_MEI
  li    t0, MIP_MEIP
  csrs  mie, t0
  li    t0, 0x7777
  sd    t0, W_OFF(tp)
  csrsi mstatus, MSTATUS_MIE

  .macro ROUND k, n
  li    t1, DEV_IRQ_EXT
  sd    t1, DEV_IRQ(tp)
7:
  ld    t2, DEV_SLOW(tp)
  .rept \n
  nop
  .endr
  ld    s3, W_OFF(tp)
  /* the round's interrupt is taken before the next round starts */
  li    t0, \k + 1
  li    t2, 20000
9:
  beq   s7, t0, 8f
  addi  t2, t2, -1
  bnez  t2, 9b
  li    t5, 5
  j     elm_fail
8:
  /* rounds whose interrupt was taken at the access marked 7 */
  la    t0, 7b
  bne   s9, t0, 6f
  addi  s10, s10, 1
6:
  .endm

  .set  k, 0
  .rept ROUNDS
  ROUND k, (k % 6)
  .set  k, k + 1
  .endr

  csrci mstatus, MSTATUS_MIE
  ld    t0, DEV_CNT + W_OFF(tp)
  li    t1, (ROUNDS << 32) | 1
  CHECK_REG(t0, t1, 1)
  CHECK(s3, 0x7777, 2)
  CHECK(s7, ROUNDS, 3)
  CHECK(s8, CAUSE_MEI, 4)
  ld    t0, DEV_CNT + DEV_SLOW(tp)
  li    t1, ROUNDS << 32
  CHECK_REG(t0, t1, 7)
  bnez  s10, 1f
  li    t5, 6                 /* no round met the access */
  j     elm_fail
1:
  li    a0, 0
  ret

/* Handler (elm_devpage.h). */
  DEV_IRQ_HANDLER(CAUSE_MEI, MIP_MEIP)
