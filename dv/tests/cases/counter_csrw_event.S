/*
 * counter_csrw_event.S - a counter written by a CSR instruction does not count that
 * instruction (unprivileged specification, Zicsr, CSRs modified as side effects: the write
 * is done instead of the increment; registers chapter: a CSR write to a counter wins over
 * its increment).
 *
 * Self-checking, run with --no-spike (Spike's hpm counters read zero). mhpmevent10 = 10
 * (instructions retired), mcountinhibit clear; csrw mhpmcounter10, zero; csrr a0, minstret;
 * a fixed sequence of N instructions; csrr a1, minstret; csrr a2, mhpmcounter10. By
 * minstret's rule the counter holds the instructions retired after the write and before its
 * read: a1 - a0 + 1 (the first minstret read, the N, the second read).
 * Checks: 1 a1 - a0 = N + 1 (minstret), 2 a2 = a1 - a0 + 1 (mhpmcounter10), 3 minstret
 * written by csrw reads back the written value in the next instruction, 4 mhpmcounter10
 * written by csrw and read by the next instruction reads the written value (the writer not
 * counted), 5 mcycle written by csrw and read by the next instruction reads at least the
 * written value and less than 64 more.
 */
#include "elm_test.h"
#define N  120

  .option norvc
  .text
  .globl main
main:
  li    t0, 10
  csrw  mhpmevent10, t0
  csrw  mcountinhibit, zero
  csrw  mhpmcounter10, zero
  csrr  a0, minstret
  .rept N / 4
  addi  t1, t1, 1
  add   t2, t2, t1
  xor   t3, t3, t2
  sd    t3, -8(sp)
  .endr
  csrr  a1, minstret
  csrr  a2, mhpmcounter10
  sub   t0, a1, a0
  CHECK(t0, N + 1, 1)
  addi  t0, t0, 1
  CHECK_REG(a2, t0, 2)
  /* minstret, mhpmcounter10 and mcycle written, read by the next instruction */
  li    t0, 0x5000
  csrw  minstret, t0
  csrr  a3, minstret
  CHECK_REG(a3, t0, 3)
  li    t0, 0x7000
  csrw  mhpmcounter10, t0
  csrr  a4, mhpmcounter10
  CHECK_REG(a4, t0, 4)
  li    t0, 0x900000
  csrw  mcycle, t0
  csrr  a5, mcycle
  sub   t1, a5, t0
  li    t2, 64
  bltu  t1, t2, 1f
  li    t5, 5
  j     elm_fail
1:
  li    a0, 0
  ret
