/*
 * dbg_wfi.S - a halt request while the hart sleeps in WFI.
 *
 * Run with +dbg_seq=wfi +dbg_at=3000 --dbg-check. mie.MTIE is set with mstatus.MIE clear and
 * the testbench's timer line stays idle: the WFI sleeps (the core clock gated) until the halt
 * request wakes it; debug mode is entered at the instruction after the WFI (dpc), the
 * registers read are compared with Spike's state, and the resumed program ends normally. On
 * Spike, whose timer interrupt is pending from reset, the WFI retires at once.
 */
#include "elm_test.h"

  .text
  .globl main
main:
  csrci mstatus, 8
  li    t0, (1 << 7)
  csrs  mie, t0
  li    s0, 0x1234
  li    s1, 0x5678
  wfi
  csrc  mie, t0
  add   s2, s0, s1
  li    t0, 0x68ac
  CHECK_REG(s2, t0, 1)
  /* keep running while the debugger's sequence ends (it waits +dbg_gap cycles) */
  li    t1, 3000
1:
  addi  t1, t1, -1
  bnez  t1, 1b
  li    a0, 0
  ret
