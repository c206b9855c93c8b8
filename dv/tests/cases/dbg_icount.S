/*
 * dbg_icount.S - Sdtrig icount triggers with action 0 (breakpoint exception), compared with
 * Spike on every retired instruction. Uses trigger 0 only (both configurations).
 *
 *   1. M-mode (mstatus.MIE set), count 3: the three instructions after the write of tdata1
 *      (the write itself does not count) execute, then a breakpoint (cause 3, mtval 0,
 *      mepc = the fourth); the handler returns to it; tdata1 then reads hit 1, count 0,
 *      pending 0. Reads of tdata1 while counting give the count before the reading
 *      instruction's own count.
 *   2. U-mode, count 5, u only: M-mode instructions do not count; the breakpoint comes
 *      before the sixth U-mode instruction.
 *   3. S-mode, count 1, s only: the breakpoint comes before the second S-mode instruction.
 *   4. U-mode, count 2: an ECALL counts (it traps); pending is then set but the trigger does
 *      not fire in M-mode; it fires before the first instruction of the next U-mode entry.
 *   5. M-mode with mstatus.MIE clear: an action-0 trigger with m set does not count.
 * The trap handler counts breakpoints in s0, keeps mtval in s2 and mepc in s3 and returns to
 * mepc (the instruction has not executed); an ECALL returns to M-mode at the address in s1.
 */
#include "elm_test.h"
#include "elm_seq.h"

#define ICOUNT    (3 << 60)
#define IC_M      (1 << 9)
#define IC_S      (1 << 7)
#define IC_U      (1 << 6)
#define IC_COUNT(n) ((n) << 10)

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
  csrw  CSR_TSELECT, zero

  /* 1: M-mode, count 3 */
  li    t0, ICOUNT | IC_M | IC_COUNT(3)
  csrw  CSR_TDATA1, t0
  addi  a0, a0, 1
  csrr  a1, CSR_TDATA1
  addi  a0, a0, 1
m_fire:
  addi  a0, a0, 1
  csrr  a2, CSR_TDATA1
  CHECK(s0, 1, 1)
  CHECK(s2, 0, 2)
  la    t1, m_fire
  CHECK_REG(s3, t1, 3)
  csrw  CSR_TDATA1, zero

  /* 2: U-mode, count 5, u only */
  li    t0, ICOUNT | IC_U | IC_COUNT(5)
  csrw  CSR_TDATA1, t0
  la    s1, 2f
  MRET_TO_U(u_code)
2:
  csrr  a3, CSR_TDATA1
  csrw  CSR_TDATA1, zero
  CHECK(s0, 2, 4)
  la    t1, u_fire
  CHECK_REG(s3, t1, 5)

  /* 3: S-mode, count 1, s only */
  li    t0, ICOUNT | IC_S | IC_COUNT(1)
  csrw  CSR_TDATA1, t0
  la    s1, 3f
  MRET_TO_S(s_code)
3:
  csrw  CSR_TDATA1, zero
  CHECK(s0, 3, 6)
  la    t1, s_fire
  CHECK_REG(s3, t1, 7)

  /* 4: an ECALL counts; pending fires at the next U-mode entry only */
  li    t0, ICOUNT | IC_U | IC_COUNT(2)
  csrw  CSR_TDATA1, t0
  la    s1, 4f
  MRET_TO_U(u_ecall)
4:
  csrr  a4, CSR_TDATA1         /* pending set, count 0 */
  addi  a0, a0, 1
  CHECK(s0, 3, 8)
  la    s1, 5f
  MRET_TO_U(u_code2)
5:
  csrr  a5, CSR_TDATA1
  csrw  CSR_TDATA1, zero
  CHECK(s0, 4, 9)
  la    t1, u_code2
  CHECK_REG(s3, t1, 10)

  /* 5: M-mode with MIE clear: no count */
  csrci mstatus, 8
  li    t0, ICOUNT | IC_M | IC_COUNT(2)
  csrw  CSR_TDATA1, t0
  addi  a0, a0, 1
  addi  a0, a0, 1
  addi  a0, a0, 1
  csrr  a6, CSR_TDATA1
  csrw  CSR_TDATA1, zero
  csrsi mstatus, 8
  CHECK(s0, 4, 11)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

u_code:
  addi  a6, a6, 1
  addi  a6, a6, 1
  addi  a6, a6, 1
  addi  a6, a6, 1
  addi  a6, a6, 1
u_fire:
  addi  a6, a6, 1
  ecall

s_code:
  addi  a7, a7, 1
s_fire:
  addi  a7, a7, 1
  ecall

u_ecall:
  addi  a6, a6, 1
  ecall

u_code2:
  addi  a6, a6, 1
  ecall

  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  t2, mcause
  li    t3, 3
  bne   t2, t3, 1f
  addi  s0, s0, 1
  csrr  s2, mtval
  csrr  s3, mepc
  mret
1:
  /* ECALL from S or U: back to M-mode at s1 (MPP = M) */
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3
  csrw  mepc, s1
  mret
