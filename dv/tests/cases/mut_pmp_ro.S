/*
 * mut_pmp_ro.S - a read-only PMP region checked from S-mode: PMP entry 0 is a 4 KiB NAPOT
 * region with R only, entry 1 covers everything with R, W and X. In S-mode a load from the
 * region succeeds and a store to it takes a store access fault (privileged specification,
 * physical memory protection: the W bit of the matching entry), handled in M (not
 * delegated). Compared with Spike on every retired instruction, CSR writes and trap entries
 * included; self-checking on mcause and mtval.
 * Checked:
 *   1  the trap is a store access fault (mcause 7);
 *   2  mtval is the store address;
 *   3  the trap came from the store (mepc), not from another instruction.
 */
#include "elm_test.h"
  .text
  .globl main
main:
  la    t0, pmp_handler
  csrw  mtvec, t0
  /* entry 0: NAPOT 4 KiB at ro_page, R only; entry 1: NAPOT everything, RWX */
  la    t0, ro_page
  srli  t0, t0, 2
  ori   t0, t0, 0x1ff
  csrw  pmpaddr0, t0
  li    t0, -1
  csrw  pmpaddr1, t0
  li    t0, (0x1f << 8) | 0x19
  csrw  pmpcfg0, t0
  /* MRET to S-mode */
  li    t0, 0x1800
  csrc  mstatus, t0
  li    t0, 0x0800
  csrs  mstatus, t0
  la    t0, s_code
  csrw  mepc, t0
  mret

s_code:
  la    t1, ro_page
  ld    t2, 0(t1)
  li    t3, 0x55
store_pc:
  sd    t3, 0(t1)
  /* the store must have trapped */
  li    t5, 4
  j     s_fail
s_fail:
  j     s_fail

  /* mtvec needs a 4-byte aligned base */
  .balign 4
pmp_handler:
  csrr  t4, mcause
  CHECK(t4, 7, 1)
  csrr  t4, mtval
  CHECK_REG(t4, t1, 2)
  csrr  t4, mepc
  la    t6, store_pc
  CHECK_REG(t4, t6, 3)
  TEST_PASS

  .data
  .balign 4096
ro_page:
  .dword 0x1234
  .space 4088
