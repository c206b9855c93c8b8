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
#include "elm_seq.h"
#define VA_BASE       0x40000000
#define PAGE_A_VALUE  0x0badc0de12345678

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
  PMP_ALLOW_ALL
  /* hardware A/D update */
  MENVCFG_ADUE_SET

  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1]: pointer to l1 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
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
  SATP_SV39_SET(pt_root, 3)

  /* ---- from S ---- */
  MRET_TO_S(s_main)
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
  GO_M(m_end)

m_end:
  CHECK(s7, 4, 50)
  /* page_a unchanged (every store faulted) */
  la    a1, page_a
  ld    a3, 0(a1)
  li    t1, PAGE_A_VALUE
  CHECK_REG(a3, t1, 90)
  ld    a3, 8(a1)
  CHECK(a3, 0, 91)
  SATP_BARE
  TEST_PASS

/* ---------------------------------------------------------------------------------------
 * M-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_PF_HANDLER

  .data
  .align 12
  SV39_TABLE_SPACE
page_a:
  .zero 4096
