/*
 * dbg_halt_walk.S - a loop of page walks for halts that meet a walk in flight.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * M-mode opens PMP over everything, sets menvcfg.ADUE, writes satp (Sv39, ASID 3) and enters
 * S-mode at a virtual address equal to its physical address (a 1 GB identity superpage at
 * 0x8000_0000 with A and D set). Under VA 0x4000_0000 a level-1 and a level-0 table map 256
 * 4 KB pages onto 16 data frames (page i on frame i mod 16, A and D set). S-mode runs ROUNDS
 * rounds; each starts with SFENCE.VMA (every TLB level cold), then loads from and stores to
 * every page, each access a TLB miss and a page walk, with SFENCE.VMA again after every 64
 * pages. The sum of the values loaded is checked at the end; the debugger halts the loop
 * (+dbg_seq=halt_regs) and the testbench's elm_dbg_probe counts the halt requests that met a
 * walker busy. Spike compares every retired instruction. An ECALL from S returns to M-mode at
 * the address in a0; any other trap fails.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_BASE       0x40000000
#define PAGES         256
#define FRAMES        16
#define ROUNDS        12

  .option norvc
  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  /* PMP entry 0: NAPOT over everything, RWX (S-mode needs a region) */
  PMP_ALLOW_ALL
  MENVCFG_ADUE_SET
  csrw  medeleg, zero

  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1]: pointer to l1 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  /* l0[i]: frame i mod 16, RW A D */
  la    a1, pt_l0
  la    a2, frames
  srli  a2, a2, 12
  li    a3, 0
1:
  andi  t1, a3, FRAMES - 1
  add   t0, a2, t1
  slli  t0, t0, 10
  ori   t0, t0, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  slli  t1, a3, 3
  add   t1, a1, t1
  sd    t0, 0(t1)
  addi  a3, a3, 1
  li    t1, PAGES
  blt   a3, t1, 1b

  /* satp: Sv39, ASID 3, root */
  SATP_SV39_SET(pt_root, 3)
  MRET_TO_S(s_main)

  /* ---- S-mode: s2 round, s3 page, s4 sum of the values loaded ---- */
s_main:
  li    s2, 0
  li    s4, 0
2:
  sfence.vma
  li    s3, 0
3:
  /* page s3 at offset 8 * (s3 / 16): a word of its own in the shared frame */
  slli  t0, s3, 12
  li    t1, VA_BASE
  add   t0, t0, t1
  srli  t1, s3, 4
  slli  t1, t1, 3
  add   t0, t0, t1
  ld    t2, 0(t0)
  add   s4, s4, t2
  addi  t2, t2, 1
  sd    t2, 0(t0)
  addi  s3, s3, 1
  andi  t1, s3, 63
  bnez  t1, 4f
  sfence.vma
4:
  li    t1, PAGES
  blt   s3, t1, 3b
  addi  s2, s2, 1
  li    t1, ROUNDS
  blt   s2, t1, 2b
  /* every word starts at 0 and is incremented once per round: the sum over all rounds is
   * PAGES * ROUNDS * (ROUNDS - 1) / 2 */
  li    t1, PAGES * ROUNDS * (ROUNDS - 1) / 2
  CHECK_REG(s4, t1, 1)
  la    a0, m_done
  ecall

m_done:
  SATP_BARE
  TEST_PASS

  /* M-mode trap handler: ECALL from S returns to M at a0; anything else fails */
  .align 4
m_handler:
  M_ECALL_RETURN_HANDLER

  .data
  .align 12
  SV39_TABLE_SPACE
frames:
  .zero 4096 * FRAMES
