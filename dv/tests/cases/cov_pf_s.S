/*
 * cov_pf_s.S - instruction, load and store page faults taken from S-mode to M-mode (not
 * delegated).
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * Directed test for the trap covergroup of the test plan (x_exc_s_target: the page faults
 * from S entering M; cov_vm_faults has them from U and through MPRV). M-mode opens PMP over
 * everything, sets menvcfg.ADUE (hardware A/D update, as this core does; every PTE here has
 * A and D set anyway), delegates nothing and writes satp (Sv39, ASID 3). Tables, without the
 * U bit (S-mode pages): a 1 GB identity superpage at 0x8000_0000 with R, W, X, A and D (the
 * program runs there from S); under VA 0x4000_0000 a level-1 and a level-0 table:
 *   l0[0] page_a R A (read-only), l0[1] invalid, l0[2] page_a R W A D (not executable).
 * From S: a load of l0[0] (succeeds), a store to it (store page fault), an AMO to it (store
 * page fault), a load of l0[1] (load page fault) and a jump to l0[2] (instruction page
 * fault).
 * Spike compares every retired instruction; the program checks the trap count, causes,
 * tvals, the privilege each trap came from (mstatus.MPP) and the values it loads.
 * M handler: s7 count, s8 mcause, s9 mepc, s10 mtval, s11 mstatus.MPP; resumes at mepc + 4,
 * after an instruction page fault at ra. A trap with a7 = 1 is a service call: back to
 * M-mode at the address in a0.
 */
#include "elm_test.h"
#define MSTATUS_MPP   0x1800
#define MSTATUS_MPP_S 0x800
#define PTE_V 0x1
#define PTE_R 0x2
#define PTE_W 0x4
#define PTE_X 0x8
#define PTE_U 0x10
#define PTE_A 0x40
#define PTE_D 0x80
#define VA_BASE       0x40000000
#define SATP_SV39     (8 << 60)
#define PAGE_A_VALUE  0x0badc0de12345678
#define CAUSE_IPF     12
#define CAUSE_LPF     13
#define CAUSE_SPF     15

/* t0 = PTE of the physical page at label with flags */
#define MAKE_PTE(label, flags) \
  la    t0, label;             \
  srli  t0, t0, 12;            \
  slli  t0, t0, 10;            \
  ori   t0, t0, flags

/* Check the last trap: count n, cause c, tval = register tv, MPP field = mpp (code base k) */
#define CHECK_TRAP(n, c, tv, mpp, k) \
  CHECK(s7, n, k);                   \
  CHECK(s8, c, k + 1);               \
  CHECK_REG(s10, tv, k + 2);         \
  CHECK(s11, mpp, k + 3)

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  li    a7, 0
  csrw  medeleg, zero
  csrw  mideleg, zero
  /* PMP entry 0: NAPOT over everything, RWX (S needs a region) */
  li    t0, -1
  csrw  pmpaddr0, t0
  li    t0, 0x1f
  csrw  pmpcfg0, t0
  /* hardware A/D update */
  li    t0, 1 << 61
  csrs  menvcfg, t0

  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1]: pointer to l1 */
  la    a1, pt_root
  li    t0, (0x80000 << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd    t0, 16(a1)
  MAKE_PTE(pt_l1, PTE_V)
  sd    t0, 8(a1)
  la    a1, pt_l1
  MAKE_PTE(pt_l0, PTE_V)
  sd    t0, 0(a1)
  /* l0: 0 page_a R A, 1 invalid, 2 page_a RW A D (not executable) */
  la    a1, pt_l0
  MAKE_PTE(page_a, PTE_V | PTE_R | PTE_A)
  sd    t0, 0(a1)
  sd    zero, 8(a1)
  MAKE_PTE(page_a, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd    t0, 16(a1)
  la    a1, page_a
  li    t0, PAGE_A_VALUE
  sd    t0, 0(a1)

  /* satp: Sv39, ASID 3, root */
  la    t0, pt_root
  srli  t0, t0, 12
  li    t1, SATP_SV39 | (3 << 44)
  or    t0, t0, t1
  csrw  satp, t0
  sfence.vma

  /* ---- from S ---- */
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  la    t0, s_main
  csrw  mepc, t0
  mret
s_main:
  li    a2, VA_BASE
  ld    a3, 0(a2)
  li    t1, PAGE_A_VALUE
  CHECK_REG(a3, t1, 1)
  li    t1, 0x55
  sd    t1, 8(a2)                 /* read-only page: store page fault */
  addi  t2, a2, 8
  CHECK_TRAP(1, CAUSE_SPF, t2, MSTATUS_MPP_S, 10)
  li    t1, 1
  amoadd.d a4, t1, (a2)           /* AMO on the read-only page: store page fault */
  CHECK_TRAP(2, CAUSE_SPF, a2, MSTATUS_MPP_S, 20)
  li    a4, VA_BASE + 0x1000
  ld    a3, 16(a4)                /* invalid PTE: load page fault */
  addi  t2, a4, 16
  CHECK_TRAP(3, CAUSE_LPF, t2, MSTATUS_MPP_S, 30)
  la    ra, 1f
  li    a4, VA_BASE + 0x2000
  jalr  zero, 0(a4)               /* page without X: instruction page fault */
1:
  CHECK_TRAP(4, CAUSE_IPF, a4, MSTATUS_MPP_S, 40)
  la    a0, m_end
  li    a7, 1
  ecall

m_end:
  CHECK(s7, 4, 50)
  /* page_a unchanged (every store faulted) */
  la    a1, page_a
  ld    a3, 0(a1)
  li    t1, PAGE_A_VALUE
  CHECK_REG(a3, t1, 90)
  ld    a3, 8(a1)
  CHECK(a3, 0, 91)
  csrw  satp, zero
  sfence.vma
  TEST_PASS

/* ---------------------------------------------------------------------------------------
 * M-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  li    t3, 1
  beq   a7, t3, m_service
  addi  s7, s7, 1
  csrr  s8, mcause
  csrr  s9, mepc
  csrr  s10, mtval
  csrr  s11, mstatus
  li    t3, MSTATUS_MPP
  and   s11, s11, t3
  li    t3, CAUSE_IPF
  beq   s8, t3, m_to_ra
  addi  t3, s9, 4
  csrw  mepc, t3
  mret
m_to_ra:
  csrw  mepc, ra
  mret
m_service:
  li    a7, 0
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3
  csrw  mepc, a0
  mret

  .data
  .align 12
pt_root:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
page_a:
  .zero 4096
