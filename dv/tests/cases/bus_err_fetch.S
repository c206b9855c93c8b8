/*
 * bus_err_fetch.S - instruction access faults from bus errors on instruction refills.
 *
 * Run with  +axi_slverr_lo=90000000 +axi_slverr_hi=90001000
 *           +axi_decerr_lo=90001000 +axi_decerr_hi=90002000 +safety_allow_faults
 * The two 4 KB pages at 0x9000_0000 (SLVERR) and 0x9000_1000 (DECERR) are main memory for
 * the core (cacheable, executable) but hold no image data, and lie just above the end of
 * Spike's memory (0x8000_0000 + 256 MB): a fetch there is an access fault on both, with
 * the same architectural result (mcause 1, mtval = the address of the faulting parcel,
 * mepc = the start of the instruction), so the run is compared with Spike.
 * The section .errpage is placed at 0x8FFF_F000, the last 4 KB page of Spike's memory,
 * just below the SLVERR page:
 * ELM_LDFLAGS: -Wl,--section-start=.errpage=0x8ffff000
 * Cases:
 *   1. JALR to 0x9000_0000 (SLVERR): the JALR retires (link written), the target faults.
 *   2. the same again: the errored line must not have been filled.
 *   3. a 2-byte aligned target in another line of the page (0x9000_0802).
 *   4. DECERR page: 0x9000_1000 and its last parcel 0x9000_1FFE.
 *   5. sequential fetch across the page end: four instructions at the end of .errpage
 *      retire, the 32-bit instruction at 0x8FFF_FFFE straddles into the SLVERR page:
 *      mepc = 0x8FFF_FFFE, mtval = 0x9000_0000.
 *   6. wrong-path fetches: one JALR and one conditional branch first go to the error page
 *      (one trap each), then to the correct path; a predicted fetch from the error page on
 *      the later iterations must not trap.
 * Handler: s7 trap count, s8 mcause, s9 mepc, s10 mtval; it resumes at s6.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define SLV_PAGE      0x90000000
#define DEC_PAGE      0x90001000
#define CAUSE_IACC    1
  .option rvc
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s7, 0

  /* ---- 1. JALR into the SLVERR page ---- */
  la    s6, 1f
  li    t0, SLV_PAGE
  jalr  ra, 0(t0)
1:
  CHECK(s7, 1, 1)
  CHECK(s8, CAUSE_IACC, 2)
  CHECK(s9, SLV_PAGE, 3)
  CHECK(s10, SLV_PAGE, 4)
  CHECK_REG(ra, s6, 5)

  /* ---- 2. the same line again: not filled by the errored refill ---- */
  la    s6, 1f
  li    t0, SLV_PAGE
  jalr  ra, 0(t0)
1:
  CHECK(s7, 2, 10)
  CHECK(s8, CAUSE_IACC, 11)
  CHECK(s9, SLV_PAGE, 12)
  CHECK(s10, SLV_PAGE, 13)

  /* ---- 3. 2-byte aligned target in another line ---- */
  la    s6, 1f
  li    t0, SLV_PAGE + 0x802
  jalr  ra, 0(t0)
1:
  CHECK(s7, 3, 20)
  CHECK(s8, CAUSE_IACC, 21)
  CHECK(s9, SLV_PAGE + 0x802, 22)
  CHECK(s10, SLV_PAGE + 0x802, 23)

  /* ---- 4. DECERR page ---- */
  la    s6, 1f
  li    t0, DEC_PAGE
  jalr  ra, 0(t0)
1:
  CHECK(s7, 4, 30)
  CHECK(s8, CAUSE_IACC, 31)
  CHECK(s9, DEC_PAGE, 32)
  CHECK(s10, DEC_PAGE, 33)
  la    s6, 1f
  li    t0, DEC_PAGE + 0xffe
  jalr  ra, 0(t0)
1:
  CHECK(s7, 5, 34)
  CHECK(s8, CAUSE_IACC, 35)
  CHECK(s9, DEC_PAGE + 0xffe, 36)
  CHECK(s10, DEC_PAGE + 0xffe, 37)

  /* ---- 5. sequential fetch running into the SLVERR page ---- */
  la    s6, 1f
  li    a1, 0
  call  page_end
1:
  CHECK(s7, 6, 40)
  CHECK(s8, CAUSE_IACC, 41)
  li    t0, SLV_PAGE - 2
  CHECK_REG(s9, t0, 42)
  CHECK(s10, SLV_PAGE, 43)
  CHECK(a1, 0x18, 44)

  /* ---- 6a. JALR: error page on the first iteration, a good target afterwards ---- */
  li    s2, 0                 /* iteration */
  li    s3, 0                 /* good-target calls */
jalr_loop:
  la    s6, jalr_next
  la    t0, good_target
  bnez  s2, 2f
  li    t0, SLV_PAGE + 0x40
2:
  jalr  ra, 0(t0)
jalr_next:
  addi  s2, s2, 1
  li    t1, 6
  blt   s2, t1, jalr_loop
  CHECK(s7, 7, 50)
  CHECK(s9, SLV_PAGE + 0x40, 51)
  CHECK(s3, 5, 52)

  /* ---- 6b. conditional branch: taken into the error page once, then not taken ---- */
  la    s6, 1f
  li    a4, 0
  call  branch_probe          /* a4 == 0: the branch is taken and the target faults */
1:
  CHECK(s7, 8, 60)
  CHECK(s8, CAUSE_IACC, 61)
  li    t0, SLV_PAGE + 0x10
  CHECK_REG(s9, t0, 62)
  li    s2, 0
  li    a4, 1
3:
  la    s6, 4f
  call  branch_probe          /* a4 != 0: not taken, returns a5 = 1 */
  CHECK(a5, 1, 63)
  addi  s2, s2, 1
  li    t1, 5
  blt   s2, t1, 3b
  CHECK(s7, 8, 64)
  j     5f
4:
  li    t5, 65                /* a trap on a not-taken branch's target */
  j     elm_fail
5:
  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

good_target:
  addi  s3, s3, 1
  ret

/* Trap handler: record and resume at s6. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_TRAP_RECORD
  csrw  mepc, s6
  mret

/* The last page of Spike's memory; the next page is the SLVERR page. */
  .section .errpage, "ax", @progbits
  .option push
  .option norvc
/* branch_probe at 0x8FFF_FF80: if a4 == 0 branch to 0x9000_0010, else return a5 = 1. */
  .org  0xf80
branch_probe:
  li    a5, 0
  beqz  a4, . + (SLV_PAGE + 0x10 - 0x8fffff84)
  li    a5, 1
  ret
/* page_end at 0x8FFF_FFF0: falls through into the SLVERR page. */
  .org  0xff0
page_end:
  li    a1, 0x11
  addi  a1, a1, 1
  addi  a1, a1, 2
  .option rvc
  c.addi a1, 4
  /* low parcel of addi a1, a1, 8 (0x00858593); the high parcel is at 0x9000_0000 */
  .2byte 0x8593
  .option pop
