/*
 * safety_fprf.S - FP register-file ECC and the FP side's integer operand: injection,
 * correction, records, cause 19.
 *
 * Run with  --no-spike +safety_allow_faults +safety_expect_corrected
 *           +safety_expect_uncorrected
 * (Spike has no safety CSRs; the program checks itself, the testbench checks the fault
 * outputs and measures the uncorrected output latency.)
 * The injection CSRs arm a one-shot flip of the next write of the selected register file
 * (any index). 64 NOPs follow the arming write, so that the next write is one of the polling
 * loop's. FP loop: FMV.D.X writes fa0 (1.0), FDIV.D writes fa5 (6.0 / 3.0), FADD.D reads fa0
 * after the divide, so from the array (not from a bypass), and writes fa3 (3.0), which
 * FMV.X.D reads. A write of a squashed wrong-path instruction may take the injection instead
 * (the register is then never read), so each case arms again, up to eight times, until the
 * error has been seen.
 * Cases:
 *   1. FP file, single-bit error (data bit 5): the reader is refetched and reads the
 *      scrubbed value (fa3 = 3.0 exactly); record: source 7 (FP register file), severity
 *      corrected, count >= 1; nothing armed; no exception.
 *   2. FP file, check bit 68: the same result.
 *   3. FP file, double-bit error (bits 9, 10): cause 19 at the reader, precisely (mepc inside
 *      the loop); record: source 7, severity uncorrected.
 *   4. Integer file, double-bit error (bits 3, 4) read by FMV.D.X, the FP side's integer
 *      operand: the loop is LI a0; FSRMI (serializing); FMV.D.X fa0, a0; ... and must
 *      trap with mepc at that
 *      FMV.D.X in one of its eight tries (a trap at another reader resumes and arms again);
 *      record: source 6 (integer register file), severity uncorrected.
 * Handler: s7 trap count, s8 mcause, s9 mepc; it resumes at s6.
 */
#include "elm_test.h"
#define CSR_ERRSEL    0x7C0
#define CSR_ERRINFO   0x7C1
#define CSR_ERRSTATUS 0x7C4
#define CSR_INJSEL    0x7C6
#define CSR_INJCTL    0x7CA
#define INJ_INT_RF    6
#define INJ_FP_RF     7
#define SRC_INT_RF    6
#define SRC_FP_RF     7
#define CAUSE_HW_ERR  19
#define CLEAR_ALL     (1 << 16)
#define INJ_ANY       4
#define INJ_DBL       2
#define INJ_ARM       1

/* Arm the FP register-file injection with control word `ctl`; poll the armed bit; leave
 * when the injection was used. fa3 holds fa0 + fa1 / fa2 = 3.0 at the end. */
#define FP_INJECT_AND_USE(ctl)       \
  li    t0, INJ_FP_RF;               \
  csrw  CSR_INJSEL, t0;              \
  li    t0, (ctl);                   \
  csrw  CSR_INJCTL, t0;              \
  .rept 64;                          \
  nop;                               \
  .endr;                             \
1:                                   \
  fmv.d.x fa0, s10;                  \
  fdiv.d fa5, fa1, fa2;              \
  fadd.d fa3, fa0, fa5;              \
  fmv.x.d a4, fa3;                   \
  csrr  a3, CSR_INJSEL;              \
  srli  a3, a3, (8 + INJ_FP_RF);     \
  andi  a3, a3, 1;                   \
  bnez  a3, 1b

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
  li    s7, 0
  li    s10, 0x3ff0000000000000   /* 1.0 */
  li    t0, 0x4018000000000000    /* 6.0 */
  fmv.d.x fa1, t0
  li    t0, 0x4008000000000000    /* 3.0 */
  fmv.d.x fa2, t0
  li    s11, 0x4008000000000000   /* expected fa3 */
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  csrr  t0, CSR_ERRSTATUS
  andi  t0, t0, 0xFF
  CHECK(t0, 0, 1)

  /* ---- 1. FP file: single-bit error in data bit 5 ---- */
  la    s6, fail_trap
  li    a6, SRC_FP_RF
  li    s5, 8
11:
  FP_INJECT_AND_USE(INJ_ARM | INJ_ANY | (5 << 8))
  CHECK_REG(a4, s11, 10)
  CHECK(s7, 0, 11)
  call  find_record
  addi  s5, s5, -1
  bnez  a5, 12f
  bnez  s5, 11b
  j     91f
12:
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, 0, 12)            /* severity corrected */
  srli  t0, a5, 32
  beqz  t0, 92f               /* count >= 1 */
  csrr  t0, CSR_INJSEL
  srli  t0, t0, 8
  CHECK(t0, 0, 13)            /* nothing armed */

  /* ---- 2. FP file: single-bit error in check bit 68 ---- */
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  li    s5, 8
21:
  FP_INJECT_AND_USE(INJ_ARM | INJ_ANY | (68 << 8))
  CHECK_REG(a4, s11, 20)
  CHECK(s7, 0, 21)
  call  find_record
  addi  s5, s5, -1
  bnez  a5, 22f
  bnez  s5, 21b
  j     91f
22:
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, 0, 22)

  /* ---- 3. FP file: double-bit error, precise cause 19 ---- */
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  la    s6, recover3
  li    s5, 8
31:
  FP_INJECT_AND_USE(INJ_ARM | INJ_ANY | INJ_DBL | (9 << 8))
  addi  s5, s5, -1
  bnez  s5, 31b
  TEST_FAIL(30)               /* the loop never trapped */
recover3:
  CHECK(s7, 1, 31)
  CHECK(s8, CAUSE_HW_ERR, 32)
  /* mepc is one of the loop's instructions */
  la    t0, 1b                /* the polling loop of case 3 */
  bltu  s9, t0, 93f
  addi  t0, t0, 32
  bgeu  s9, t0, 93f
  li    a6, SRC_FP_RF
  call  find_record
  beqz  a5, 91f
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, 1, 33)            /* severity uncorrected */

  /* ---- 4. integer file, double-bit error read by the FP side (FMV.D.X) ---- */
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  li    s7, 0
  li    s5, 8
41:
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  la    s6, recover4
  li    t0, INJ_INT_RF
  csrw  CSR_INJSEL, t0
  li    t0, INJ_ARM | INJ_ANY | INJ_DBL | (3 << 8)
  csrw  CSR_INJCTL, t0
  .rept 64
  nop
  .endr
42:
  li    a0, 0x234               /* one write: the one that takes the injection */
  fsrmi zero, 0               /* serializes: FMV.D.X reads a0 from the array */
fp_int_reader:
  fmv.d.x fa0, a0
  fmv.x.d a1, fa0
  csrr  a3, CSR_INJSEL
  srli  a3, a3, (8 + INJ_INT_RF)
  andi  a3, a3, 1
  bnez  a3, 42b
  j     45f
recover4:
  CHECK(s8, CAUSE_HW_ERR, 41)
  la    t0, fp_int_reader
  beq   s9, t0, 46f           /* trapped at the FP side's integer read */
45:
  addi  s5, s5, -1
  bnez  s5, 41b
  TEST_FAIL(40)               /* never trapped at FMV.D.X */
46:
  li    a6, SRC_INT_RF
  call  find_record
  beqz  a5, 91f
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, 1, 43)            /* severity uncorrected */

  /* ---- clear records ---- */
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0
  csrr  t0, CSR_ERRSTATUS
  andi  t0, t0, 0xFF
  CHECK(t0, 0, 50)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

91:
  TEST_FAIL(90)               /* no record of the register file */
92:
  TEST_FAIL(91)               /* record count zero */
93:
  TEST_FAIL(92)               /* mepc outside the loop */
fail_trap:
  TEST_FAIL(94)               /* unexpected trap */

  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  addi  s7, s7, 1
  csrr  s8, mcause
  csrr  s9, mepc
  csrw  mepc, s6
  mret
