/*
 * safety_fprf_idle.S - FP register-file single-bit error first read by a read port that no
 * live uop uses: it must not be corrected without a record.
 *
 * Run with  --no-spike +safety_allow_faults +safety_expect_corrected
 * (Spike has no safety CSRs; the program checks itself.)
 * The injection is armed for physical register 0 of the FP file (injctl index 0, data bit
 * 5). The FP side reads physical register 0 for every source without a register: FMV.D.X
 * has an integer rs1 and no rs2, so while the misc port issues or holds FMV.D.X its second
 * read port reads register 0, a read that no uop uses. The program writes f0 once, so that
 * physical register 0 leaves f0's mapping and returns to the free list, then writes f1..f8
 * with FMV.D.X in a loop until the injection has been used: the write that took it is one of
 * f1..f8, and from the next cycle the idle port reads the erroneous word. FMV.X.D then reads
 * f1..f8 (each from the array) and the values must be exact; the register that holds physical
 * register 0 is read with its error by a live uop: refetch, scrub, corrected record (source
 * 7), count >= 1. A design that scrubs on the idle read corrects the error before that read,
 * with no record. A wrong-path write may take the injection (its register is then freed and
 * written again before any read): each try arms again, up to eight times.
 * Handler: any trap fails.
 */
#include "elm_test.h"
#define CSR_ERRSEL    0x7C0
#define CSR_ERRINFO   0x7C1
#define CSR_ERRSTATUS 0x7C4
#define CSR_INJSEL    0x7C6
#define CSR_INJCTL    0x7CA
#define INJ_FP_RF     7
#define SRC_FP_RF     7
#define CLEAR_ALL     (1 << 16)
#define INJ_ARM       1
#define INJ_IDX0_BIT5 (INJ_ARM | (5 << 8))
#define MAX_ROUNDS    4096

  .option norvc
  .text
/* Find the record of source a6: a5 = errinfo of it, or 0. Clobbers t0, t1, t2. */
find_record:
  li    t0, 0
  li    a5, 0
1:
  csrw  CSR_ERRSEL, t0
  csrr  t1, CSR_ERRINFO
  andi  t2, t1, 1
  beqz  t2, 2f
  srli  t2, t1, 8
  andi  t2, t2, 0xF
  bne   t2, a6, 2f
  mv    a5, t1
  ret
2:
  addi  t0, t0, 1
  li    t2, 8
  bltu  t0, t2, 1b
  ret

  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  /* Values of f1..f8 (distinct, exact doubles 1.0 to 8.0) */
  li    s1, 0x3ff0000000000000
  li    s2, 0x4000000000000000
  li    s3, 0x4008000000000000
  li    s4, 0x4010000000000000
  li    s5, 0x4014000000000000
  li    s6, 0x4018000000000000
  li    s7, 0x401c000000000000
  li    s8, 0x4020000000000000
  fmv.d.x f0, zero            /* physical register 0 leaves f0's mapping */
  li    s9, 8                 /* tries */
10:
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  csrr  t0, CSR_ERRSTATUS
  andi  t0, t0, 0xFF
  CHECK(t0, 0, 1)
  li    t0, INJ_FP_RF
  csrw  CSR_INJSEL, t0
  li    t0, INJ_IDX0_BIT5
  csrw  CSR_INJCTL, t0
  li    s10, MAX_ROUNDS
11:
  fmv.d.x f1, s1
  fmv.d.x f2, s2
  fmv.d.x f3, s3
  fmv.d.x f4, s4
  fmv.d.x f5, s5
  fmv.d.x f6, s6
  fmv.d.x f7, s7
  fmv.d.x f8, s8
  addi  s10, s10, -1
  beqz  s10, 95f              /* physical register 0 never written */
  csrr  a3, CSR_INJSEL
  srli  a3, a3, (8 + INJ_FP_RF)
  andi  a3, a3, 1
  bnez  a3, 11b
  /* Idle reads of physical register 0 for a while (the misc port holds FMV.D.X) */
  .rept 32
  nop
  .endr
  /* Every register read by a live uop, from the array */
  fmv.x.d a0, f1
  CHECK_REG(a0, s1, 11)
  fmv.x.d a0, f2
  CHECK_REG(a0, s2, 12)
  fmv.x.d a0, f3
  CHECK_REG(a0, s3, 13)
  fmv.x.d a0, f4
  CHECK_REG(a0, s4, 14)
  fmv.x.d a0, f5
  CHECK_REG(a0, s5, 15)
  fmv.x.d a0, f6
  CHECK_REG(a0, s6, 16)
  fmv.x.d a0, f7
  CHECK_REG(a0, s7, 17)
  fmv.x.d a0, f8
  CHECK_REG(a0, s8, 18)
  li    a6, SRC_FP_RF
  call  find_record
  bnez  a5, 20f
  addi  s9, s9, -1
  bnez  s9, 10b
  j     91f
20:
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, 0, 21)            /* severity corrected */
  srli  t0, a5, 32
  beqz  t0, 92f               /* count >= 1 */
  csrr  t0, CSR_INJSEL
  srli  t0, t0, 8
  CHECK(t0, 0, 22)            /* nothing armed */

  /* ---- clear records ---- */
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  csrr  t0, CSR_ERRSTATUS
  andi  t0, t0, 0xFF
  CHECK(t0, 0, 30)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

91:
  TEST_FAIL(90)               /* no record of the FP register file in eight tries */
92:
  TEST_FAIL(91)               /* record count zero */
95:
  TEST_FAIL(95)               /* the injection was never used */

  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  TEST_FAIL(94)               /* unexpected trap */
