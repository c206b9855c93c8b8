/*
 * vm_sfence_ad.S - SFENCE.VMA at the ROB head while a hardware A-bit update is in flight.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * M-mode opens PMP, sets menvcfg.ADUE (hardware A/D update) and maps, besides a 1 GB
 * identity superpage for the program (RWX, A and D set), two 4 KB code pages at VA
 * 0x4000_0000: race_prev (A set) and race_page right after it (A clear). S-mode then runs
 * 64 rounds; each writes race_page's PTE with A clear, flushes, and jumps into a chain of
 * dependent ADDs at the end of race_prev that ends with SFENCE.VMA (by address, the address
 * of race_page) as the last instruction of the page. Fetch runs ahead into race_page, whose
 * walk sets A with a compare-and-swap, while the chain delays the SFENCE.VMA's arrival at the
 * ROB head by 0 to 63 cycles, so that in some rounds it arrives during the update. The
 * testbench's MMU probe counts those cycles (COVER mmu_sfence_ad, required > 0 by the suite).
 * race_page counts the rounds; the chain sums its lengths. Spike compares every retired
 * instruction; S-mode checks both counts and reports through an ECALL (a0 = 0: pass).
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_RACE 0x40000000
#define ROUNDS 64
#define CHAIN 64
#define CHAIN_OFF (4096 - 4 * CHAIN - 4)

  .option norvc
  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  PMP_ALLOW_ALL
  MENVCFG_ADUE_SET
  csrw  medeleg, zero
  /* root[2]: 1 GB identity at 0x8000_0000; root[1]: l1; l1[0]: l0 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  /* l0[0]: race_prev RX A; l0[1]: race_page RX, A clear (written again every round) */
  la    a1, pt_l0
  MAKE_PTE(race_prev, PTE_V | PTE_R | PTE_X | PTE_A)
  sd    t0, 0(a1)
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

s_main:
  la    s1, pt_l0
  addi  s1, s1, 8
  MAKE_PTE(race_page, PTE_V | PTE_R | PTE_X)
  mv    s2, t0
  li    s3, 0                 /* round = 64 - chain length */
  li    s5, 0                 /* rounds seen by race_page */
  li    s6, ROUNDS
  li    t3, 0                 /* sum of the chain lengths */
  li    a0, VA_RACE + 4096    /* SFENCE.VMA address: race_page */
  la    s4, 2f
1:
  sd    s2, 0(s1)
  sfence.vma
  li    t1, VA_RACE + CHAIN_OFF
  slli  t2, s3, 2
  add   t1, t1, t2
  jr    t1
2:
  addi  s3, s3, 1
  bltu  s3, s6, 1b
  li    a0, 1
  bne   s5, s6, 3f
  li    a0, 2
  li    t0, CHAIN * (CHAIN + 1) / 2
  bne   t3, t0, 3f
  li    a0, 0
3:
  ecall
4:
  j     4b

/* race_prev (VA 0x4000_0000) ends with the chain and the SFENCE.VMA; race_page follows. */
  .section .text.race, "ax", @progbits
  .balign 4096
race_prev:
  .fill CHAIN_OFF / 4, 4, 0x00000013  /* NOPs up to the chain */
  .rept CHAIN
  addi  t3, t3, 1
  .endr
  sfence.vma a0
race_page:
  addi  s5, s5, 1
  jr    s4
  .balign 4096

  .section .data.pt, "aw", @progbits
  .balign 4096
  SV39_TABLE_SPACE
