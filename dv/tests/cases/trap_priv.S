/*
 * trap_priv.S - every exception and software-pendable interrupt cause taken from M, S and U.
 *
 * Directed test for the trap covergroup of the test plan (causes per privilege, trap target M
 * or S). Spike compares every retired instruction, so each trap is taken at the same
 * instruction as in the reference, with the same cause, epc and tval (read into registers by
 * the handlers); the program also checks the trap counts.
 *   - Exceptions from S and U, taken to M (medeleg clear) and to S (medeleg set): EBREAK,
 *     illegal instruction (an M-level CSR read), ECALL, load and store access faults (an
 *     address outside every memory region), LR.W at a misaligned address (load address
 *     misaligned), AMOADD.W at a misaligned address (store/AMO address misaligned) and a jump
 *     to an address outside every memory region (instruction access fault).
 *   - The interrupts software can make pending (SSIP, STIP, SEIP written in mip by M-mode):
 *     each taken from M (not delegated, mstatus.MIE set), from S and from U (not delegated:
 *     always enabled below M), and delegated to S from S (sstatus.SIE set) and from U.
 *     Each becomes pending and enabled at a CSR write or at MRET, so the reference takes it at
 *     the same instruction.
 * Handlers: M: s7 count, s8 mcause, s9 mepc, s10 mtval. S: s6 count, s2 scause, s3 sepc,
 * s4 stval. Interrupts: M clears the software bits of mip; S clears the bits of sie (STIP and
 * SEIP are read-only in sip) and SSIP. Exceptions resume at epc + 4, an instruction access
 * fault at ra. A trap with a7 = 1 is a service call: back to M-mode at the address in a0.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define IRQ_SW_BITS   0x222
#define BAD_ADDR      0x100000000
/* medeleg: instruction access fault, illegal, breakpoint, load misaligned, load access,
 * store misaligned, store access, ECALL from U (ECALL from S stays with M: the service call) */
#define EXC_DELEG     0x1fe

/* The exceptions, from the current privilege (S or U) */
#define EXCEPTIONS              \
  ebreak;                       \
  csrr  a1, mstatus;            \
  li    a7, 0;                  \
  ecall;                        \
  li    t0, BAD_ADDR;           \
  ld    a2, 0(t0);              \
  sd    a2, 8(t0);              \
  la    t1, misaligned_word;    \
  addi  t1, t1, 1;              \
  lr.w  a3, (t1);               \
  li    t2, 1;                  \
  amoadd.w a4, t2, (t1);        \
  jalr  ra, 0(t0)

/* Set mip bit (M-mode), enabled in mie */
#define PEND(bit)               \
  li    t0, bit;                \
  csrw  mie, t0;                \
  csrs  mip, t0

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  li    s6, 0
  li    a7, 0
  la    t0, s_handler
  csrw  stvec, t0
  csrw  medeleg, zero
  csrw  mideleg, zero
  csrw  mie, zero
  /* PMP entry 0: NAPOT over everything, RWX (S and U need one) */
  PMP_ALLOW_ALL

  /* ---- exceptions from S and U, taken to M ---- */
  MRET_TO_S(s_exc_m)
s_exc_m:
  EXCEPTIONS
  GO_M(m_after_s_exc)
m_after_s_exc:
  CHECK(s7, 8, 1)
  MRET_TO_U(u_exc_m)
u_exc_m:
  EXCEPTIONS
  GO_M(m_after_u_exc)
m_after_u_exc:
  CHECK(s7, 16, 2)

  /* ---- exceptions from S and U, delegated to S ---- */
  li    t0, EXC_DELEG
  csrw  medeleg, t0
  MRET_TO_S(s_exc_s)
s_exc_s:
  EXCEPTIONS
  GO_M(m_after_s_exc_s)
m_after_s_exc_s:
  CHECK(s6, 7, 3)
  CHECK(s7, 17, 4)
  li    t0, EXC_DELEG
  csrw  medeleg, t0
  MRET_TO_U(u_exc_s)
u_exc_s:
  EXCEPTIONS
  GO_M(m_after_u_exc_s)
m_after_u_exc_s:
  CHECK(s6, 15, 5)
  CHECK(s7, 17, 6)
  csrw  medeleg, zero

  /* ---- software-pendable interrupts taken from M ---- */
  li    t0, MSTATUS_MIE
  csrs  mstatus, t0
  PEND(0x2)
  PEND(0x20)
  PEND(0x200)
  li    t0, MSTATUS_MIE
  csrc  mstatus, t0
  CHECK(s7, 20, 7)

  /* ---- from S and U, not delegated: taken to M at the first instruction after MRET ---- */
  PEND(0x2)
  MRET_TO_S(s_irq_m1)
s_irq_m1:
  GO_M(m_irq_m1)
m_irq_m1:
  PEND(0x20)
  MRET_TO_S(s_irq_m2)
s_irq_m2:
  GO_M(m_irq_m2)
m_irq_m2:
  PEND(0x200)
  MRET_TO_S(s_irq_m3)
s_irq_m3:
  GO_M(m_irq_m3)
m_irq_m3:
  PEND(0x2)
  MRET_TO_U(u_irq_m1)
u_irq_m1:
  GO_M(m_irq_m4)
m_irq_m4:
  PEND(0x20)
  MRET_TO_U(u_irq_m2)
u_irq_m2:
  GO_M(m_irq_m5)
m_irq_m5:
  PEND(0x200)
  MRET_TO_U(u_irq_m3)
u_irq_m3:
  GO_M(m_irq_m6)
m_irq_m6:
  CHECK(s7, 26, 8)

  /* ---- delegated to S, from S (sstatus.SIE set) and from U ---- */
  li    t0, IRQ_SW_BITS
  csrw  mideleg, t0
  li    t0, MSTATUS_SIE
  csrs  mstatus, t0
  PEND(0x2)
  MRET_TO_S(s_irq_s1)
s_irq_s1:
  GO_M(m_irq_s1)
m_irq_s1:
  li    t0, IRQ_SW_BITS
  csrc  mip, t0
  PEND(0x20)
  MRET_TO_S(s_irq_s2)
s_irq_s2:
  GO_M(m_irq_s2)
m_irq_s2:
  li    t0, IRQ_SW_BITS
  csrc  mip, t0
  PEND(0x200)
  MRET_TO_S(s_irq_s3)
s_irq_s3:
  GO_M(m_irq_s3)
m_irq_s3:
  li    t0, IRQ_SW_BITS
  csrc  mip, t0
  PEND(0x2)
  MRET_TO_U(u_irq_s1)
u_irq_s1:
  GO_M(m_irq_s4)
m_irq_s4:
  li    t0, IRQ_SW_BITS
  csrc  mip, t0
  PEND(0x20)
  MRET_TO_U(u_irq_s2)
u_irq_s2:
  GO_M(m_irq_s5)
m_irq_s5:
  li    t0, IRQ_SW_BITS
  csrc  mip, t0
  PEND(0x200)
  MRET_TO_U(u_irq_s3)
u_irq_s3:
  GO_M(m_irq_s6)
m_irq_s6:
  li    t0, IRQ_SW_BITS
  csrc  mip, t0
  csrw  mideleg, zero
  csrw  mie, zero
  CHECK(s6, 21, 9)
  CHECK(s7, 26, 10)
  TEST_PASS

/* ---------------------------------------------------------------------------------------
 * M-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_SERVICE_DISPATCH
  M_TRAP_RECORD
  bltz  s8, m_irq
  li    t3, 1
  beq   s8, t3, m_to_ra
  csrr  t3, mepc
  addi  t3, t3, 4
  csrw  mepc, t3
  mret
m_to_ra:
  csrw  mepc, ra
  mret
m_irq:
  li    t3, IRQ_SW_BITS
  csrc  mip, t3
  mret
m_service:
  M_SERVICE_RETURN

/* ---------------------------------------------------------------------------------------
 * S-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
s_handler:
  li    t3, 1
  beq   a7, t3, s_service
  addi  s6, s6, 1
  csrr  s2, scause
  csrr  s3, sepc
  csrr  s4, stval
  bltz  s2, s_irq
  li    t3, 1
  beq   s2, t3, s_to_ra
  csrr  t3, sepc
  addi  t3, t3, 4
  csrw  sepc, t3
  sret
s_to_ra:
  csrw  sepc, ra
  sret
s_irq:
  li    t3, IRQ_SW_BITS
  csrc  sie, t3
  csrc  sip, t3
  sret
s_service:
  ecall                        /* cause 9 (from S) or 8 (from U) to M with a7 = 1 */

  .data
  .balign 8
misaligned_word:
  .dword 0x1122334455667788
  .dword 0
