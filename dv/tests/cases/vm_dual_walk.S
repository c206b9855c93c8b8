/*
 * vm_dual_walk.S - two data page walks in flight at once: both address pipes miss the DTLB
 * on different pages in the same cycles.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr
 *
 * M-mode opens PMP and maps, besides a 1 GB identity superpage for the program (RWX, A and D
 * set), 256 4 KB data pages at VA 0x4000_0000 (R, A set), page i onto physical data page
 * i % 8, whose first two doublewords hold 1 + i % 8. S-mode runs 4 rounds; each flushes the TLBs
 * (SFENCE.VMA) and loads one doubleword of every data page, 8 independent loads per
 * block, two pages per pair of loads, so that both address pipes miss the DTLB on two new
 * pages and the MMU walks both at once (the testbench's MMU probe counts the cycles with two
 * data walks: COVER mmu_dual_data_walk, required > 0 on the Application configuration). The
 * loads are summed; Spike compares every retired instruction, and S-mode checks the sum and
 * reports through an ECALL (a0 = 0: pass).
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_DATA 0x40000000
#define NPAGES 256
#define NPHYS 8
#define ROUNDS 4
/* sum of 1 + i % 8 over the pages, times the rounds */
#define EXPECT (ROUNDS * (NPAGES / NPHYS) * (NPHYS * (NPHYS + 1) / 2))

  .option norvc
  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  PMP_ALLOW_ALL
  csrw  medeleg, zero
  /* root[2]: 1 GB identity at 0x8000_0000; root[1]: l1; l1[0]: l0 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  /* physical data page k holds 1 + k in its first two doublewords */
  la    a1, data_pages
  li    t1, 1
  li    t2, NPHYS
1:
  sd    t1, 0(a1)
  sd    t1, 8(a1)
  li    t0, 4096
  add   a1, a1, t0
  addi  t1, t1, 1
  bleu  t1, t2, 1b
  /* l0[i]: data page i % 8, R, A set */
  la    a1, pt_l0
  li    t1, 0
  li    t2, NPAGES
2:
  andi  t3, t1, NPHYS - 1
  slli  t3, t3, 12
  la    t0, data_pages
  add   t0, t0, t3
  srli  t0, t0, 12
  slli  t0, t0, 10
  ori   t0, t0, PTE_V | PTE_R | PTE_A
  slli  t3, t1, 3
  add   t3, t3, a1
  sd    t0, 0(t3)
  addi  t1, t1, 1
  bltu  t1, t2, 2b
  la    t0, pt_root
  srli  t0, t0, 12
  li    t1, (8 << 60) | (1 << 44)
  or    t0, t0, t1
  csrw  satp, t0
  sfence.vma
  /* MRET to s_main in S-mode */
  li    t0, 0x1800
  csrc  mstatus, t0
  li    t0, 0x800
  csrs  mstatus, t0
  la    t0, s_main
  csrw  mepc, t0
  mret

/* M-mode: the ECALL from S ends the test (a0 = 0 pass, else the failure code); any other
 * trap fails. */
  .balign 4
m_handler:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, 1f
  beqz  a0, 2f
  j     elm_fail_a0
2:
  j     elm_pass
1:
  addi  a0, t0, 1000
elm_fail_a0:
  mv    t5, a0
  j     elm_fail

/* One block: 8 independent loads from 8 consecutive pages; each base register points 2056
 * bytes into the first of its two pages, so -2048 reaches doubleword 1 of that page and 2040
 * doubleword 0 of the next one */
#define BLOCK             \
  ld    t0, -2048(s1);    \
  ld    t1, 2040(s1);     \
  add   s1, s1, s7;       \
  ld    t2, -2048(s8);    \
  ld    t3, 2040(s8);     \
  add   s8, s8, s7;       \
  ld    t4, -2048(s9);    \
  ld    t5, 2040(s9);     \
  add   s9, s9, s7;       \
  ld    t6, -2048(s10);   \
  ld    a2, 2040(s10);    \
  add   s10, s10, s7;     \
  add   t0, t0, t1;       \
  add   t2, t2, t3;       \
  add   t4, t4, t5;       \
  add   t6, t6, a2;       \
  add   t0, t0, t2;       \
  add   t4, t4, t6;       \
  add   s5, s5, t0;       \
  add   s5, s5, t4

s_main:
  li    s5, 0                 /* sum of the loads */
  li    s3, 0                 /* round */
  li    s4, ROUNDS
  li    s7, 8 * 4096          /* 8 pages per block */
1:
  sfence.vma
  li    s1, VA_DATA + 2056
  li    t0, 2 * 4096
  add   s8, s1, t0
  add   s9, s8, t0
  add   s10, s9, t0
  li    s6, NPAGES / 8
2:
  BLOCK
  addi  s6, s6, -1
  bnez  s6, 2b
  addi  s3, s3, 1
  bltu  s3, s4, 1b
  li    a0, 1
  li    t0, EXPECT
  bne   s5, t0, 3f
  li    a0, 0
3:
  ecall
4:
  j     4b

  .section .data.pt, "aw", @progbits
  .balign 4096
  SV39_TABLE_SPACE
data_pages:
  .zero 4096 * NPHYS
