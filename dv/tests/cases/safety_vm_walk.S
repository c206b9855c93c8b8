/*
 * safety_vm_walk.S - many Sv39 walks and L2 TLB hits, for injections into the L2 TLB and
 * the walk cache (armed by the testbench, so the Spike comparison stays on).
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * M-mode opens PMP over everything, writes the tables and enters S-mode at a virtual address
 * equal to its physical address (a 1 GB identity superpage at 0x8000_0000). Under VA
 * 0x4000_0000 a level-1 and a level-0 table map 64 4 KB pages, all onto one data frame (A
 * and D set). S-mode, 24 times: SFENCE.VMA (every TLB and the walk cache are empty), pass A
 * stores a value into each of the 64 pages (one walk each, every walk after the first
 * reads the walk cache), pass B loads them back (the micro-TLB holds fewer pages than 64:
 * the L2 TLB answers) and checks each value. An injected entry is found by the walk cache
 * lookup of the next walk or by the L2 TLB lookup of pass B: it is invalidated and walked
 * again, so the trace is Spike's and a corrected record is taken.
 * Any trap fails (nothing is delegated; an ECALL from S returns to M-mode at a0).
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_BASE       0x40000000
#define NPAGES        64
#define NITER         24

  .option norvc
  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  /* PMP entry 0: NAPOT over everything, RWX (S-mode needs a region) */
  PMP_ALLOW_ALL
  csrw  medeleg, zero
  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1]: pointer to l1 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  /* l0[0..63]: the data frame, RW A D */
  la    a1, pt_l0
  MAKE_PTE(page_data, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  li    t1, NPAGES
1:
  sd    t0, 0(a1)
  addi  a1, a1, 8
  addi  t1, t1, -1
  bnez  t1, 1b
  /* satp: Sv39, ASID 3, root */
  SATP_SV39_SET(pt_root, 3)
  MRET_TO_S(s_main)

  /* ---- S-mode: s0 iteration, s1 page, s2 address, s3 value ---- */
s_main:
  li    s0, NITER
10:
  sfence.vma
  /* pass A: page i, doubleword i of the frame = (iteration << 16) | i */
  li    s1, 0
  li    s2, VA_BASE
11:
  slli  s3, s0, 16
  or    s3, s3, s1
  slli  t0, s1, 3
  add   t0, t0, s2
  sd    s3, 0(t0)
  addi  s1, s1, 1
  li    t1, 1 << 12
  add   s2, s2, t1
  li    t1, NPAGES
  bltu  s1, t1, 11b
  /* pass B: load each value back through its page */
  li    s1, 0
  li    s2, VA_BASE
12:
  slli  s3, s0, 16
  or    s3, s3, s1
  slli  t0, s1, 3
  add   t0, t0, s2
  ld    t2, 0(t0)
  CHECK_REG(t2, s3, 1)
  addi  s1, s1, 1
  li    t1, 1 << 12
  add   s2, s2, t1
  li    t1, NPAGES
  bltu  s1, t1, 12b
  addi  s0, s0, -1
  bnez  s0, 10b
  la    a0, m_done
  ecall

  /* ---- back in M-mode ---- */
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
page_data:
  .zero 4096
