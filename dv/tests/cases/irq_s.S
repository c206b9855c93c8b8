/*
 * irq_s.S - supervisor interrupts delegated with mideleg, and their priority against
 * machine interrupts. Self-checking: the interrupt lines come from the testbench, which
 * Spike does not model. Run with --no-spike and
 *   +irq_s_timer_set=6000 +irq_s_timer_clr=6100
 *   +irq_m_ext_set=8000 +irq_m_ext_clr=8100 +irq_s_ext_set=8000 +irq_s_ext_clr=8300
 *   +irq_m_soft_set=10000 +irq_m_soft_clr=10100 +irq_s_soft_set=10000 +irq_s_soft_clr=10300
 * (reference cycles from reset, the unit of time).
 * Checked:
 *   A. M-mode with MIE set does not take a pending, enabled interrupt delegated to S.
 *   B. S-mode, software-set SSIP and STIP pending while sstatus.SIE is clear: nothing is
 *      taken; setting SIE takes SSI first, then STI (standard order SEI, SSI, STI).
 *   C. U-mode (S interrupts are taken in U whatever SIE is), lines: STI alone; MEI and SEI
 *      raised together: MEI to M first, then SEI to S; MSI and SSI together: MSI first, then
 *      SSI. Each handler waits until its line has dropped. scause/mcause values, sepc in the
 *      U loop, sstatus.SPP = U and SPIE in the S handler.
 *   D. menvcfg.FIOM and senvcfg.FIOM keep a written one (Spike keeps FIOM zero, so this is
 *      checked here).
 * Every interrupt's cause is appended to the log at `order` by the handler that takes it.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define MSTATUS_SPIE  0x20
#define MSTATUS_SPP   0x100
#define MIP_SSIP      0x2
#define MIP_MSIP      0x8
#define MIP_STIP      0x20
#define MIP_SEIP      0x200
#define MIP_MEIP      0x800
#define IRQ           0x8000000000000000
#define T_U_START     5800
#define T_U_END       11000
#define T_LIMIT       60000

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  li    s6, 0
  li    a7, 0
  la    s1, order
  la    t0, s_handler
  csrw  stvec, t0
  PMP_ALLOW_ALL
  li    t0, 0x7
  csrw  mcounteren, t0
  csrw  scounteren, t0

  /* D. FIOM */
  li    t0, 1
  csrw  menvcfg, t0
  csrr  a0, menvcfg
  CHECK(a0, 1, 1)
  csrw  senvcfg, t0
  csrr  a0, senvcfg
  CHECK(a0, 1, 2)
  csrw  menvcfg, zero
  csrw  senvcfg, zero

  /* A. delegated SSI pending and enabled in M with MIE: not taken */
  li    t0, MIP_SSIP | MIP_STIP | MIP_SEIP
  csrw  mideleg, t0
  li    t0, MIP_SSIP | MIP_STIP | MIP_SEIP | MIP_MEIP | MIP_MSIP
  csrw  mie, t0
  li    t0, MIP_SSIP
  csrs  mip, t0
  csrsi mstatus, MSTATUS_MIE
  nop
  nop
  nop
  csrci mstatus, MSTATUS_MIE
  CHECK(s6, 0, 3)
  CHECK(s7, 0, 4)

  /* B. both software bits pending, then SIE */
  li    t0, MIP_STIP
  csrs  mip, t0
  MRET_TO_S(s_part_b)
s_part_b:
  nop
  CHECK(s6, 0, 5)
  csrsi sstatus, MSTATUS_SIE
  nop
  CHECK(s6, 2, 6)
  /* C. drop to U */
  csrci sstatus, MSTATUS_SIE
  li    t0, MSTATUS_SPP | MSTATUS_SPIE
  csrc  sstatus, t0            /* SRET to U with SIE = SPIE = 0 */
  la    t0, u_loop
  csrw  sepc, t0
  csrr  t0, time
  li    t1, T_U_START
  bltu  t0, t1, 1f
  li    t5, 7                  /* started too late to see the first line rise */
  j     fail_s
1:
  sret
u_loop:
  csrr  t0, time
  li    t1, T_LIMIT
  bgeu  t0, t1, u_timeout
  li    t1, T_U_END
  bltu  t0, t1, u_loop
  /* back to M: ECALL from U is not delegated */
  li    a7, 1
  ecall
u_timeout:
  li    a7, 3
  ecall

m_check:
  CHECK(s6, 5, 8)
  CHECK(s7, 2, 9)
  la    t2, order
  ld    a0, 0(t2)
  li    t0, IRQ | 1
  CHECK_REG(a0, t0, 10)
  ld    a0, 8(t2)
  li    t0, IRQ | 5
  CHECK_REG(a0, t0, 11)
  ld    a0, 16(t2)
  li    t0, IRQ | 5
  CHECK_REG(a0, t0, 12)
  ld    a0, 24(t2)
  li    t0, IRQ | 11
  CHECK_REG(a0, t0, 13)
  ld    a0, 32(t2)
  li    t0, IRQ | 9
  CHECK_REG(a0, t0, 14)
  ld    a0, 40(t2)
  li    t0, IRQ | 3
  CHECK_REG(a0, t0, 15)
  ld    a0, 48(t2)
  li    t0, IRQ | 1
  CHECK_REG(a0, t0, 16)
  /* the U-mode interrupts saw SPP = U and SIE clear before entry (SPIE = 0) */
  la    t2, s_status
  ld    a0, 16(t2)
  andi  a0, a0, MSTATUS_SPP | MSTATUS_SPIE
  CHECK(a0, 0, 17)
  /* sepc of the U-mode interrupts lies in u_loop */
  la    t2, s_epc
  ld    a0, 16(t2)
  la    t0, u_loop
  bltu  a0, t0, bad_epc
  la    t0, u_timeout
  bgeu  a0, t0, bad_epc
  TEST_PASS
bad_epc:
  TEST_FAIL(18)
fail_s:
  /* from S: let M end the test with the code in t5 */
  li    a7, 4
  ecall

/* ---------------------------------------------------------------------------------------
 * M-mode handler: interrupts are logged and held until their line drops; ECALL services:
 * a7 = 1 end of part C, 2 clear mip.STIP, 3 time-out, 4 fail with code t5.
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  t3, mcause
  bltz  t3, m_irq
  li    t4, 1
  beq   a7, t4, m_service_end
  li    t4, 2
  beq   a7, t4, m_service_stip
  li    t4, 4
  beq   a7, t4, elm_fail
  li    t5, 100
  add   t5, t5, t3             /* unexpected exception or time-out: 100 + mcause */
  j     elm_fail
m_service_end:
  li    a7, 0
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3
  la    t3, m_check
  csrw  mepc, t3
  mret
m_service_stip:
  li    a7, 0
  li    t3, MIP_STIP
  csrc  mip, t3
  csrr  t3, mepc
  addi  t3, t3, 4
  csrw  mepc, t3
  mret
m_irq:
  addi  s7, s7, 1
  sd    t3, 0(s1)
  addi  s1, s1, 8
  slli  t3, t3, 1
  srli  t3, t3, 1
  li    t4, 1
  sll   t4, t4, t3             /* the mip bit of this cause */
1:
  csrr  t3, time
  li    t6, T_LIMIT
  bgeu  t3, t6, m_irq_stuck
  csrr  t3, mip
  and   t3, t3, t4
  bnez  t3, 1b
  mret
m_irq_stuck:
  TEST_FAIL(19)

/* ---------------------------------------------------------------------------------------
 * S-mode handler: interrupts only. Logs scause, sstatus and sepc; SSI from software is
 * cleared in sip, STI from software through the M service; a line is waited for.
 * ------------------------------------------------------------------------------------- */
  .balign 4
s_handler:
  csrr  t3, scause
  bgez  t3, s_exc
  la    t4, s_status
  slli  t6, s6, 3
  add   t4, t4, t6
  csrr  t6, sstatus
  sd    t6, 0(t4)
  la    t4, s_epc
  slli  t6, s6, 3
  add   t4, t4, t6
  csrr  t6, sepc
  sd    t6, 0(t4)
  addi  s6, s6, 1
  sd    t3, 0(s1)
  addi  s1, s1, 8
  slli  t3, t3, 1
  srli  t3, t3, 1
  li    t4, 1
  sll   t4, t4, t3
  /* software-set bits are cleared here (only in part B: SIE was set by software) */
  li    t6, 3
  bgeu  s6, t6, 2f
  li    t6, MIP_SSIP
  bne   t4, t6, 3f
  csrc  sip, t6
  j     2f
3:
  li    a7, 2
  ecall
2:
  csrr  t3, time
  li    t6, T_LIMIT
  bgeu  t3, t6, s_irq_stuck
  csrr  t3, sip
  and   t3, t3, t4
  bnez  t3, 2b
  sret
s_irq_stuck:
  li    t5, 20
  j     fail_s
s_exc:
  li    t5, 21
  j     fail_s

  .data
  .balign 8
order:
  .zero 128
s_status:
  .zero 128
s_epc:
  .zero 128
