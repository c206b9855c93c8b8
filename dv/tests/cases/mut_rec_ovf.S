/*
 * mut_rec_ovf.S - more distinct error events than the safety unit has records: the
 * table-overflow bit of errstatus is set and stays set until software clears it.
 *
 * Run with  --no-spike +axi_slverr_lo=90000000 +axi_slverr_hi=90001000
 *           +safety_allow_faults +safety_expect_uncorrected
 * (Spike has no safety CSRs; the program checks itself.) 0x9000_0000 is cacheable main memory
 * whose refills end with SLVERR: each load of a new line there is an uncorrected bus-error
 * event (source 8, its own address) and a precise load access fault, which the handler skips.
 * Twelve loads of twelve lines give twelve events of distinct addresses for the eight
 * records (safety chapter: the merge rule), so the table overflows.
 * Checks: twelve access faults (check 1); errstatus.TABLE_OVF set right after the loads
 * (check 2) and still set after 200 more cycles of other work (check 3); clear-all clears it
 * (check 4).
 * Handler: s2 counts load access faults and skips the load (mepc + 4).
 */
#include "elm_test.h"
#define CSR_ERRSTATUS 0x7C4
#define MAIN_PAGE     0x90000000
#define TABLE_OVF     (1 << 8)
#define CLEAR_ALL     (1 << 16)
#define LINES         12
#define CAUSE_LACC    5

  .option norvc
  .text
  .globl main
main:
  la    t0, handler
  csrw  mtvec, t0
  li    s2, 0
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  li    a1, MAIN_PAGE
  li    s1, LINES
1:
  ld    t1, 0(a1)
  addi  a1, a1, 64
  addi  s1, s1, -1
  bnez  s1, 1b
  CHECK(s2, LINES, 1)
  csrr  t0, CSR_ERRSTATUS
  andi  t0, t0, TABLE_OVF
  beqz  t0, fail_2
  /* other work, no error events */
  li    t1, 200
2:
  addi  t1, t1, -1
  bnez  t1, 2b
  csrr  t0, CSR_ERRSTATUS
  andi  t0, t0, TABLE_OVF
  beqz  t0, fail_3
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  csrr  t0, CSR_ERRSTATUS
  andi  t0, t0, TABLE_OVF
  bnez  t0, fail_4
  TEST_PASS

fail_2:
  TEST_FAIL(2)
fail_3:
  TEST_FAIL(3)
fail_4:
  TEST_FAIL(4)

  .balign 4
handler:
  csrr  t5, mcause
  li    t6, CAUSE_LACC
  bne   t5, t6, fail_5
  addi  s2, s2, 1
  csrr  t5, mepc
  addi  t5, t5, 4
  csrw  mepc, t5
  mret
fail_5:
  TEST_FAIL(5)
