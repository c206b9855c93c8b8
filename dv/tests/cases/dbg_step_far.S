/*
 * dbg_step_far.S - single steps of instructions whose next pc is beyond the 40-bit pc
 * (commit chapter, Targets beyond the pc width; RISC-V Debug Specification, single step: the
 * fetch exception at the new pc does not occur until the hart is resumed again).
 *
 * Run with --no-spike +dbg_seq=step_far: the program publishes the addresses of its sites and
 * its handler in registers, sets s11 = 0x5eed and waits in a loop. The debugger halts it, reads
 * the addresses, and points dpc at the sites one case at a time (a0, mepc, sepc, mtvec,
 * mstatus and dcsr written by abstract commands); it checks every value itself (DBG lines).
 * At the end it restores mtvec and mstatus, writes a1 = 0x600d and resumes at far_exit, which
 * passes only with that value. No site is reached by the program itself.
 *   s2  far_jalr     jalr ra, 0(a0)
 *   s3  far_mret     mret
 *   s4  far_sret     sret
 *   s5  far_ecall    ecall
 *   s6  far_handler  a trap handler that spins (4-byte aligned, for mtvec in direct mode)
 *   s7  far_exit     the way out
 */
#include "elm_test.h"

  .option norvc
  .text
  .globl main
main:
  la    s2, far_jalr
  la    s3, far_mret
  la    s4, far_sret
  la    s5, far_ecall
  la    s6, far_handler
  la    s7, far_exit
  li    s11, 0x5eed
far_wait:
  j     far_wait

far_jalr:
  jalr  ra, 0(a0)
  j     far_bad
far_mret:
  mret
  j     far_bad
far_sret:
  sret
  j     far_bad
far_ecall:
  ecall
  j     far_bad

  .balign 4
far_handler:
  j     far_handler

far_exit:
  li    t0, 0x600d
  bne   a1, t0, far_bad
  TEST_PASS

far_bad:
  TEST_FAIL(2)
