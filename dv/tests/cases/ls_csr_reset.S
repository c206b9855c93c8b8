/*
 * ls_csr_reset.S - reads, before any write, the CSRs whose registers have no value of their
 * own until software writes them: mscratch, sscratch, stvec, sepc, scause, stval, mepc,
 * mcause, mtval, and the trigger registers tselect and tdata2 (trigger 0). Each must read its
 * reset value 0 (the reference model's reset value as well): the values are compared with
 * Spike on every retired instruction, and the program fails (code 1) if any is not 0.
 *
 * Run on the split-lock top in lock mode with the testbench's random initial state of the
 * flip-flops: a register without a reset would read a different power-up value in each copy
 * (and differ from Spike in at least one of them).
 */
#include "elm_test.h"

  .text
  .globl main
main:
  csrr  a0, mscratch
  csrr  a1, sscratch
  csrr  a2, stvec
  csrr  a3, sepc
  csrr  a4, scause
  csrr  a5, stval
  csrr  a6, mepc
  csrr  a7, mcause
  csrr  t0, mtval
  csrr  t1, tselect
  csrr  t2, tdata2
  or    t3, a0, a1
  or    t3, t3, a2
  or    t3, t3, a3
  or    t3, t3, a4
  or    t3, t3, a5
  or    t3, t3, a6
  or    t3, t3, a7
  or    t3, t3, t0
  or    t3, t3, t1
  or    t3, t3, t2
  snez  a0, t3
  ret
