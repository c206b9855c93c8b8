/*
 * snoop_wfi.S - a snoop of a line absent, clean or dirty while the hart sleeps in WFI.
 *
 * Run with +snoop_wfi_line=80400000 +snoop_wfi_stride=1000 +snoop_cr_max=144
 * +snoop_ready_pct=100. M-mode, mie.MTIE set, mstatus.MIE clear. Nine rounds, one line
 * each (a page apart): rounds 0-2 leave the line absent, 3-5 load it (present clean), 6-8
 * store to it (present dirty); then WFI. The snoop BFM sends round k's snoop 500 cycles into
 * the sleep, the ops in turn (Invalidate, Clean, CleanInvalidate), and raises the machine
 * timer line 5500 cycles after it for 32 cycles; its CR (and CD) must come within the
 * bound. After the wake-up a delay loop outlasts the timer line. At the end the line cleaned
 * and invalidated in round 8 is read back from memory (its CD data) and the line of round 7
 * from the cache; the line invalidated dirty in round 6 is not read (its data was
 * discarded). On Spike, whose timer interrupt is pending from reset, each WFI retires at
 * once.
 */
#include "elm_test.h"

#define MTIP    (1 << 7)
#define BASE    0x80400000
#define STRIDE  0x1000
#define ROUNDS  9
#define PAT     0x51e3a0c000000000

  .text
  .globl main
main:
  csrci mstatus, 8
  li    t0, MTIP
  csrs  mie, t0
  li    s0, BASE
  li    s1, 0
  li    s2, ROUNDS
  li    s3, 3
  li    s4, PAT
round:
  divu  t1, s1, s3
  beqz  t1, sleep
  addi  t1, t1, -1
  beqz  t1, clean
  /* dirty: the line's first dword gets PAT + round */
  add   t2, s4, s1
  sd    t2, 0(s0)
  fence rw, rw
  j     sleep
clean:
  ld    t2, 0(s0)
  fence rw, rw
sleep:
  wfi
  /* the timer line falls 32 cycles after it rose: wait longer before the next WFI */
  li    t3, 600
1:
  addi  t3, t3, -1
  bnez  t3, 1b
  li    t4, STRIDE
  add   s0, s0, t4
  addi  s1, s1, 1
  blt   s1, s2, round
  csrc  mie, t0
  /* round 7: Clean kept the line, with the stored value */
  li    t1, BASE + 7 * STRIDE
  ld    t2, 0(t1)
  addi  t3, s4, 7
  CHECK_REG(t2, t3, 1)
  /* round 8: CleanInvalidate wrote the line to memory; the load refills it */
  li    t1, BASE + 8 * STRIDE
  ld    t2, 0(t1)
  addi  t3, s4, 8
  CHECK_REG(t2, t3, 2)
  li    a0, 0
  ret
