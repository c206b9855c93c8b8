/*
 * snoop_reset.S - stores only, over the 64 KB window of the snoop BFM's random snoops.
 *
 * Run with +snoop_reset_ac (an Invalidate of a line never read, presented from the first
 * clock edge out of reset) and +snoop_cr_max=144, alone and with random snoops of every op
 * over the window (+snoop_pct, +snoop_base=0x80400000). Each pass stores two dwords into
 * every line of the window, so its lines go dirty and cleaning snoops are answered with
 * data; the program never loads from the window, so the data an Invalidate discards changes
 * no value compared with Spike.
 */
#include "elm_test.h"

#define WINDOW  0x80400000
#define LINES   1024
#define PASSES  2

  .text
  .globl main
main:
  li    s0, PASSES
  li    s3, 0x5eed0000
1:
  li    s1, WINDOW
  li    s2, LINES
2:
  add   t0, s1, s3
  sd    t0, 0(s1)
  sd    s0, 8(s1)
  addi  s1, s1, 64
  addi  s2, s2, -1
  bnez  s2, 2b
  addi  s0, s0, -1
  bnez  s0, 1b
  li    a0, 0
  ret
