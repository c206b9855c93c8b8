/*
 * dbg_regs.S - a running program for the debug tests: every GPR but sp/gp/ra, every FPR,
 * mscratch and sscratch change on every iteration of a loop of about 31000 instructions.
 *
 * Run with +dbg_seq=halt_regs (halt several times, read the registers by abstract command),
 * +dbg_seq=step (single steps), +dbg_seq=write (write, read back and restore registers) or
 * +dbg_seq=cmderr, and --dbg-check: the values read at each halt are compared with the
 * architectural state that Spike's commit log gives after minstret instructions, and the
 * whole program is compared with Spike as usual (the debugger changes no state).
 */
#include "elm_test.h"

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s11, 500           /* iterations */
  li    t0, 0x13579bdf
  fcvt.d.l f31, t0
loop:
  addi  t0, t0, 7
  xor   t1, t0, s11
  slli  t2, t1, 3
  add   s0, t2, t0
  sub   s1, s0, t1
  mul   a0, s1, t2
  srli  a1, a0, 5
  or    a2, a1, t0
  and   a3, a2, s0
  addi  a4, a3, -1
  xori  a5, a4, 0x55
  add   a6, a5, a0
  sll   a7, a6, t0
  srl   s2, a7, t1
  addw  s3, s2, a3
  subw  s4, s3, a1
  add   s5, s4, s2
  xor   s6, s5, a7
  or    s7, s6, a6
  add   s8, s7, s5
  sub   s9, s8, s6
  add   s10, s9, s0
  add   t3, s10, t1
  xor   t4, t3, t2
  add   t5, t4, a0
  sub   t6, t5, t3
  add   tp, t6, a2
  csrw  mscratch, t6
  csrw  sscratch, tp
  fcvt.d.l f0, t0
  fadd.d f1, f0, f31
  fmul.d f2, f1, f0
  fsub.d f3, f2, f1
  fcvt.s.d f4, f3
  fadd.s f5, f4, f4
  fmv.d f6, f2
  fmadd.d f7, f1, f2, f0
  fsgnjn.d f8, f7, f6
  fmin.d f9, f8, f7
  fmax.d f10, f9, f1
  fadd.d f11, f10, f0
  fadd.d f12, f11, f1
  fadd.d f13, f12, f2
  fadd.d f14, f13, f3
  fadd.d f15, f14, f6
  fadd.d f16, f15, f7
  fadd.d f17, f16, f8
  fadd.d f18, f17, f9
  fadd.d f19, f18, f10
  fadd.d f20, f19, f11
  fadd.d f21, f20, f12
  fadd.d f22, f21, f13
  fadd.d f23, f22, f14
  fadd.d f24, f23, f15
  fadd.d f25, f24, f16
  fadd.d f26, f25, f17
  fadd.d f27, f26, f18
  fadd.d f28, f27, f19
  fadd.d f29, f28, f20
  fadd.d f30, f29, f21
  addi  s11, s11, -1
  bnez  s11, loop
  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret
