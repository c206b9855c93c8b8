/*
 * vm_ad_progress.S - forward progress of the access at the ROB head while younger loads to
 * pages whose PTE has A clear replay.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * M-mode opens PMP, sets menvcfg.ADUE (hardware A/D update, Spike with Svadu) and builds
 * Sv39 tables (ASID 1): the program's 2 MB page at its physical address (global, RWX, A and
 * D set), the device region's 2 MB page at its physical address (RW, A and D set), and 31
 * 4 KB data pages at VA 0x4000_0000: pages 0 to 29 RW with A and D clear, page 30 RW with A
 * and D set. A data access whose page needs A set replays until it is at the ROB head (MMU
 * chapter), so the loads of later rounds, issued ahead, replay while the head load waits for
 * its turn; nothing keeps the head access out for good (D-cache chapter, bank arbitration).
 * Part 1, twelve straight-line rounds, round n on page n:
 *   ld t1, o1(a0); lbu t2, o2(a0); sd t1, 0(tp); sd t2, 0(tp)
 * with o1 (a doubleword) and o2 (a byte) drawn at random once (fixed in the source).
 * Part 2, six rounds: a load of a device register (performed at the ROB head, a bus round
 * trip), amoadd.d to page 30, then one load on each of three fresh pages with A clear.
 * Spike compares every retired instruction (loaded values included). The ECALL from S ends
 * the S part; M-mode then checks that pages 0 to 29 have A set and D clear and page 30 its
 * amoadd.d sum, and passes. The suite line's watchdog ends a run that stops.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define PTE_G     0x20
#define VA_BASE   0x40000000
#define DEV_REG   0x60000100
#define DEV_VAL   0x0123456789abcdef
#define AMO_PAGE  30
#define PAGES     31
#define AMO_ADD   5
#define AMO_SUM   (6 * AMO_ADD)

  .option norvc

/* Part 1 round n: a0 = the middle of page n (the offsets reach the whole page) */
  .macro ROUND_A n, o1, o2
  li    a0, VA_BASE + \n * 4096 + 2048
  ld    t1, \o1 - 2048(a0)
  lbu   t2, \o2 - 2048(a0)
  sd    t1, 0(tp)
  sd    t2, 0(tp)
  .endm

/* Part 2 round on pages p, p + 1, p + 2 */
  .macro ROUND_B p, o1, o2, o3
  li    a1, VA_BASE + \p * 4096 + 2048
  li    a2, VA_BASE + (\p + 1) * 4096 + 2048
  li    a3, VA_BASE + (\p + 2) * 4096 + 2048
  ld    t0, 0(s1)
  amoadd.d t3, s3, (s2)
  ld    t1, \o1 - 2048(a1)
  ld    t2, \o2 - 2048(a2)
  lbu   t5, \o3 - 2048(a3)
  .endm

  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  PMP_ALLOW_ALL
  MENVCFG_ADUE_SET
  csrw  medeleg, zero
  /* device register value */
  li    t0, DEV_REG
  li    t1, DEV_VAL
  sd    t1, 0(t0)
  /* root[2] -> l1c, l1c[0]: 2 MB global RWX A D at 0x8000_0000 */
  la    a1, pt_root
  MAKE_PTE(pt_l1c, PTE_V)
  sd    t0, 16(a1)
  la    a2, pt_l1c
  li    t0, (0x80000 << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_G | PTE_A | PTE_D
  sd    t0, 0(a2)
  /* root[1] -> l1, l1[0] -> l0 (VA 0x4000_0000), l1[256]: 2 MB RW A D at 0x6000_0000 */
  MAKE_PTE(pt_l1, PTE_V)
  sd    t0, 8(a1)
  la    a2, pt_l1
  MAKE_PTE(pt_l0, PTE_V)
  sd    t0, 0(a2)
  li    t0, (0x60000 << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  li    t1, 256 * 8
  add   t1, t1, a2
  sd    t0, 0(t1)
  /* l0[i]: data page i, RW, A and D clear; l0[AMO_PAGE] with A and D set */
  la    a2, pt_l0
  MAKE_PTE(data_pages, PTE_V | PTE_R | PTE_W)
  li    t1, 0
  li    t2, AMO_PAGE
  li    t3, 1 << 10
1:
  sd    t0, 0(a2)
  add   t0, t0, t3
  addi  a2, a2, 8
  addi  t1, t1, 1
  bltu  t1, t2, 1b
  ori   t0, t0, PTE_A | PTE_D
  sd    t0, 0(a2)
  SATP_SV39_SET(pt_root, 1)
  MRET_TO_S(s_main)

/* M-mode: the ECALL from S (a0 = 0) goes to the PTE checks; any other trap fails. */
  .balign 4
m_handler:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, 1f
  beqz  a0, m_check
  mv    t5, a0
  j     elm_fail
1:
  addi  t5, t0, 1000
  j     elm_fail

/* Pages 0 to 29: A set, D clear (checks 10); page 30: the amoadd.d sum (check 11) */
m_check:
  la    a2, pt_l0
  li    t1, 0
  li    t2, AMO_PAGE
1:
  ld    t0, 0(a2)
  andi  t0, t0, PTE_A | PTE_D
  CHECK(t0, PTE_A, 10)
  addi  a2, a2, 8
  addi  t1, t1, 1
  bltu  t1, t2, 1b
  la    a2, data_pages + AMO_PAGE * 4096
  ld    t0, 0(a2)
  CHECK(t0, AMO_SUM, 11)
  j     elm_pass

/* ---- S-mode ---- */
s_main:
  la    tp, sink
  ROUND_A 0, 880, 3801
  ROUND_A 1, 648, 111
  ROUND_A 2, 2640, 3326
  ROUND_A 3, 1496, 3266
  ROUND_A 4, 1472, 2848
  ROUND_A 5, 1464, 2266
  ROUND_A 6, 2360, 627
  ROUND_A 7, 2792, 2475
  ROUND_A 8, 544, 2086
  ROUND_A 9, 2088, 3483
  ROUND_A 10, 1864, 1282
  ROUND_A 11, 2760, 2835
  li    s1, DEV_REG
  li    s2, VA_BASE + AMO_PAGE * 4096
  li    s3, AMO_ADD
  ROUND_B 12, 1792, 3256, 3717
  ROUND_B 15, 3120, 1336, 3835
  ROUND_B 18, 3056, 2576, 1018
  ROUND_B 21, 1568, 504, 2664
  ROUND_B 24, 3896, 2112, 804
  ROUND_B 27, 2240, 3392, 3160
  li    a0, 0
  ecall
2:
  j     2b

  .section .data.pt, "aw", @progbits
  .balign 4096
pt_root:
  .zero 4096
pt_l1c:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
/* Data pages: doubleword k of the area holds (k << 32) | (k * 0x9e37 + 0x5a5a5a5a) */
  .balign 4096
data_pages:
  .set k, 0
  .rept AMO_PAGE * 512
  .quad (k << 32) | (k * 0x9e37 + 0x5a5a5a5a)
  .set k, k + 1
  .endr
  .zero 4096
sink:
  .zero 64
