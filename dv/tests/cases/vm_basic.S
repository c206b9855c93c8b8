/*
 * vm_basic.S - M-mode builds a small Sv39 page table and runs S-mode code through it.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * M-mode opens PMP over everything, sets menvcfg.ADUE (hardware A/D update, as this core
 * does), delegates page faults to S, writes satp (Sv39, ASID 5) and enters S-mode at a
 * virtual address equal to its physical address (a 1 GB identity superpage at 0x8000_0000
 * with A and D set). Through a level-1 and a level-0 table under VA 0x4000_0000, S-mode:
 *   - stores and loads a 4 KB page, and reads it back through an alias page whose PTE has A
 *     and D clear (the hardware sets them; M-mode checks them afterwards);
 *   - takes page faults (delegated, stval = the virtual address): a store to a read-only
 *     page, a load from an invalid PTE, a load from a U page without SUM (then with SUM it
 *     succeeds), a load from a misaligned 2 MB superpage, a fetch from a non-executable page;
 *   - loads through an aligned 2 MB superpage;
 *   - remaps a 4 KB page, runs SFENCE.VMA by address and ASID, and reads the new page;
 *   - switches to ASID 6 with the same tables and runs SFENCE.VMA by ASID.
 * Spike compares every retired instruction; the program also checks the values it reads.
 * S handler: s2 scause, s3 sepc, s4 stval, s6 count; resumes at sepc + 4. An ECALL from S
 * returns to M-mode at the address in a0.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_BASE       0x40000000

  .option norvc
  .text
  .globl main
main:
  li    s6, 0
  la    t0, s_handler
  csrw  stvec, t0
  la    t0, m_handler
  csrw  mtvec, t0
  /* PMP entry 0: NAPOT over everything, RWX (S-mode needs a region) */
  PMP_ALLOW_ALL
  /* hardware A/D update */
  MENVCFG_ADUE_SET
  /* delegate instruction, load and store page faults to S */
  li    t0, (1 << 12) | (1 << 13) | (1 << 15)
  csrw  medeleg, t0

  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1]: pointer to l1 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  /* l1[1] (a1 = pt_l1): misaligned 2 MB leaf; l1[2]: 2 MB leaf at 0x8020_0000 */
  li    t0, ((0x80000 + 1) << 10) | PTE_V | PTE_R | PTE_A
  sd    t0, 8(a1)
  li    t0, ((0x80000 + 0x200) << 10) | PTE_V | PTE_R | PTE_A
  sd    t0, 16(a1)
  /* l0: 0 page_a RW A D, 1 page_a RW (A, D clear), 2 page_b R A, 3 invalid,
   * 4 page_b U RW A D, 5 page_a R A (not executable) */
  la    a1, pt_l0
  MAKE_PTE(page_a, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd    t0, 0(a1)
  MAKE_PTE(page_a, PTE_V | PTE_R | PTE_W)
  sd    t0, 8(a1)
  MAKE_PTE(page_b, PTE_V | PTE_R | PTE_A)
  sd    t0, 16(a1)
  sd    zero, 24(a1)
  MAKE_PTE(page_b, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D)
  sd    t0, 32(a1)
  MAKE_PTE(page_a, PTE_V | PTE_R | PTE_A)
  sd    t0, 40(a1)
  /* page_b holds a known value */
  la    a1, page_b
  li    t0, 0x0123456789abcdef
  sd    t0, 0(a1)

  /* satp: Sv39, ASID 5, root */
  SATP_SV39_SET(pt_root, 5)
  MRET_TO_S(s_main)

  /* ---- S-mode ---- */
s_main:
  li    a2, VA_BASE
  li    t1, 0x5a5a00001111aaaa
  sd    t1, 0(a2)
  ld    a3, 0(a2)
  CHECK_REG(a3, t1, 1)
  /* alias page with A and D clear: load, then store */
  li    a4, VA_BASE + 0x1000
  ld    a3, 0(a4)
  CHECK_REG(a3, t1, 2)
  li    t1, 0x77
  sd    t1, 8(a4)
  ld    a3, 8(a2)
  CHECK(a3, 0x77, 3)

  /* store to a read-only page: store page fault */
  li    a4, VA_BASE + 0x2000
  sd    t1, 16(a4)
  CHECK(s2, 15, 4)
  addi  t0, a4, 16
  CHECK_REG(s4, t0, 5)
  ld    a3, 0(a4)
  li    t0, 0x0123456789abcdef
  CHECK_REG(a3, t0, 6)

  /* invalid PTE: load page fault */
  li    a4, VA_BASE + 0x3000
  ld    a3, 40(a4)
  CHECK(s2, 13, 7)
  addi  t0, a4, 40
  CHECK_REG(s4, t0, 8)

  /* U page from S without SUM: fault; with SUM: the value */
  li    a4, VA_BASE + 0x4000
  ld    a3, 0(a4)
  CHECK(s2, 13, 9)
  li    t0, MSTATUS_SUM
  csrs  sstatus, t0
  ld    a3, 0(a4)
  li    t0, 0x0123456789abcdef
  CHECK_REG(a3, t0, 10)
  li    t0, MSTATUS_SUM
  csrc  sstatus, t0

  /* misaligned 2 MB superpage: load page fault */
  li    a4, VA_BASE + 0x200000
  ld    a3, 8(a4)
  CHECK(s2, 13, 11)
  /* aligned 2 MB superpage at PA 0x8020_0000 */
  li    a4, VA_BASE + 0x400000
  ld    a3, 0(a4)
  li    a5, 0x80200000
  ld    a6, 0(a5)
  CHECK_REG(a3, a6, 12)

  /* fetch from a page without X: instruction page fault, stval = the target */
  li    s6, 0
  la    ra, 1f
  li    a4, VA_BASE + 0x5000
  jalr  zero, 0(a4)
1:
  CHECK(s2, 12, 13)
  li    t0, VA_BASE + 0x5000
  CHECK_REG(s4, t0, 14)

  /* remap page 0 to page_b, SFENCE.VMA by address and ASID, read the new page */
  la    a1, pt_l0
  MAKE_PTE(page_b, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd    t0, 0(a1)
  li    t1, 5
  sfence.vma a2, t1
  ld    a3, 0(a2)
  li    t0, 0x0123456789abcdef
  CHECK_REG(a3, t0, 15)

  /* ASID 6 on the same tables, SFENCE.VMA by ASID */
  csrr  t0, satp
  li    t1, 0xffffull << 44
  not   t1, t1
  and   t0, t0, t1
  li    t1, 6 << 44
  or    t0, t0, t1
  csrw  satp, t0
  li    t1, 6
  sfence.vma zero, t1
  ld    a3, 0(a2)
  li    t0, 0x0123456789abcdef
  CHECK_REG(a3, t0, 16)
  ld    a3, 8(a4)

  la    a0, m_done
  ecall

  /* ---- back in M-mode: A and D of the alias PTE were set by the hardware ---- */
m_done:
  la    a1, pt_l0
  ld    a3, 8(a1)
  andi  a3, a3, PTE_A | PTE_D
  CHECK(a3, PTE_A | PTE_D, 17)
  SATP_BARE
  TEST_PASS

  /* S-mode trap handler: record and skip the faulting instruction (jalr: back to ra) */
  .align 4
s_handler:
  csrr  s2, scause
  csrr  s3, sepc
  csrr  s4, stval
  addi  s6, s6, 1
  li    t0, 12
  beq   s2, t0, 2f
  addi  s3, s3, 4
  csrw  sepc, s3
  sret
2:
  csrw  sepc, ra
  sret

  /* M-mode trap handler: ECALL from S returns to M at a0; anything else fails */
  .align 4
m_handler:
  M_ECALL_RETURN_HANDLER

  .data
  .align 12
  SV39_TABLE_SPACE
page_a:
  .zero 4096
page_b:
  .zero 4096
