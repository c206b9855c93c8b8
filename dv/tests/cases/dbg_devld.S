/*
 * dbg_devld.S - a running program whose loads are mostly device loads, for halts with a
 * device load outstanding.
 *
 * Run with +dbg_seq=halt_regs, +axi_lat_min=200 +axi_lat_max=200 and --dbg-check: every
 * iteration of the loop loads a doubleword from the device region (0x6000_0100, performed
 * once at the ROB head, about 200 cycles each), so a halt request almost always finds one
 * outstanding; debug mode is entered after it completes (the halt latency the debug model
 * prints is then the rest of that access, up to about 200 cycles, where a halt taken at once
 * takes 6 to 30 cycles in this testbench), the registers read are compared with Spike's state,
 * and the resumed program ends normally, compared with Spike. (A latency much longer than
 * 200 cycles would not fit the testbench's drain time after the final tohost store, itself a
 * device store that retires after its response.)
 */
#include "elm_test.h"
#define DEV_ADDR 0x60000100

  .text
  .globl main
main:
  li    s0, DEV_ADDR
  li    t0, 0x1111
  sd    t0, 0(s0)
  li    s1, 100           /* iterations */
  li    a0, 0
1:
  ld    t1, 0(s0)
  add   a0, a0, t1
  addi  t1, t1, 3
  sd    t1, 0(s0)
  xor   a1, a0, s1
  addi  s1, s1, -1
  bnez  s1, 1b
  li    a0, 0
  ret
