/*
 * safety_ptw_timeout.S - bus response timers: a lost page-table read of the walker.
 *
 * Run with  --no-spike +safety_allow_faults +axi_drop_addr=80200000 +axi_drop_hi=80200040
 *           +axi_drop_reads +axi_drop_once
 * The level-0 page table (.droppt at 0x8020_0000, written by the linker, never stored to)
 * holds the leaf PTE of VA 0x4000_0000 in its first line, whose first read the memory model
 * drops. M-mode opens PMP, builds the root (1 GB identity superpage at 0x8000_0000 for the
 * code, a pointer to the level-1 table) and the level-1 table (a pointer to .droppt), sets
 * the timers to 8 ticks of 16 cycles (bustimeout = 15 << 16 | 8: a transaction ends 112 to
 * 128 cycles after its grant) and enters S-mode. Nothing is delegated.
 * Cases:
 *   1. load from VA 0x4000_0000: the walker's read of the PTE line is lost; the walk ends
 *      in an access fault: load access fault (cause 5, mtval = the VA) between 112 and
 *      128 + TrapMargin cycles after the load's first execution (the L2 TLB lookup and the
 *      two table reads before the lost one are in the margin).
 *   2. the load again: the walk reads the line (the model drops it once) and the load
 *      returns the page's value.
 *   3. M-mode: a timeout record (source 10) holds the address of the PTE line.
 * The lost load takes its address from the mcycle read before it, so that it is not issued
 * speculatively before the CSR read's refetch.
 * Handler: exceptions: s7 count, s8 mcause, s9 mepc, s10 mtval, s11 mcycle, resume at s6
 * in the mode of the trap; an ECALL from S returns to M-mode at a0.
 * ELM_LDFLAGS: -Wl,--section-start=.droppt=0x80200000 -Wl,--section-start=.vmdata=0x80204000
 */
#include "elm_test.h"
#include "elm_seq.h"
#define CSR_ERRADDR    0x7C2
#define CSR_BUSTIMEOUT 0x7C7
#define SRC_TIMEOUT    10
#define CAUSE_LACC     5
#define CAUSE_ECALL_S  9
#define TIMEOUT_MIN    112
#define TRAP_MARGIN    320
#define TIMEOUT_MAX    (128 + TRAP_MARGIN)
#define VA_BASE        0x40000000
#define PT_L0          0x80200000
#define VM_DATA        0x80204000

  .option norvc
  .text
/* a5 = errinfo of the timeout record whose address is in the line of a0, or 0.
 * Clobbers t0-t3. */
find_to_record:
  li    t0, 0
  li    a5, 0
1:
  csrw  CSR_ERRSEL, t0
  csrr  t1, CSR_ERRINFO
  andi  t2, t1, 1
  beqz  t2, 2f
  srli  t2, t1, 8
  andi  t2, t2, 0xF
  li    t3, SRC_TIMEOUT
  bne   t2, t3, 2f
  csrr  t2, CSR_ERRADDR
  xor   t2, t2, a0
  srli  t2, t2, 6
  bnez  t2, 2f
  mv    a5, t1
  ret
2:
  addi  t0, t0, 1
  li    t2, 8
  bltu  t0, t2, 1b
  ret

  .globl main
main:
  li    s7, 0
  li    t0, (1 << 16)
  csrw  CSR_ERRSTATUS, t0       /* clear all records */
  li    t0, ((15 << 16) | 8)
  csrw  CSR_BUSTIMEOUT, t0
  csrr  t1, CSR_BUSTIMEOUT
  CHECK_REG(t0, t1, 1)
  /* PMP entry 0: NAPOT over everything, RWX (S-mode needs a region) */
  PMP_ALLOW_ALL
  csrw  medeleg, zero
  li    t0, 1
  csrw  mcounteren, t0          /* S-mode reads cycle */
  /* root[2]: 1 GB identity at 0x8000_0000, RWX A D; root[1]: pointer to l1 */
  la    a1, pt_root
  li    t0, (0x80000 << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd    t0, 16(a1)
  MAKE_PTE(pt_l1, PTE_V)
  sd    t0, 8(a1)
  /* l1[0]: pointer to the level-0 table in the dropped line */
  la    a1, pt_l1
  li    t0, ((PT_L0 >> 12) << 10) | PTE_V
  sd    t0, 0(a1)
  /* satp: Sv39, ASID 1, root */
  SATP_SV39_SET(pt_root, 1)
  MRET_TO_S(s_main)

  /* ---- S-mode ---- */
s_main:
  /* 1. the walk's PTE read is lost: load access fault */
  la    s6, 1f
  li    s2, VA_BASE
  csrr  s1, cycle
  and   t0, s1, zero            /* the address waits for the counter read: no early issue */
  add   t0, t0, s2
  ld    a0, 0(t0)
  li    t5, 10
  j     s_fail                  /* no fault */
1:
  li    t5, 11
  li    t0, 1
  bne   s7, t0, s_fail
  li    t5, 12
  li    t0, CAUSE_LACC
  bne   s8, t0, s_fail
  li    t5, 13
  bne   s10, s2, s_fail
  sub   t0, s11, s1
  li    t5, 14
  li    t1, TIMEOUT_MIN
  bltu  t0, t1, s_fail
  li    t5, 15
  li    t1, TIMEOUT_MAX
  bgeu  t0, t1, s_fail
  /* 2. the load again: the walk completes */
  la    s6, s_trap
  ld    a0, 0(s2)
  li    t0, 0x1122334455667788
  li    t5, 20
  bne   a0, t0, s_fail
  la    a0, m_done
  ecall
s_trap:
  li    t5, 21                  /* unexpected trap */
s_fail:
  la    a0, m_fail
  ecall

  /* ---- back in M-mode ---- */
m_done:
  SATP_BARE
  /* 3. the timeout record of the PTE line */
  li    a0, PT_L0
  call  find_to_record
  beqz  a5, 93f
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, 1, 31)              /* severity uncorrected */
  TEST_PASS
m_fail:
  csrw  satp, zero
  j     elm_fail                /* t5 holds the failing check */
93:
  TEST_FAIL(30)                 /* no timeout record of the PTE line */

  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  t4, mcause
  li    t3, CAUSE_ECALL_S
  beq   t4, t3, 2f
  addi  s7, s7, 1
  mv    s8, t4
  csrr  s9, mepc
  csrr  s10, mtval
  csrr  s11, mcycle
  csrw  mepc, s6
  mret
2:
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3
  csrw  mepc, a0
  mret

  .data
  .align 12
pt_root:
  .zero 4096
pt_l1:
  .zero 4096

  .section .droppt, "aw", @progbits
  /* l0[0]: the data page, RW A D */
  .dword ((VM_DATA >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  .zero 4088

  .section .vmdata, "aw", @progbits
  .dword 0x1122334455667788
