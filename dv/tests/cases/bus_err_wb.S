/*
 * bus_err_wb.S - write-back bus errors raise the bus-error interrupt (mip/mie bit 16).
 *
 * Run with --no-spike and
 *   +axi_wr_slverr_lo=88000000 +axi_wr_slverr_hi=88001000
 *   +axi_wr_decerr_lo=88001000 +axi_wr_decerr_hi=88002000 +safety_allow_faults
 * The two pages answer reads normally (the store's line refill succeeds) and writes with
 * SLVERR / DECERR. A dirty line of these pages is written back when later loads to the same
 * D-cache set (4 KB stride, 32 lines: more than the ways of either configuration) evict it;
 * the error sets mip bit 16, and with mie bit 16 and mstatus.MIE set the interrupt is taken
 * (mcause = 2^63 + 16, mtval = 0). Spike has no bus-error model and no bit 16, so the run is
 * not compared with it; the program checks itself.
 * Phases:
 *   0. mie bit 16 is writable; clean lines of the error pages evicted: no interrupt.
 *   1. dirty line in the SLVERR page evicted: one interrupt; the handler sees mip bit 16,
 *      clears it by writing 0 and reads it back as 0.
 *   2. the same with the DECERR page.
 *   3. mie bit 16 clear: the error sets mip bit 16 (polled) without a trap; with
 *      mstatus.MIE clear, setting mie bit 16 still takes no trap; setting mstatus.MIE then
 *      takes it at once (mepc = the instruction after that CSR write).
 * Handler: s7 count, s8 mcause, s9 mepc, s10 mip at entry, s11 mtval, a7 mip after clear.
 */
#include "elm_test.h"
#define WR_SLV_PAGE   0x88000000
#define WR_DEC_PAGE   0x88001000
#define EVICT_BASE    0x88100000
#define EVICT_LINES   32
#define MIP_BUSERR    0x10000
#define MSTATUS_MIE   0x8
#define CAUSE_BUSERR  0x8000000000000010
#define WAIT_LOOPS    20000
  .option rvc
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s7, 0
  li    s3, MIP_BUSERR

  /* ---- 0. mie bit 16 writable; clean evictions raise nothing ---- */
  csrs  mie, s3
  csrr  t0, mie
  and   t0, t0, s3
  CHECK_REG(t0, s3, 1)
  csrsi mstatus, MSTATUS_MIE
  li    t0, WR_SLV_PAGE + 0x140
  ld    t1, 0(t0)             /* clean line of the SLVERR page */
  li    a0, 0x140
  call  evict_set
  li    t0, WR_DEC_PAGE + 0x180
  ld    t1, 0(t0)
  li    a0, 0x180
  call  evict_set
  li    t0, 2000
1:
  addi  t0, t0, -1
  bnez  t0, 1b
  CHECK(s7, 0, 2)
  csrr  t0, mip
  and   t0, t0, s3
  CHECK(t0, 0, 3)

  /* ---- 1. dirty line, SLVERR write-back ---- */
  li    t0, WR_SLV_PAGE + 0x40
  li    t1, 0x1111
  sd    t1, 8(t0)
  fence
  li    a0, 0x40
  call  evict_set
  li    a0, 1
  call  wait_count
  CHECK(s8, CAUSE_BUSERR, 10)
  and   t0, s10, s3
  CHECK_REG(t0, s3, 11)
  and   t0, a7, s3
  CHECK(t0, 0, 12)
  CHECK(s11, 0, 13)
  csrr  t0, mip
  and   t0, t0, s3
  CHECK(t0, 0, 14)

  /* ---- 2. dirty line, DECERR write-back ---- */
  li    t0, WR_DEC_PAGE + 0x80
  li    t1, 0x2222
  sw    t1, 4(t0)
  fence
  li    a0, 0x80
  call  evict_set
  li    a0, 2
  call  wait_count
  CHECK(s8, CAUSE_BUSERR, 20)
  and   t0, s10, s3
  CHECK_REG(t0, s3, 21)
  and   t0, a7, s3
  CHECK(t0, 0, 22)

  /* ---- 3. masked: pending without a trap, taken when enabled ---- */
  csrc  mie, s3
  li    t0, WR_SLV_PAGE + 0xc0
  li    t1, 0x3333
  sd    t1, 0(t0)
  fence
  li    a0, 0xc0
  call  evict_set
  li    t0, WAIT_LOOPS
1:
  csrr  t1, mip
  and   t1, t1, s3
  bnez  t1, 2f
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_FAIL(30)               /* mip bit 16 never set */
2:
  CHECK(s7, 2, 31)
  csrci mstatus, MSTATUS_MIE
  csrs  mie, s3
  nop
  nop
  CHECK(s7, 2, 32)
  csrsi mstatus, MSTATUS_MIE
enabled:
  nop
  CHECK(s7, 3, 33)
  CHECK(s8, CAUSE_BUSERR, 34)
  la    t0, enabled
  CHECK_REG(s9, t0, 35)
  csrr  t0, mip
  and   t0, t0, s3
  CHECK(t0, 0, 36)

  csrci mstatus, MSTATUS_MIE
  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

/* Load EVICT_LINES lines at EVICT_BASE + a0 + k * 4 KB (the set of offset a0), twice. */
evict_set:
  li    t3, 2
1:
  li    t0, EVICT_BASE
  add   t0, t0, a0
  li    t1, EVICT_LINES
2:
  ld    t2, 0(t0)
  li    t4, 0x1000
  add   t0, t0, t4
  addi  t1, t1, -1
  bnez  t1, 2b
  addi  t3, t3, -1
  bnez  t3, 1b
  ret

/* Wait until the trap count s7 reaches a0; fail with 90 + a0 after WAIT_LOOPS loops. */
wait_count:
  li    t0, WAIT_LOOPS
1:
  beq   s7, a0, 2f
  addi  t0, t0, -1
  bnez  t0, 1b
  addi  t5, a0, 90
  j     elm_fail
2:
  ret

/* Handler: record, clear mip bit 16 by writing 0, read it back. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  addi  s7, s7, 1
  csrr  s8, mcause
  csrr  s9, mepc
  csrr  s10, mip
  csrr  s11, mtval
  csrc  mip, s3
  csrr  a7, mip
  mret
