/*
 * vm_sfence_fetch.S - instruction fetch after SFENCE.VMA uses the new translation.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * M-mode builds an Sv39 table (a 1 GB identity superpage at 0x8000_0000 for the program,
 * and VA 0x4000_0000 mapped by a level-0 PTE to the code page code_a) and enters S-mode.
 * S-mode calls VA 0x4000_0000 twice. code_a rewrites that PTE to point to code_b, runs
 * SFENCE.VMA and goes on at the next address; code_b holds the same instructions with a
 * different constant. The privileged specification orders the PTE store before every later
 * implicit reference, instruction fetches included: the instruction after SFENCE.VMA must
 * come from code_b (a0 = 2), although the core may have fetched it from code_a already.
 * The second call then starts in code_b. Spike compares every retired instruction.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_BASE       0x40000000

  .option norvc
  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  /* PMP entry 0: NAPOT over everything, RWX (S-mode needs a region) */
  PMP_ALLOW_ALL
  /* hardware A/D update */
  MENVCFG_ADUE_SET

  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1] -> l1 -> l0 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  la    a1, pt_l0
  MAKE_PTE(code_a, PTE_V | PTE_R | PTE_X | PTE_A)
  sd    t0, 0(a1)

  SATP_SV39_SET(pt_root, 5)
  MRET_TO_S(s_main)

  /* ---- S-mode ---- */
s_main:
  la    a1, pt_l0
  MAKE_PTE(code_b, PTE_V | PTE_R | PTE_X | PTE_A)
  mv    a2, t0
  li    a3, VA_BASE
  li    a0, 0
  jalr  ra, 0(a3)
  CHECK(a0, 2, 1)
  li    a0, 0
  jalr  ra, 0(a3)
  CHECK(a0, 2, 2)
  la    a0, m_done
  ecall

m_done:
  SATP_BARE
  TEST_PASS

  /* M-mode trap handler: ECALL from S returns to M at a0; anything else fails */
  .align 4
m_handler:
  M_ECALL_RETURN_HANDLER

  /* Two code pages with the same layout: store the new PTE (a2) to l0[0] (a1), fence, then
   * load a constant that tells the pages apart and return. */
  .balign 4096
code_a:
  sd    a2, 0(a1)
  sfence.vma
  li    a0, 1
  ret
  .balign 4096
code_b:
  sd    a2, 0(a1)
  sfence.vma
  li    a0, 2
  ret

  .data
  .align 12
  SV39_TABLE_SPACE
