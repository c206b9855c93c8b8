/*
 * dbg_step_dev.S - single steps over device stores and LR: each step retires exactly one
 * instruction (RISC-V Debug Specification, single step: the hart executes one instruction
 * and enters Debug Mode again).
 *
 * Run on the core with --dbg-check and +dbg_seq=step_one +dbg_steps=60 (the debugger halts
 * once in the loop below, sets dcsr.step and resumes 60 times; each halt must come with
 * minstret one higher than the previous, and --dbg-check compares each dpc with Spike's
 * instruction number minstret). The loop body is 12 blocks k = 0..11 of
 * li t1, 0x100 + k; sd t1, 0(tp) (device); addi s3, s3, 1; sd s3, 8k(s4) (device);
 * lr.d t2, (s5) (main memory), repeated ROUNDS times, so that 60 steps from any point of it
 * cross 24 device stores and 12 LRs. Self-checking as well: s3 and the device words.
 */
#include "elm_test.h"
#define ROUNDS     40
#define DEV_A      0x60000100
#define DEV_B      0x60000200

  .text
  .globl main
main:
  li    tp, DEV_A
  li    s4, DEV_B
  la    s5, lrword
  li    s3, 0
  li    s2, ROUNDS
loop:
  .set  k, 0
  .rept 12
  li    t1, 0x100 + k
  sd    t1, 0(tp)
  addi  s3, s3, 1
  sd    s3, 8 * k(s4)
  lr.d  t2, (s5)
  .set  k, k + 1
  .endr
  addi  s2, s2, -1
  bnez  s2, loop
  CHECK(s3, 12 * ROUNDS, 1)
  ld    t0, 0(tp)
  CHECK(t0, 0x100 + 11, 2)
  ld    t0, 88(s4)
  CHECK(t0, 12 * ROUNDS, 3)
  CHECK(t2, 0x5a5a, 4)
  li    a0, 0
  ret

  .data
  .balign 64
lrword:
  .dword 0x5a5a
