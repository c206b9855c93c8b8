/*
 * dbg_trig.S - Sdtrig execute triggers with action 0 (breakpoint exception), compared with
 * Spike on every retired instruction. Uses triggers 0 and 1 only (both configurations).
 *
 *   1. M-mode (mstatus.MIE set, no interrupt enabled), equal match: one breakpoint, cause 3,
 *      mtval = mepc = the pc; the handler reads tdata1 (hit0 set) and skips the instruction.
 *   2. NAPOT over a 16-byte block of four instructions: four breakpoints.
 *   3. GE on trigger 0 chained with LT on trigger 1: the three instructions in [lo, hi).
 *   4. M-mode with MIE clear: no breakpoint (the re-entry rule of action 0 in M-mode).
 *   5. S-mode: a trigger with s set fires, one with m only does not.
 *   6. U-mode: a trigger with u set fires.
 *   7. action 1 written outside debug mode reads back 0; tselect, tdata2 read back.
 * The trap handler counts breakpoints in s0 and returns after the instruction (all triggered
 * instructions are 4 bytes); an ECALL from S or U returns to M-mode at the address in s1.
 */
#include "elm_test.h"
#include "elm_seq.h"

  .option norvc
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s0, 0
  csrw  mie, zero
  csrw  medeleg, zero
  PMP_ALLOW_ALL
  csrsi mstatus, 8

  /* 1: equal in M */
  TRIG_LABEL_OFF(0, m_eq, 0, TYPE6 | MC_M | MC_EXEC | MATCH_EQ)
  csrr  a1, CSR_TDATA1
  csrr  a2, CSR_TDATA2
  csrr  a3, CSR_TSELECT
  nop
m_eq:
  addi  a4, a4, 1
  nop
  CHECK(s0, 1, 1)

  /* 2: NAPOT, 16 bytes */
  TRIG_LABEL_OFF(0, m_napot, 7, TYPE6 | MC_M | MC_EXEC | MATCH_NAPOT)
  j     m_napot
  .balign 16
m_napot:
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
1:
  nop
  CHECK(s0, 5, 2)
  TRIG_OFF(0)

  /* 3: GE chained with LT */
  /* trigger 0 first: alone, trigger 1 (LT) would match everything below hi */
  TRIG_LABEL_OFF(0, m_lo, 0, TYPE6 | MC_M | MC_EXEC | MATCH_GE | MC_CHAIN)
  TRIG_LABEL_OFF(1, m_hi, 0, TYPE6 | MC_M | MC_EXEC | MATCH_LT)
  nop
m_lo:
  addi  a5, a5, 1
  addi  a5, a5, 1
  addi  a5, a5, 1
m_hi:
  addi  a5, a5, 1
  nop
  TRIG_OFF(1)
  TRIG_OFF(0)
  CHECK(s0, 8, 3)

  /* 4: M-mode with MIE clear: no breakpoint */
  csrci mstatus, 8
  TRIG_LABEL_OFF(0, m_nomie, 0, TYPE6 | MC_M | MC_EXEC | MATCH_EQ)
  nop
m_nomie:
  addi  a4, a4, 1
  TRIG_OFF(0)
  csrsi mstatus, 8
  CHECK(s0, 8, 4)

  /* 5: S-mode */
  TRIG_LABEL_OFF(0, s_eq, 0, TYPE6 | MC_S | MC_EXEC | MATCH_EQ)
  TRIG_LABEL_OFF(1, s_nofire, 0, TYPE6 | MC_M | MC_EXEC | MATCH_EQ)
  la    s1, 5f
  MRET_TO_S(s_code)
5:
  TRIG_OFF(0)
  TRIG_OFF(1)
  CHECK(s0, 9, 5)

  /* 6: U-mode */
  TRIG_LABEL_OFF(0, u_eq, 0, TYPE6 | MC_U | MC_EXEC | MATCH_EQ)
  la    s1, 6f
  MRET_TO_U(u_code)
6:
  TRIG_OFF(0)
  CHECK(s0, 10, 6)

  /* 7: action 1 is not writable outside debug mode */
  li    t0, 0
  csrw  CSR_TSELECT, t0
  li    t0, TYPE6 | MC_M | MC_EXEC | MC_ACT1
  csrw  CSR_TDATA1, t0
  csrr  a1, CSR_TDATA1
  li    t1, TYPE6 | MC_M | MC_EXEC
  CHECK_REG(a1, t1, 7)
  TRIG_OFF(0)
  csrr  a1, CSR_TDATA1

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

s_code:
  addi  a6, a6, 1
s_eq:
  addi  a6, a6, 1
s_nofire:
  addi  a6, a6, 1
  ecall

u_code:
  addi  a6, a6, 1
u_eq:
  addi  a6, a6, 1
  ecall

  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  t2, mcause
  li    t3, 3
  bne   t2, t3, 1f
  addi  s0, s0, 1
  csrr  t4, mtval
  csrr  t5, mepc
  csrr  t6, CSR_TDATA1
  addi  t5, t5, 4
  csrw  mepc, t5
  mret
1:
  /* ECALL from S or U: back to M-mode at s1 (MPP = M) */
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3
  csrw  mepc, s1
  mret
