/*
 * safety_unc_b2b.S - uncorrected events close together: the latency of each to the
 * uncorrected fault output, also while the previous episode's handshake is closing.
 *
 * Run with  --no-spike +axi_slverr_lo=90000000 +axi_slverr_hi=90001000
 *           +safety_allow_faults +safety_expect_uncorrected +safety_expect_unc_b2b=N
 * (Spike has no safety CSRs; the program checks itself, the testbench's safety probe checks
 * that every uncorrected event is signalled within 16 core cycles of its detection and that
 * at least N of them came while the previous episode was being acknowledged or had just
 * ended.) 0x9000_0000 is cacheable main memory whose refills end with SLVERR: each errored
 * refill is an uncorrected bus-error event (source 8) and a precise load access fault.
 * Rounds r = 0..31, with k = r dependent multiplies (about 3 cycles each) ahead of the older
 * access, so that the distance between the events sweeps from 0 to about 90 cycles:
 *   A. an older load of the error page behind the k multiplies and a younger one that issues
 *      at once: two bus-error events, the older one's access fault, the younger one again
 *      after the handler (a third event) and its access fault.
 *   B. a double-bit injection into the integer register file taken by the write of a0, then
 *      an older reader of a0 behind the k multiplies and a younger load of the error page:
 *      a register-file event and a bus-error event, cause 19 at the reader (the handler
 *      rewrites a0 and resumes at the reader, which then reads the clean value), the load
 *      again (a bus-error event) and its access fault.
 * Checks: the trap counts and causes, the reader's result, an uncorrected bus-error record
 * after A, records cleared, then an uncorrected register-file record and a bus-error record
 * after B.
 * Handler: s2 load access faults, s3 hardware errors (cause 19), s8 last mcause.
 */
#include "elm_test.h"
#define CSR_ERRSEL    0x7C0
#define CSR_ERRINFO   0x7C1
#define CSR_ERRSTATUS 0x7C4
#define CSR_INJSEL    0x7C6
#define CSR_INJCTL    0x7CA
#define MAIN_PAGE     0x90000000
#define INJ_INT_RF    6
#define SRC_INT_RF    6
#define SRC_BUS_RD    8
#define SEV_UNC       1
#define CAUSE_LACC    5
#define CAUSE_HW_ERR  19
#define CLEAR_ALL     (1 << 16)
#define INJ_ARM       1
#define INJ_DBL       2
#define INJ_ANY       4
#define ROUNDS        32
#define A0_VALUE      0x234
#define CHAIN_RESULT  14
#define CHAIN_MAX     31

/* t2 = CHAIN_RESULT after `k` (register, 0 to CHAIN_MAX) dependent multiplies by one (about
 * 3 cycles each): a jump into an unrolled chain, so that the front end fetches past it at
 * once. Clobbers t4, t5. */
#define MUL_CHAIN(k)                 \
  mv    t2, s10;                     \
  la    t4, 2f;                      \
  slli  t5, k, 2;                    \
  sub   t4, t4, t5;                  \
  jr    t4;                          \
  .rept CHAIN_MAX;                   \
  mul   t2, t2, s6;                  \
  .endr;                             \
2:

/* Find the record of source `src`: a5 = errinfo of it, or 0. Clobbers t0, t1, t2, t3. */
#define FIND_RECORD(src)             \
  li    t0, 0;                       \
  li    a5, 0;                       \
1:                                   \
  csrw  CSR_ERRSEL, t0;              \
  csrr  t1, CSR_ERRINFO;             \
  andi  t2, t1, 1;                   \
  beqz  t2, 2f;                      \
  srli  t2, t1, 8;                   \
  andi  t2, t2, 0xF;                 \
  li    t3, (src);                   \
  bne   t2, t3, 2f;                  \
  mv    a5, t1;                      \
  j     3f;                          \
2:                                   \
  addi  t0, t0, 1;                   \
  li    t2, 8;                       \
  bltu  t0, t2, 1b;                  \
3:

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s2, 0
  li    s3, 0
  li    s4, MAIN_PAGE
  li    s6, 1
  li    s10, CHAIN_RESULT
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0

  /* ---- A. two errored refills per round ---- */
  li    s1, 0
10:
  andi  s5, s1, CHAIN_MAX     /* k */
  andi  t0, s1, 15
  slli  s9, t0, 6
  addi  s9, s9, 0x40          /* line of the older load: 1..16 */
  add   s9, s9, s4
  MUL_CHAIN(s5)
  addi  t3, t2, -CHAIN_RESULT
  add   t3, t3, s9
  ld    t1, 0(t3)             /* older: issues after the chain; bus error, access fault */
  ld    t1, 8(s4)             /* younger: issues at once; bus error, access fault */
  addi  s1, s1, 1
  slli  t0, s1, 1
  CHECK_REG(s2, t0, 11)       /* two load access faults per round */
  CHECK(s8, CAUSE_LACC, 12)
  li    t0, ROUNDS
  bltu  s1, t0, 10b
  CHECK(s3, 0, 13)
  /* a bus-error record, severity uncorrected (17 lines: the table may have overflowed) */
  FIND_RECORD(SRC_BUS_RD)
  beqz  a5, 92f
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, SEV_UNC, 30)
  li    t0, CLEAR_ALL
  csrw  CSR_ERRSTATUS, t0

  /* ---- B. register-file double-bit error next to a bus error ---- */
  li    s1, 0
20:
  andi  s5, s1, CHAIN_MAX     /* k */
  li    t0, INJ_INT_RF
  csrw  CSR_INJSEL, t0
  li    t0, (INJ_ARM | INJ_ANY | INJ_DBL | (9 << 8))
  csrw  CSR_INJCTL, t0
  .rept 64
  nop
  .endr
  li    a0, A0_VALUE          /* the first register write: takes the injection */
  MUL_CHAIN(s5)
  add   t3, a0, t2            /* older: register-file event after the chain; cause 19 */
  ld    t1, 8(s4)             /* younger: issues at once; bus error, access fault */
  CHECK(t3, A0_VALUE + CHAIN_RESULT, 21)
  csrr  t0, CSR_INJSEL
  srli  t0, t0, (8 + INJ_INT_RF)
  andi  t0, t0, 1
  CHECK(t0, 0, 22)            /* the injection was used */
  addi  s1, s1, 1
  addi  t0, s1, 2 * ROUNDS
  CHECK_REG(s2, t0, 23)       /* one more load access fault per round */
  li    t0, ROUNDS
  bltu  s1, t0, 20b
  /* a register write other than a0 may take the injection (then no cause 19): most don't */
  li    t0, ROUNDS / 2
  bltu  s3, t0, 91f

  /* ---- records of part B: the register file and the bus, severity uncorrected ---- */
  FIND_RECORD(SRC_BUS_RD)
  beqz  a5, 92f
  FIND_RECORD(SRC_INT_RF)
  beqz  a5, 93f
  srli  t0, a5, 2
  andi  t0, t0, 3
  CHECK(t0, SEV_UNC, 31)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret
91:
  TEST_FAIL(24)               /* fewer cause 19 than half the rounds */
92:
  TEST_FAIL(32)               /* no bus-error record */
93:
  TEST_FAIL(33)               /* no register-file record */

/* Trap handler: a load access fault resumes after the load (4 bytes); cause 19 rewrites a0
 * with its value and resumes at the reader; anything else fails. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  s8, mcause
  li    t6, CAUSE_LACC
  beq   s8, t6, 1f
  li    t6, CAUSE_HW_ERR
  beq   s8, t6, 2f
  li    t5, 90
  j     elm_fail
1:
  addi  s2, s2, 1
  csrr  t6, mepc
  addi  t6, t6, 4
  csrw  mepc, t6
  mret
2:
  addi  s3, s3, 1
  li    a0, A0_VALUE
  mret
