/*
 * priv_su.S - S and U modes with satp Bare: delegation, returns, CSR views and traps.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_zihpm
 *
 * M-mode boots, opens a PMP region over the whole address space (S and U need one), and
 * drops to S and U with MRET and SRET. Checked (Spike compares every retired instruction,
 * the program checks the values it reads):
 *   - medeleg/mideleg/mie/mip and their sie/sip views; sstatus as a view of mstatus;
 *     mcause/scause/mtval/stval keep what is written; menvcfg/senvcfg exist;
 *   - MRET to S and U (MPP, MPIE, MIE, MPRV cleared below M), SRET to U (SPP, SPIE, SIE);
 *   - traps taken to M without delegation and to S with it: ECALL from U and S (causes 8
 *     and 9), illegal instructions (cause 2, tval = the instruction), EBREAK (tval = pc),
 *     load and store access faults (tval = the address), an instruction access fault
 *     (epc = tval = the target), M-mode traps never delegated;
 *   - CSR accesses from S and U: M-level CSRs, sstatus from U, counters gated by
 *     mcounteren and scounteren (cycle, time, instret, hpmcounter3);
 *   - TSR (SRET in S), TVM (satp and SFENCE.VMA in S), TW (WFI in S), WFI in U, WFI in S
 *     with TW clear (a pending, enabled, delegated interrupt wakes it: SSIP with SIE clear);
 *   - the supervisor software interrupt delegated to S, taken when sstatus.SIE is set,
 *     direct and vectored stvec;
 *   - jump, MRET, SRET and trap-vector targets beyond the implemented pc width: the jump or
 *     return retires, then the fetch of the target takes an instruction access fault with
 *     epc = tval = the whole target; an interrupt pending at that point is taken first,
 *     with epc = the target.
 * Handlers: M: s7 count, s8 mcause, s9 mepc, s10 mtval, s11 mstatus.
 *           S: s6 count, s2 scause, s3 sepc, s4 stval, s5 sstatus.
 * Service: any trap with a7 = 1 returns to M-mode at the address in a0 (GO_M). Traps with
 * cause 1 (instruction access fault) return to ra. Other exceptions resume at epc + 4
 * (every trapping instruction here is 32 bits wide).
 */
#include "elm_test.h"
#include "elm_seq.h"
#define MSTATUS_SPIE  0x20
#define MSTATUS_MPIE  0x80
#define MSTATUS_SPP   0x100
#define MSTATUS_TVM   0x100000
#define MSTATUS_TW    0x200000
#define MSTATUS_TSR   0x400000
#define SIP_SSIP      0x2
#define BAD_ADDR      0x100000000
#define FAR_TARGET    0x8000000000000000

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
  /* PMP entry 0: NAPOT over everything, RWX */
  PMP_ALLOW_ALL
  csrr  a0, pmpcfg0
  CHECK(a0, 0x1f, 1)

  /* ---- M-mode CSR storage ---- */
  csrr  a0, misa
  li    t0, (1 << 18) | (1 << 20)
  and   a0, a0, t0
  CHECK_REG(a0, t0, 2)
  li    t0, 0x8000000000000123
  csrw  mcause, t0
  csrr  a0, mcause
  CHECK_REG(a0, t0, 3)
  li    t0, 0x3f
  csrw  scause, t0
  csrr  a0, scause
  CHECK_REG(a0, t0, 4)
  li    t0, 0xfedcba9876543210
  csrw  mtval, t0
  csrr  a0, mtval
  CHECK_REG(a0, t0, 5)
  csrw  stval, t0
  csrr  a0, stval
  CHECK_REG(a0, t0, 6)
  /* menvcfg/senvcfg exist (FIOM storage is checked by irq_s: Spike keeps FIOM zero) */
  csrw  menvcfg, zero
  csrr  a0, menvcfg
  CHECK(a0, 0, 7)
  csrw  senvcfg, zero
  csrr  a0, senvcfg
  CHECK(a0, 0, 8)
  /* medeleg: bit 0 is read-only zero (with C no fetch is misaligned), 11 never delegates */
  li    t0, 0xb1ff
  csrw  medeleg, t0
  csrr  a0, medeleg
  CHECK(a0, 0xb1fe, 9)
  li    t0, -1
  csrw  medeleg, t0
  csrr  a1, medeleg
  li    t0, -1
  csrw  mideleg, t0
  csrr  a1, mideleg
  CHECK(a1, 0x222, 46)
  li    t0, 0x222
  csrw  mideleg, t0
  csrr  a0, mideleg
  CHECK(a0, 0x222, 10)
  li    t0, 0xa2a
  csrw  mie, t0
  csrr  a0, sie
  CHECK(a0, 0x222, 11)
  csrw  sie, zero
  csrr  a0, mie
  CHECK(a0, 0x808, 12)
  csrw  mie, zero
  li    t0, SIP_SSIP
  csrs  mip, t0
  csrr  a0, sip
  CHECK(a0, SIP_SSIP, 13)
  csrc  sip, t0
  csrr  a0, mip
  andi  a0, a0, SIP_SSIP
  CHECK(a0, 0, 14)
  csrw  medeleg, zero
  csrw  mideleg, zero

  /* sstatus is a view of mstatus */
  li    t0, MSTATUS_SPIE | MSTATUS_SPP | MSTATUS_SUM | MSTATUS_MXR
  csrs  mstatus, t0
  csrr  a0, sstatus
  and   a1, a0, t0
  CHECK_REG(a1, t0, 15)
  csrc  sstatus, t0
  csrr  a0, mstatus
  and   a1, a0, t0
  CHECK(a1, 0, 16)

  /* An M-mode trap is never delegated */
  li    t0, 0x4
  csrw  medeleg, t0
  li    s7, 0
  csrw  mhartid, zero          /* read-only CSR: illegal */
  CHECK(s7, 1, 17)
  CHECK(s8, 2, 18)
  CHECK(s10, 0xf1401073, 19)
  csrw  medeleg, zero

  /* ---- S-mode without delegation ---- */
  li    t0, MSTATUS_MPRV | MSTATUS_MPIE
  csrs  mstatus, t0
  li    s7, 0
  MRET_TO_S(s_part1)
s_part1:
  csrr  a1, sstatus
  li    a7, 0
  ecall                        /* cause 9 to M */
  csrr  a2, mstatus            /* illegal from S */
  csrr  a3, mhartid            /* illegal from S */
  ebreak
  li    t0, BAD_ADDR
  ld    a4, 0(t0)              /* load access fault */
  sd    a4, 8(t0)              /* store access fault */
  csrr  a5, satp               /* legal: TVM clear */
  sfence.vma
  GO_M(m_after_s1)
m_after_s1:
  CHECK(s7, 6, 20)
  /* MRET to S cleared MPRV; the last trap saved MPP = S */
  csrr  a0, mstatus
  li    t0, MSTATUS_MPRV
  and   a1, a0, t0
  CHECK(a1, 0, 21)
  li    t0, MSTATUS_MPP
  and   a1, s11, t0
  CHECK(a1, MSTATUS_MPP_S, 22)

  /* ---- S-mode traps: TSR, TVM, TW, counters ---- */
  li    t0, MSTATUS_TSR | MSTATUS_TVM | MSTATUS_TW
  csrs  mstatus, t0
  csrw  mcounteren, zero
  li    s7, 0
  MRET_TO_S(s_part2)
s_part2:
  sret                         /* TSR: illegal */
  csrr  a1, satp               /* TVM: illegal */
  csrw  satp, zero             /* TVM: illegal */
  sfence.vma zero, zero        /* TVM: illegal */
  wfi                          /* TW: illegal */
  rdcycle a2                   /* mcounteren.CY clear: illegal */
  rdtime a2                    /* mcounteren.TM clear: illegal */
  rdinstret a2                 /* mcounteren.IR clear: illegal */
  csrr  a2, hpmcounter3        /* mcounteren.HPM3 clear: illegal */
  GO_M(m_after_s2)
m_after_s2:
  CHECK(s7, 9, 23)
  li    t0, MSTATUS_TSR | MSTATUS_TVM | MSTATUS_TW
  csrc  mstatus, t0
  li    t0, 0xf
  csrw  mcounteren, t0
  csrw  scounteren, zero
  li    s7, 0
  MRET_TO_S(s_part3)
s_part3:
  rdcycle a2                   /* allowed in S */
  rdtime a2
  rdinstret a2
  csrr  a2, hpmcounter3
  csrr  a3, scounteren
  li    t0, 0x5
  csrw  scounteren, t0
  csrr  a3, scounteren
  GO_M(m_after_s3)
m_after_s3:
  CHECK(s7, 0, 24)
  CHECK(a3, 5, 25)

  /* ---- U-mode without delegation ---- */
  li    s7, 0
  MRET_TO_U(u_part1)
u_part1:
  rdcycle a2                   /* CY in both: allowed */
  rdtime a2                    /* TM in mcounteren only: illegal */
  rdinstret a2                 /* IR in both: allowed */
  csrr  a2, hpmcounter3        /* HPM3 in mcounteren only: illegal */
  csrr  a3, sstatus            /* illegal from U */
  csrr  a3, mstatus            /* illegal from U */
  wfi                          /* illegal in U (S-mode exists) */
  sret                         /* illegal in U */
  mret                         /* illegal in U */
  sfence.vma                   /* illegal in U */
  li    a7, 0
  ecall                        /* cause 8 to M */
  GO_M(m_after_u1)
m_after_u1:
  CHECK(s7, 9, 26)
  CHECK(s8, 8, 27)
  li    t0, MSTATUS_MPP
  and   a1, s11, t0
  CHECK(a1, 0, 28)

  /* ---- delegation to S: U-mode traps go to the S handler ---- */
  li    t0, (1 << 1) | (1 << 2) | (1 << 3) | (1 << 5) | (1 << 7) | (1 << 8)
  csrw  medeleg, t0
  li    s7, 0
  li    s6, 0
  MRET_TO_S(s_part4)
s_part4:
  /* S-mode: SRET to U with SPP = U, SPIE = 1 */
  li    t0, MSTATUS_SPP
  csrc  sstatus, t0
  li    t0, MSTATUS_SPIE
  csrs  sstatus, t0
  la    t0, u_part2
  csrw  sepc, t0
  sret
u_part2:
  li    a7, 0
  ecall                        /* cause 8 to S */
  csrr  a3, sstatus            /* illegal: cause 2 to S */
  ebreak                       /* cause 3 to S */
  li    t0, BAD_ADDR
  lw    a4, 0(t0)              /* cause 5 to S */
  sw    a4, 0(t0)              /* cause 7 to S */
  la    ra, u_after_fetch
  jalr  zero, 0(t0)            /* fetch access fault: cause 1 to S */
u_after_fetch:
  li    t0, FAR_TARGET
  la    ra, u_after_far
  jalr  ra, 0(t0)              /* target beyond the pc width: cause 1 to S */
u_after_far:
  GO_M(m_after_u2)             /* ECALL to S, forwarded to M */
m_after_u2:
  CHECK(s6, 7, 29)
  CHECK(s7, 0, 30)
  li    t0, FAR_TARGET
  CHECK_REG(s3, t0, 42)        /* sepc = stval = the far target */
  CHECK_REG(s4, t0, 43)
  csrw  medeleg, zero

  /* ---- WFI in S with TW clear; the delegated software interrupt ---- */
  li    t0, SIP_SSIP
  csrw  mideleg, t0
  csrw  mie, t0
  csrs  mip, t0
  li    s6, 0
  li    s7, 0
  MRET_TO_S(s_part5)
s_part5:
  csrci sstatus, MSTATUS_SIE
  wfi                          /* SSIP pending and enabled: no sleep, no trap */
  CHECK(s6, 0, 31)
  csrsi sstatus, MSTATUS_SIE   /* the interrupt is taken right after this write */
  CHECK(s6, 1, 32)
  li    t0, 0x8000000000000001
  CHECK_REG(s2, t0, 33)
  /* vectored stvec: the interrupt enters at base + 4 */
  la    t0, s_vectors
  ori   t0, t0, 1
  csrw  stvec, t0
  li    t0, SIP_SSIP
  csrs  sip, t0                /* S-mode may set SSIP when it is delegated */
  CHECK(s6, 2, 34)
  la    t0, s_handler
  csrw  stvec, t0
  GO_M(m_after_s5)
m_after_s5:
  CHECK(s7, 0, 35)
  csrw  mie, zero
  csrw  mideleg, zero
  li    t0, SIP_SSIP
  csrc  mip, t0

  /* ---- MRET to a return address beyond the pc width ---- */
  li    s7, 0
  li    t0, MSTATUS_MPP
  csrs  mstatus, t0
  li    t0, FAR_TARGET + 0x1000
  csrw  mepc, t0
  la    ra, m_after_far_mret
  mret
m_after_far_mret:
  CHECK(s7, 1, 36)
  CHECK(s8, 1, 37)
  li    t0, FAR_TARGET + 0x1000
  CHECK_REG(s9, t0, 38)
  CHECK_REG(s10, t0, 39)

  /* ---- SRET to a return address beyond the pc width: the fault is taken in U-mode ---- */
  li    s7, 0
  MRET_TO_S(s_far_sret)
s_far_sret:
  li    t0, MSTATUS_SPP
  csrc  sstatus, t0
  li    t0, FAR_TARGET + 0x2000
  csrw  sepc, t0
  la    ra, u_after_far_sret
  sret
u_after_far_sret:
  csrr  a1, instret            /* U-mode: allowed (CY and IR in both counteren) */
  GO_M(m_after_far_sret)
m_after_far_sret:
  CHECK(s7, 1, 47)
  CHECK(s8, 1, 48)
  li    t0, FAR_TARGET + 0x2000
  CHECK_REG(s9, t0, 49)
  CHECK_REG(s10, t0, 50)
  li    t0, MSTATUS_MPP
  and   a1, s11, t0
  CHECK(a1, 0, 51)             /* taken from U-mode */

  /* ---- an interrupt pending when a far return address would be fetched is taken first,
   *      with epc = the target; the fault follows when the handler returns there ---- */
  csrci mstatus, MSTATUS_SIE
  li    t0, SIP_SSIP
  csrw  mideleg, t0
  csrw  mie, t0
  csrs  mip, t0
  li    s6, 0
  li    s7, 0
  MRET_TO_S(s_far_irq)
s_far_irq:
  li    t0, MSTATUS_SPP
  csrc  sstatus, t0
  li    t0, FAR_TARGET + 0x3000
  csrw  sepc, t0
  la    ra, u_after_far_irq
  sret
u_after_far_irq:
  GO_M(m_after_far_irq)
m_after_far_irq:
  csrw  mie, zero
  csrw  mideleg, zero
  CHECK(s6, 1, 52)
  li    t0, 0x8000000000000001
  CHECK_REG(s2, t0, 53)
  li    t0, FAR_TARGET + 0x3000
  CHECK_REG(s3, t0, 54)
  CHECK(s7, 1, 55)
  CHECK(s8, 1, 56)
  CHECK_REG(s9, t0, 57)

  /* ---- trap vector beyond the pc width: U ecall delegated to S with a far stvec; the
   *      fetch at the vector faults in S-mode (not delegated) and comes to M ---- */
  li    t0, (1 << 8)
  csrw  medeleg, t0
  li    t0, FAR_TARGET
  csrw  stvec, t0
  li    s7, 0
  MRET_TO_U(u_part3)
u_part3:
  la    ra, s_after_far_vec
  li    a7, 0
  ecall
s_after_far_vec:
  /* back in S-mode (the M handler returned to ra with MPP = S) */
  csrr  a1, scause
  GO_M(m_after_far_vec)
m_after_far_vec:
  CHECK(s7, 1, 40)
  li    t0, FAR_TARGET
  CHECK_REG(s9, t0, 44)
  CHECK(s8, 1, 45)
  csrw  medeleg, zero
  la    t0, s_handler
  csrw  stvec, t0
  CHECK(a1, 8, 41)

  TEST_PASS

/* ---------------------------------------------------------------------------------------
 * M-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_SERVICE_DISPATCH
  M_TRAP_RECORD
  csrr  s11, mstatus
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
  csrr  s5, sstatus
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
  li    t3, SIP_SSIP
  csrc  sip, t3
  sret
s_service:
  ecall                        /* cause 9 to M with a7 = 1 */

  .balign 64
s_vectors:
  j     s_handler
  j     s_handler
