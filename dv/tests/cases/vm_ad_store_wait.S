/*
 * vm_ad_store_wait.S - forward progress of a load at the ROB head that is still in the memory
 * issue queue while younger stores to pages whose PTE has D clear wait for the head.
 * ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu
 *
 * Tables as in vm_ad_progress (2 MB global code page, 2 MB device page, 4 KB data pages at VA
 * 0x4000_0000), here pages 0 to 15 RW with A set and D clear, page 16 RW with A and D set.
 * Eight rounds in S-mode: a load of a device register (performed at the ROB head, a bus round
 * trip), a load from page 16 whose address depends on it (it waits in the memory issue queue
 * until the device load has written back), then sixteen stores of the dependent value, one
 * to each of pages 0 to 15, with addresses ready at once. A store whose page needs D set
 * replays until it is at the ROB head (MMU chapter), so the stores replay while the
 * dependent load waits to issue; the load at the head must still get an address-pipe slot.
 * Spike compares every retired instruction; M-mode then checks that pages 0 to 15 have D set
 * and passes. The suite line's watchdog ends a run that stops.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define PTE_G     0x20
#define VA_BASE   0x40000000
#define DEV_REG   0x60000100
#define PAGES     16
#define PTR_PAGE  16

  .option norvc

/* Store t2 to page p at doubleword r */
  .macro ST_PAGE p, r
  li    a4, VA_BASE + \p * 4096
  sd    t2, 8 * \r(a4)
  .endm

/* Round r: device load, dependent load from page PTR_PAGE, a store to each D-clear page */
  .macro ROUND r
  ld    t0, 0(s1)
  add   t1, s2, t0
  ld    t2, 8 * \r(t1)
  ST_PAGE 0, \r
  ST_PAGE 1, \r
  ST_PAGE 2, \r
  ST_PAGE 3, \r
  ST_PAGE 4, \r
  ST_PAGE 5, \r
  ST_PAGE 6, \r
  ST_PAGE 7, \r
  ST_PAGE 8, \r
  ST_PAGE 9, \r
  ST_PAGE 10, \r
  ST_PAGE 11, \r
  ST_PAGE 12, \r
  ST_PAGE 13, \r
  ST_PAGE 14, \r
  ST_PAGE 15, \r
  .endm

  .text
  .globl main
main:
  la    t0, m_handler
  csrw  mtvec, t0
  PMP_ALLOW_ALL
  MENVCFG_ADUE_SET
  csrw  medeleg, zero
  /* device register: 0 (the dependent load's offset) */
  li    t0, DEV_REG
  sd    zero, 0(t0)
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
  /* l0[i]: data page i, RW A, D clear; l0[PTR_PAGE] with D set */
  la    a2, pt_l0
  MAKE_PTE(data_pages, PTE_V | PTE_R | PTE_W | PTE_A)
  li    t1, 0
  li    t2, PAGES
  li    t3, 1 << 10
1:
  sd    t0, 0(a2)
  add   t0, t0, t3
  addi  a2, a2, 8
  addi  t1, t1, 1
  bltu  t1, t2, 1b
  ori   t0, t0, PTE_D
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

/* Pages 0 to 15: A and D set (check 10) */
m_check:
  la    a2, pt_l0
  li    t1, 0
  li    t2, PAGES
1:
  ld    t0, 0(a2)
  andi  t0, t0, PTE_A | PTE_D
  CHECK(t0, PTE_A | PTE_D, 10)
  addi  a2, a2, 8
  addi  t1, t1, 1
  bltu  t1, t2, 1b
  j     elm_pass

/* ---- S-mode ---- */
s_main:
  li    s1, DEV_REG
  li    s2, VA_BASE + PTR_PAGE * 4096
  ROUND 0
  ROUND 1
  ROUND 2
  ROUND 3
  ROUND 4
  ROUND 5
  ROUND 6
  ROUND 7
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
/* Data pages: doubleword k of page 16 holds k + 0x100 */
  .balign 4096
data_pages:
  .zero PAGES * 4096
  .set k, 0
  .rept 512
  .quad k + 0x100
  .set k, k + 1
  .endr
