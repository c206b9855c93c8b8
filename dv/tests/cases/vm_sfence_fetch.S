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
#define MSTATUS_MPP   0x1800
#define MSTATUS_MPP_S 0x800
#define PTE_V 0x1
#define PTE_R 0x2
#define PTE_W 0x4
#define PTE_X 0x8
#define PTE_A 0x40
#define PTE_D 0x80
#define VA_BASE       0x40000000
#define SATP_SV39     (8 << 60)

/* t0 = PTE of the physical page at label with flags */
#define MAKE_PTE(label, flags) \
  la    t0, label;             \
  srli  t0, t0, 12;            \
  slli  t0, t0, 10;            \
  ori   t0, t0, flags

  .option norvc
  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  /* PMP entry 0: NAPOT over everything, RWX (S-mode needs a region) */
  li    t0, -1
  csrw  pmpaddr0, t0
  li    t0, 0x1f
  csrw  pmpcfg0, t0
  /* hardware A/D update */
  li    t0, 1 << 61
  csrs  menvcfg, t0

  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1] -> l1 -> l0 */
  la    a1, pt_root
  li    t0, (0x80000 << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd    t0, 16(a1)
  MAKE_PTE(pt_l1, PTE_V)
  sd    t0, 8(a1)
  la    a1, pt_l1
  MAKE_PTE(pt_l0, PTE_V)
  sd    t0, 0(a1)
  la    a1, pt_l0
  MAKE_PTE(code_a, PTE_V | PTE_R | PTE_X | PTE_A)
  sd    t0, 0(a1)

  la    t0, pt_root
  srli  t0, t0, 12
  li    t1, SATP_SV39 | (5 << 44)
  or    t0, t0, t1
  csrw  satp, t0
  sfence.vma
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  la    t0, s_main
  csrw  mepc, t0
  mret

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
  csrw  satp, zero
  sfence.vma
  TEST_PASS

  /* M-mode trap handler: ECALL from S returns to M at a0; anything else fails */
  .align 4
m_handler:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, 3f
  li    t0, MSTATUS_MPP
  csrs  mstatus, t0
  csrw  mepc, a0
  mret
3:
  li    t5, 100
  j     elm_fail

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
pt_root:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
