/*
 * counters_write.S - writes of the machine counters (minstret, mhpmcounter3-10) and the
 * values read after them. Self-checking, run with --no-spike (Spike's hpm counters read
 * zero). Expected values come from the privileged specification: a CSR write takes effect
 * after the writing instruction has otherwise completed, so the write replaces the
 * increment of the instruction that writes minstret; a later read returns the written value
 * plus the instructions retired after the write and before the read.
 * Checked:
 *   1  minstret read by the instruction after the write: the written value;
 *   2  minstret read after three more instructions: written value + 3;
 *   3  mhpmcounter3 and mhpmcounter10, inhibited by mcountinhibit: the written value;
 *   4  after mcountinhibit is cleared, mhpmcounter3 (counting retired instructions) has
 *      moved past the written value.
 */
#include "elm_test.h"

  .option norvc
  .text
  .globl main
main:
  /* ---- minstret ---- */
  li    t0, 0x123456789a
  csrw  minstret, t0
  csrr  a0, minstret
  CHECK_REG(a0, t0, 1)
  li    t0, 0x1000
  csrw  minstret, t0
  addi  t1, zero, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  csrr  a0, minstret
  addi  t0, t0, 3
  CHECK_REG(a0, t0, 2)

  /* ---- mhpmcounter3 and mhpmcounter10, inhibited ---- */
  li    t0, 0x7f8
  csrw  mcountinhibit, t0
  li    t0, 10
  csrw  mhpmevent3, t0
  li    t1, 0x0123456789abcdef
  csrw  mhpmcounter3, t1
  li    t2, 0x00fedcba98765432
  csrw  mhpmcounter10, t2
  csrr  a0, mhpmcounter3
  CHECK_REG(a0, t1, 3)
  csrr  a0, mhpmcounter10
  CHECK_REG(a0, t2, 3)

  /* ---- counting resumes from the written value ---- */
  csrw  mcountinhibit, zero
  nop
  nop
  nop
  nop
  csrr  a0, mhpmcounter3
  bgtu  a0, t1, 1f
  li    t5, 4
  j     elm_fail
1:
  csrw  mhpmevent3, zero
  li    a0, 0
  ret
