/*
 * dev_irq_csr.S - an interrupt held off by a CSR access and takeable in the cycle the device
 * store after it starts is taken before the store or after it retires, never with the store
 * performed and not retired.
 *
 * Run on the core with --no-spike and +axi_dev_regs=60001000 (device test page, see
 * elm_devpage.h). ROUNDS rounds k of: a device store that arms irq_m_timer to rise 1 + k mod 48
 * cycles after the store's write; li t1, 0x7000 + k; csrrw t2, mscratch, t1 (no interrupt is
 * taken while a CSR access is out, commit chapter, Interrupts); (k / 48) mod 3 NOPs; the store
 * of t1 to a counted word. The handler records mepc, clears the line, waits until mip.MTIP is
 * low and returns. The rounds sweep the cycle in which the line rises over the CSR access and
 * the store after it (load-store unit chapter, Device accesses: no interrupt is taken that
 * would perform the access twice).
 * Checks: 1 the counted word was written ROUNDS times at the bus (a store performed again after
 * MRET makes it more) and read never, 2 its last value is 0x7000 + ROUNDS - 1, 3 every round's
 * interrupt was taken (ROUNDS), 4 every interrupt was a timer one (mcause), 5 a round's
 * interrupt was taken within 20000 spins of its wait loop, 6 at least one round's interrupt was
 * taken at the store (mepc).
 * An exception (not an interrupt) ends the test from the handler with code 50.
 */
#include "elm_test.h"
#include "elm_devpage.h"
#define ROUNDS   144
#define W_OFF    0x100

  .text
  .globl main
main:
  li    tp, DEV_PAGE
  li    s7, 0
  li    s10, 0
  li    s8, CAUSE_MTI
  li    t0, MIP_MTIP
  csrs  mie, t0
  csrsi mstatus, MSTATUS_MIE

  .macro ROUND k, n
  li    t1, 1 + (\k % 48)
  sd    t1, DEV_ARM(tp)
  li    t1, 0x7000 + \k
  csrrw t2, mscratch, t1
  .rept \n
  nop
  .endr
7:
  sd    t1, W_OFF(tp)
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
  ROUND k, ((k / 48) % 3)
  .set  k, k + 1
  .endr

  csrci mstatus, MSTATUS_MIE
  ld    t0, DEV_CNT + W_OFF(tp)
  li    t1, ROUNDS
  CHECK_REG(t0, t1, 1)
  ld    t0, W_OFF(tp)
  CHECK(t0, 0x7000 + ROUNDS - 1, 2)
  CHECK(s7, ROUNDS, 3)
  CHECK(s8, CAUSE_MTI, 4)
  bnez  s10, 1f
  li    t5, 6                 /* no round met the access */
  j     elm_fail
1:
  li    a0, 0
  ret

/* Handler (elm_devpage.h). */
  DEV_IRQ_HANDLER(CAUSE_MTI, MIP_MTIP)
