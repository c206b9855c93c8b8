/*
 * vm_misaligned_fault.S - misaligned accesses that cross from a mapped Sv39 page into an
 * unmapped one, with the first half forwarded from older stores still in the store queue.
 *
 * M-mode opens PMP, sets menvcfg.ADUE, delegates load and store page faults to S, builds a
 * page table (a 1 GB identity superpage at 0x8000_0000 for code and data; under
 * VA 0x4000_0000: page 0 mapped RW to buf, page 1 invalid, page 2 mapped RW to buf2) and
 * runs the cases in S-mode:
 *   A  load across pages 0 and 1, its first half forwarded from two stores (it waits for
 *      them to drain), the second half in the unmapped page;
 *   B  the same with the first half forwarded from one store;
 *   C  the same with the first half from the cache;
 *   D  store across pages 0 and 1: no byte of it is written;
 *   E  load across pages 1 and 2: the first half faults.
 * The privileged specification (Supervisor Trap Value Register) has stval give the virtual
 * address of the portion of a misaligned access that caused the fault: the first byte of
 * page 1 (its base) when the second half faults, the access address when the first does.
 * Every fault is a load (13) or store (15) page fault; the destination keeps its value.
 * Self-checking, no Spike comparison: Spike traps on every misaligned access (cause 4 or 6)
 * where this core performs them in hardware, so the traces differ from the first case on.
 * The testbench's elm_lsu_probe prints the cover points lsu_split_two_pf2 and
 * lsu_split_fwd_pf2 (a page fault on the second pass after forwarding in the first).
 * S handler: s2 scause, s4 stval, s6 count; resumes at sepc + 4.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define VA_BASE       0x40000000
#define VA_PAGE1      0x40001000

/* Two dependent long divides that the following stores cannot commit past: they stay in the
   store queue while the younger load executes, so the load finds them there. Clobbers t3,
   t4. */
#define HOLD_STORES    \
  li    t3, -1;        \
  li    t4, 3;         \
  divu  t3, t3, t4;    \
  divu  t3, t3, t4

/* t1 = t0, available only after a multiply: the load's address comes after the stores'. */
#define LATE_BASE      \
  li    t2, 1;         \
  mul   t1, t0, t2

  .option norvc
  .text
  .globl main
main:
  li    s6, 0
  la    t0, s_handler
  csrw  stvec, t0
  la    t0, m_handler
  csrw  mtvec, t0
  /* PMP entry 0: NAPOT over everything, RWX */
  PMP_ALLOW_ALL
  /* hardware A/D update */
  MENVCFG_ADUE_SET
  /* delegate load and store page faults to S */
  li    t0, (1 << 13) | (1 << 15)
  csrw  medeleg, t0

  /* root[2]: 1 GB identity at 0x8000_0000; root[1]: pointer to l1; l1[0]: pointer to l0 */
  SV39_TABLES(pt_root, pt_l1, pt_l0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  /* l0: 0 buf RW A D, 1 invalid, 2 buf2 RW A D */
  la    a1, pt_l0
  MAKE_PTE(buf, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd    t0, 0(a1)
  sd    zero, 8(a1)
  MAKE_PTE(buf2, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd    t0, 16(a1)
  /* the last 16 bytes of buf and the first 16 of buf2: byte i = 0xc0 + i */
  la    a1, buf
  li    t1, 4080
  add   a1, a1, t1
  li    t0, 0xc7c6c5c4c3c2c1c0
  sd    t0, 0(a1)
  li    t0, 0xcfcecdcccbcac9c8
  sd    t0, 8(a1)
  la    a1, buf2
  li    t0, 0xc7c6c5c4c3c2c1c0
  sd    t0, 0(a1)
  fence rw, rw

  SATP_SV39_SET(pt_root, 7)
  MRET_TO_S(s_main)

  /* ---- S-mode ---- */
s_main:
  /* page 0 in the DTLB and its last line in the D-cache, so that the stores below translate
     and complete at once (a page walk longer than the divides would let them drain) */
  li    t0, VA_BASE + 4080
  ld    a0, 0(t0)
  ld    a0, 8(t0)
  fence rw, rw
  /* A: first half (bytes 4090..4095) from two stores, second half (4096, 4097) unmapped */
  li    t0, VA_BASE + 4088
  li    a1, 0x11223344
  li    a2, 0x55667788
  HOLD_STORES
  sw    a1, 0(t0)             /* bytes 4088..4091 */
  sw    a2, 4(t0)             /* bytes 4092..4095 */
  li    a0, 0x6666
  LATE_BASE
  ld    a0, 2(t1)
  CHECK(a0, 0x6666, 1)
  CHECK(s6, 1, 2)
  CHECK(s2, 13, 3)
  li    t0, VA_PAGE1
  CHECK_REG(s4, t0, 4)
  li    t0, VA_BASE + 4088
  lwu   a0, 0(t0)
  CHECK(a0, 0x11223344, 5)
  lwu   a0, 4(t0)
  CHECK(a0, 0x55667788, 6)

  /* B: first half (bytes 4092..4095) from one store, second half unmapped */
  li    t0, VA_BASE + 4088
  li    a1, 0x0102030405060708
  HOLD_STORES
  sd    a1, 0(t0)
  li    a0, 0x7777
  LATE_BASE
  ld    a0, 4(t1)
  CHECK(a0, 0x7777, 7)
  CHECK(s6, 2, 8)
  CHECK(s2, 13, 9)
  li    t0, VA_PAGE1
  CHECK_REG(s4, t0, 10)

  /* B2: a word load across the pages, bytes 4094, 4095 from the store of B (store queue,
     store buffer or cache, wherever it is by then) */
  li    t0, VA_BASE + 4088
  li    a0, 0x7878
  LATE_BASE
  lw    a0, 6(t1)
  CHECK(a0, 0x7878, 11)
  CHECK(s6, 3, 12)
  CHECK(s2, 13, 13)
  li    t0, VA_PAGE1
  CHECK_REG(s4, t0, 14)

  /* C: first half from the cache (the stores of B have drained by now) */
  fence w, r
  li    t0, VA_BASE + 4088
  li    a0, 0x8888
  ld    a0, 6(t0)
  CHECK(a0, 0x8888, 15)
  CHECK(s6, 4, 16)
  CHECK(s2, 13, 17)
  li    t0, VA_PAGE1
  CHECK_REG(s4, t0, 18)

  /* D: store across the pages: a store page fault, no byte written */
  li    t0, VA_BASE + 4088
  li    a1, 0x9999999999999999
  sd    a1, 4(t0)
  CHECK(s6, 5, 19)
  CHECK(s2, 15, 20)
  li    t1, VA_PAGE1
  CHECK_REG(s4, t1, 21)
  ld    a0, 0(t0)
  li    t1, 0x0102030405060708
  CHECK_REG(a0, t1, 22)

  /* E: load across pages 1 and 2: the first half faults, stval is the access address */
  li    t0, VA_BASE + 0x1ffc
  li    a0, 0xaaaa
  ld    a0, 0(t0)
  CHECK(a0, 0xaaaa, 23)
  CHECK(s6, 6, 24)
  CHECK(s2, 13, 25)
  CHECK_REG(s4, t0, 26)

  /* F: page 2 is mapped: an aligned load reads buf2 */
  li    t0, VA_BASE + 0x2000
  ld    a0, 0(t0)
  li    t1, 0xc7c6c5c4c3c2c1c0
  CHECK_REG(a0, t1, 27)

  la    a0, m_done
  ecall

m_done:
  SATP_BARE
  TEST_PASS

  /* S-mode trap handler: record and skip the faulting instruction (4 bytes) */
  .align 4
s_handler:
  csrr  s2, scause
  csrr  s4, stval
  addi  s6, s6, 1
  csrr  s3, sepc
  addi  s3, s3, 4
  csrw  sepc, s3
  sret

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
  addi  t5, t0, ELM_TRAP_FAIL_BASE
  j     elm_fail

  .data
  .align 12
  SV39_TABLE_SPACE
buf:
  .zero 4096
buf2:
  .zero 4096
