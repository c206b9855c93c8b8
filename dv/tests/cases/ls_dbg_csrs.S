/*
 * ls_dbg_csrs.S - a running program for the debug test of the split-lock top in lock mode:
 * a loop of about 24000 instructions that changes GPRs, FPRs and the scratch CSRs on every
 * iteration. It writes nothing first: the debugger's reads at a halt include CSRs the program
 * never writes (stvec) or has not yet written (mscratch, sscratch before the loop), which
 * must read their reset values in both copies (the lockstep chapter). Run with
 * +dbg_seq=halt_regs and --dbg-check (values at each halt compared with the state of Spike's
 * commit log); the program is compared with Spike on both copies.
 */
#include "elm_test.h"

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s11, 800           /* iterations */
  li    t0, 0x2468ace1
loop:
  addi  t0, t0, 11
  slli  t1, t0, 2
  xor   t2, t1, s11
  add   s0, t2, t0
  mul   a0, s0, t1
  srli  a1, a0, 7
  sub   a2, a1, t2
  or    a3, a2, s0
  xori  a4, a3, 0x2a
  addw  a5, a4, a0
  sll   a6, a5, t0
  add   a7, a6, a1
  and   s1, a7, a3
  add   s2, s1, a5
  csrw  mscratch, s2
  csrw  sscratch, a7
  fcvt.d.l f0, t0
  fcvt.d.l f1, s2
  fadd.d f2, f0, f1
  fmul.d f3, f2, f0
  fsub.d f4, f3, f1
  fmadd.d f5, f1, f2, f0
  fmin.d f6, f5, f4
  fmax.d f7, f6, f3
  addi  s11, s11, -1
  bnez  s11, loop
  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

