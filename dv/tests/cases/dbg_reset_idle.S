/*
 * dbg_reset_idle.S - a register-only loop for Debug Module resets with snoops on the port.
 *
 * Run with +dbg_seq=ndmreset_loop or hartreset_loop, random snoops of lines the program
 * never reads (+snoop_base) and +snoop_cr_max=144, --no-spike (each reset restarts the
 * program at the boot address). After its first fetches the loop runs from the I-cache, so
 * the AXI port is quiet when a reset comes and the snoop channel is what the resets meet.
 * The loop sums N down to 1 and checks N(N+1)/2; it needs no memory, so a restart anywhere
 * is a fresh run.
 */
#include "elm_test.h"

#define N 6000

  .text
  .globl main
main:
  li    s0, N
  li    s1, 0
1:
  add   s1, s1, s0
  addi  s0, s0, -1
  bnez  s0, 1b
  li    t0, N * (N + 1) / 2
  CHECK_REG(s1, t0, 1)
  li    a0, 0
  ret
