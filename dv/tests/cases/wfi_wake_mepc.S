/*
 * wfi_wake_mepc.S - the interrupt that ends a WFI sleep is taken at the instruction after the
 * WFI, before anything after it is performed (privileged specification, WFI: mepc = pc + 4;
 * commit chapter, Interrupts).
 *
 * Run on the core with --no-spike, +axi_dev_regs=60001000 (device test page, see
 * elm_devpage.h) and a late refill of the lines the rounds store to
 * (+axi_drop_addr=80100000 +axi_drop_hi=80100400 +axi_drop_reads +axi_late_cycles=3600).
 * mie.MTIE is set; ten rounds r of: a marker store to a counted device word; arm the timer
 * line to rise D(r) cycles later (200 to 3200, a table); a store to a fresh main-memory line
 * (a write-allocate miss whose refill is answered 3600 cycles late, so that a bus
 * transaction is open and the core clock keeps running through the sleep, as the safety
 * chapter's clock gating gives); csrsi mstatus, MIE; wfi; csrci mstatus, MIE;
 * csrr t1, mip; a store of t1 to the device. The handler records mcause and mepc, clears the
 * line and waits until mip.MTIP is low.
 * Checks per round r (code 10 + 4r + c): c = 0 one interrupt taken in the round, c = 1 mepc
 * is the instruction after the WFI, c = 2 mcause is the machine timer interrupt; at the end
 * 60 the marker word was written 10 times.
 * An exception (not an interrupt) ends the test from the handler with code 50.
 */
#include "elm_test.h"
#include "elm_devpage.h"
#define ROUNDS     10
#define M_OFF      0x100
#define MIP_OFF    0x108
#define LATE_BASE  0x80100000

  .text
  .globl main
main:
  li    tp, DEV_PAGE
  li    s7, 0
  li    s10, 0                /* round */
  la    s6, delays
  li    s5, LATE_BASE
  li    t0, MIP_MTIP
  csrs  mie, t0
round:
  addi  t0, s10, 0x40
  sd    t0, M_OFF(tp)
  slli  t0, s10, 3
  add   t0, t0, s6
  ld    t0, 0(t0)
  sd    t0, DEV_ARM(tp)
  slli  t0, s10, 6
  add   t0, t0, s5
  sd    s10, 0(t0)
  csrsi mstatus, MSTATUS_MIE
wfi_pc:
  wfi
wfi_next:
  csrci mstatus, MSTATUS_MIE
  csrr  t1, mip
  sd    t1, MIP_OFF(tp)
  /* checks of the round: code 10 + 4r + c */
  slli  s3, s10, 2
  addi  s3, s3, 10
  addi  t0, s10, 1
  beq   s7, t0, 1f
  mv    t5, s3
  j     elm_fail
1:
  la    t0, wfi_next
  beq   s9, t0, 2f
  addi  t5, s3, 1
  j     elm_fail
2:
  li    t0, CAUSE_MTI
  beq   s8, t0, 3f
  addi  t5, s3, 2
  j     elm_fail
3:
  addi  s10, s10, 1
  li    t0, ROUNDS
  bltu  s10, t0, round
  ld    t0, DEV_CNT + M_OFF(tp)
  CHECK(t0, ROUNDS, 60)
  li    a0, 0
  ret

/* Handler: record, clear the line (and the arm), wait until mip.MTIP is low, return. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  addi  s7, s7, 1
  csrr  s8, mcause
  csrr  s9, mepc
  bltz  s8, 2f
  li    t5, 50                /* an exception: end the test (no return to it) */
  j     elm_fail
2:
  sd    zero, DEV_IRQ(tp)
1:
  csrr  t4, mip
  andi  t4, t4, MIP_MTIP
  bnez  t4, 1b
  mret

  .data
  .balign 8
delays:
  .dword 200, 1530, 870, 3200, 410, 2650, 1190, 2210, 640, 2980
