/*
 * dbg_ebreak.S - EBREAK with dcsr.ebreakm enters debug mode.
 *
 * Run with --no-spike +dbg_seq=ebreak: the debugger halts the hart at once, sets
 * dcsr.ebreakm and resumes; the EBREAK below enters debug mode (cause 1, dpc = its pc, no
 * trap), the debugger writes a0 = 0x600d and dpc = dpc + 4 and resumes. Without debug mode
 * the EBREAK would trap to the default handler (code 1003); a0 is checked after it.
 */
#include "elm_test.h"

  .text
  .globl main
main:
  li    a0, 0
  li    t0, 100
1:
  addi  t0, t0, -1
  bnez  t0, 1b
  .option push
  .option norvc
  ebreak
  .option pop
  li    t1, 0x600d
  CHECK_REG(a0, t1, 1)
  li    a0, 0
  ret
