/*
 * pf_sfence_cross.S - a prefetch stream that reaches the end of a page continues into the
 * next virtual page only through a current translation: never into a page whose mapping
 * SFENCE.VMA has just removed.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 * ELM_LDFLAGS: -Wl,--section-start=.pfpages=0x80200000
 *
 * M-mode builds an Sv39 table: a 1 GB identity superpage at 0x8000_0000 (program, stack and
 * an eviction buffer) and, by level-0 PTEs, VA 0x4000_0000 (page A) -> pf_a (PA 0x8020_0000)
 * and VA 0x4000_1000 (page B) -> pf_b (PA 0x8020_2000: the physical pages are not adjacent),
 * both R W A D. S-mode:
 *   pass 1 reads A and B (B's translation enters the DTLB), then evicts the D-cache;
 *   pass 2 reads A and B: the stream over A reaches A's end, its next-page lookup hits B's
 *     entry and the stream runs on into pf_b (cover pf_cross_queued); eviction again;
 *   pass 3 reads A up to line SPLIT_LINE: the stream links to B again and prefetches B's
 *     first lines; then B's PTE is cleared, SFENCE.VMA on B's address, a store to pf_marker,
 *     an eviction that starts no stream, and the rest of A: the stream of A goes on, must
 *     have lost its link and finds no translation for B (cover pf_xlat_drop_after_marker).
 * The testbench (+pf_forbid_page=80202000 +pf_forbid_marker=<pf_marker>) fails the test if a
 * line of pf_b is read from the bus after the marker store. Spike compares every retired
 * instruction; the sums are checked by the program too.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_A          0x40000000
#define VA_B          0x40001000
#define PAGE_WORDS    512
#define EVICT_BYTES   (40 * 1024)
#define SPLIT_LINE    56

  .option norvc
  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  /* PMP entry 0: NAPOT over everything, RWX (S-mode needs a region) */
  PMP_ALLOW_ALL
  MENVCFG_ADUE_SET

  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1] -> l1 -> l0 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  la    a1, pt_l0
  MAKE_PTE(pf_a, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd    t0, 0(a1)
  MAKE_PTE(pf_b, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd    t0, 8(a1)

  SATP_SV39_SET(pt_root, 3)
  MRET_TO_S(s_main)

  /* ---- S-mode ---- */
s_main:
  /* pass 1: A and B */
  li    a0, VA_A
  li    a1, VA_B + PAGE_WORDS * 8
  call  stream
  mv    s6, a0
  call  evict
  /* pass 2: A and B, the stream crosses from A into B by prefetching */
  li    a0, VA_A
  li    a1, VA_B + PAGE_WORDS * 8
  call  stream
  CHECK_REG(a0, s6, 1)
  CHECK(a0, (2 * PAGE_WORDS) * (2 * PAGE_WORDS - 1) / 2, 2)
  call  evict
  /* pass 3: A up to line SPLIT_LINE: the stream reaches A's end and links to B */
  li    a0, VA_A
  li    a1, VA_A + SPLIT_LINE * 64
  call  stream
  mv    s7, a0
  /* remove B's mapping */
  la    a1, pt_l0
  sd    zero, 8(a1)
  li    t0, VA_B
  sfence.vma t0, zero
  la    t0, pf_marker
  li    t1, 1
  sd    t1, 0(t0)
  call  evict
  /* the rest of A: the same stream goes on (the eviction creates none), its link is gone
   * and B's translation too */
  li    a0, VA_A + SPLIT_LINE * 64
  li    a1, VA_A + PAGE_WORDS * 8
  call  stream
  add   a0, a0, s7
  CHECK(a0, PAGE_WORDS * (PAGE_WORDS - 1) / 2, 3)
  la    a0, m_done
  ecall

m_done:
  SATP_BARE
  TEST_PASS

  /* a0 = sum of the dwords in [a0, a1), 8 loads per 64-byte line into 4 accumulators; the
   * 8 loads are consecutive, so that their PCs index 8 different prefetcher table entries */
stream:
  li    t0, 0
  li    t1, 0
  li    t2, 0
  li    t3, 0
1:
  ld    t4, 0(a0)
  ld    t5, 8(a0)
  ld    t6, 16(a0)
  ld    a2, 24(a0)
  ld    a3, 32(a0)
  ld    a4, 40(a0)
  ld    a5, 48(a0)
  ld    a6, 56(a0)
  add   t0, t0, t4
  add   t1, t1, t5
  add   t2, t2, t6
  add   t3, t3, a2
  add   t0, t0, a3
  add   t1, t1, a4
  add   t2, t2, a5
  add   t3, t3, a6
  addi  a0, a0, 64
  bltu  a0, a1, 1b
  add   t0, t0, t1
  add   t2, t2, t3
  add   a0, t0, t2
  ret

  /* reads EVICT_BYTES (more than the D-cache) one dword per line, in two passes of a
   * 128-byte stride (a stride longer than a line starts no run-ahead stream, so the stream
   * of page A stays): every set refills */
evict:
  la    a3, evict_buf
  li    a4, EVICT_BYTES
  add   a4, a4, a3
  mv    a6, a3
2:
  ld    a5, 0(a3)
  addi  a3, a3, 128
  bltu  a3, a4, 2b
  addi  a3, a6, 64
4:
  ld    a5, 0(a3)
  addi  a3, a3, 128
  bltu  a3, a4, 4b
  ret

  /* M-mode trap handler: ECALL from S returns to M at a0; anything else fails */
  .align 4
m_handler:
  M_ECALL_RETURN_HANDLER

  .section .pfpages, "aw", @progbits
  .balign 4096
pf_a:
  .set  idx, 0
  .rept PAGE_WORDS
  .dword idx
  .set  idx, idx + 1
  .endr
  /* a page between A's and B's frames: the physical pages of A and B are not adjacent */
  .zero 4096
pf_b:
  .rept PAGE_WORDS
  .dword idx
  .set  idx, idx + 1
  .endr
pf_marker:
  .dword 0

  .data
  .align 12
  SV39_TABLE_SPACE
evict_buf:
  .zero EVICT_BYTES
