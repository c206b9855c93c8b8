/*
 * safety_dcache.c - D-cache fault injection through the safety unit's driver (sw/).
 *
 * Run with  --no-spike +safety_allow_faults +safety_expect_corrected
 *           +safety_expect_uncorrected
 * Each case arms a one-shot injection of the next line fill of one set (the set of the
 * case's line), brings the line in (from an address that depends on a CSR read after the
 * arming, so that no speculative load refills it earlier), waits until the injection has
 * been taken (the register disarms at the fill write), and reads the line's first row:
 *   1. data, one bit: the load returns the right value; corrected record of the data array
 *      with the row's address;
 *   2. tag, one bit: parity error, the way is invalidated and the replayed load refills;
 *      right value, corrected record of the tag array with the line's address;
 *   3. data, two bits of one word, clean line: the line is invalidated and refilled; right
 *      value, corrected record of the data array;
 *   4. data, two bits of one word, dirty line (a store to the line's second row merged into
 *      the fill): precise exception cause 19 at the load (mepc is that load), uncorrected
 *      record of the data array. The testbench's safety probe measures the uncorrected
 *      output's latency after detection (the specification's 16 core cycles).
 * Lines are in one 4 KB page of .data (never touched before their case), at sets 8, 16, 24
 * and 32, away from the sets of the stack and the program's variables, which are touched
 * before each case so that no other fill of the case's set can take the injection.
 */
#include <stdint.h>

#include "elm_test.h"
#include "../../../sw/elm_safety.h"
#include "../../../sw/elm_safety.c"

#define CAUSE_HW_ERR 19u
#define POLL_LIMIT   2000u
#define SET_DATA1    8u
#define SET_TAG1     16u
#define SET_DATA2    24u
#define SET_DIRTY2   32u
#define WORDS_PER_LINE 8u

/* One 4 KB page of data: word i holds a pattern of i (never zero). */
#define PAT(i) (0x1234567800000000ull | (uint64_t)(i))
static volatile uint64_t page[512] __attribute__((aligned(4096))) = {
#define P8(b) PAT(b), PAT(b + 1), PAT(b + 2), PAT(b + 3), PAT(b + 4), PAT(b + 5), PAT(b + 6), \
              PAT(b + 7)
#define P64(b) P8(b), P8(b + 8), P8(b + 16), P8(b + 24), P8(b + 32), P8(b + 40), P8(b + 48), \
               P8(b + 56)
    P64(0), P64(64), P64(128), P64(192), P64(256), P64(320), P64(384), P64(448)};

/* Written by the trap handler: number of traps, last mcause and mepc */
volatile uint64_t trap_info[3];

/* Trap handler: counts the trap, records mcause and mepc, resumes after the trapping
 * instruction (every instruction that may trap here is a 4-byte load). */
__asm__(
    "  .text\n"
    "  .balign 4\n"
    "  .globl elm_trap_vector\n"
    "elm_trap_vector:\n"
    "  csrw  mscratch, t0\n"
    "  addi  sp, sp, -16\n"
    "  sd    t1, 0(sp)\n"
    "  la    t1, trap_info\n"
    "  ld    t0, 0(t1)\n"
    "  addi  t0, t0, 1\n"
    "  sd    t0, 0(t1)\n"
    "  csrr  t0, mcause\n"
    "  sd    t0, 8(t1)\n"
    "  csrr  t0, mepc\n"
    "  sd    t0, 16(t1)\n"
    "  addi  t0, t0, 4\n"
    "  csrw  mepc, t0\n"
    "  ld    t1, 0(sp)\n"
    "  addi  sp, sp, 16\n"
    "  csrr  t0, mscratch\n"
    "  mret\n");

/* dc_load(p): the dword at p from a 4-byte load at dc_load_pc; a trapped load leaves the
 * value 0. */
uint64_t dc_load(volatile uint64_t *p);
extern char dc_load_pc[];
__asm__(
    "  .text\n"
    "  .balign 4\n"
    "  .globl dc_load\n"
    "dc_load:\n"
    "  mv    t0, a0\n"
    "  li    a0, 0\n"
    "  .option push\n"
    "  .option norvc\n"
    "  .globl dc_load_pc\n"
    "dc_load_pc:\n"
    "  ld    a0, 0(t0)\n"
    "  .option pop\n"
    "  ret\n");

/* p, with an address that depends on a read of injsel: the read executes at the ROB head,
 * after the injection's CSR write, so a load from the result cannot run (and refill its
 * line) before the injection is armed. */
static volatile uint64_t *after_arm(volatile uint64_t *p)
{
  uintptr_t q;
  __asm__ volatile("csrr %0, 0x7c6\n\tandi %0, %0, 0\n\tadd %0, %0, %1"
                   : "=&r"(q)
                   : "r"(p)
                   : "memory");
  return (volatile uint64_t *)q;
}

/* Wait until the injection of array arr has been taken; nonzero on a time-out. */
static int wait_taken(unsigned arr)
{
  for (unsigned i = 0; i < POLL_LIMIT; i++) {
    if (!elm_safety_inject_armed(arr)) {
      return 0;
    }
  }
  return 1;
}

/* Check the record of source src: severity sev, address addr. Returns 0 or a code. */
static int check_record(unsigned src, unsigned sev, uint64_t addr, int code)
{
  elm_err_record_t rec;
  int idx = elm_safety_find_record(src);
  if (idx < 0) {
    return code;
  }
  elm_safety_read_record((unsigned)idx, &rec);
  if (rec.sev != sev) {
    return code + 1;
  }
  if (rec.addr != addr) {
    return code + 2;
  }
  if (rec.count == 0) {
    return code + 3;
  }
  return 0;
}

/* Touch the variables and the driver's stack before a case (their lines are present). */
static void warm(void)
{
  trap_info[0] = trap_info[0];
  (void)elm_safety_inject_armed(ELM_INJ_DC_DATA);
  elm_safety_clear_all();
}

static volatile uint64_t *line_of_set(unsigned set)
{
  return &page[set * WORDS_PER_LINE];
}

int main(void)
{
  volatile uint64_t *p;
  uint64_t v;
  int rc;

  /* ---- 1. data, one bit (bit 5 of the first word) ---- */
  warm();
  p = line_of_set(SET_DATA1);
  elm_safety_inject(ELM_INJ_DC_DATA, 5, 0, (int)SET_DATA1);
  v = dc_load(after_arm(p) + 1); /* the refill brings the line in with the injection */
  if (v != PAT(SET_DATA1 * WORDS_PER_LINE + 1)) return 10;
  if (wait_taken(ELM_INJ_DC_DATA)) return 11;
  v = dc_load(p); /* from the array: single error, corrected */
  if (v != PAT(SET_DATA1 * WORDS_PER_LINE)) return 12;
  rc = check_record(ELM_SRC_DC_DATA, ELM_SEV_CORRECTED, (uint64_t)(uintptr_t)p, 13);
  if (rc) return rc;
  if (trap_info[0] != 0) return 17;

  /* ---- 2. tag, one bit (bit 10: a tag bit) ---- */
  warm();
  p = line_of_set(SET_TAG1);
  elm_safety_inject(ELM_INJ_DC_TAG, 10, 0, (int)SET_TAG1);
  v = dc_load(after_arm(p) + 2);
  if (v != PAT(SET_TAG1 * WORDS_PER_LINE + 2)) return 20;
  if (wait_taken(ELM_INJ_DC_TAG)) return 21;
  v = dc_load(p); /* parity error: invalidated, replayed, refilled */
  if (v != PAT(SET_TAG1 * WORDS_PER_LINE)) return 22;
  rc = check_record(ELM_SRC_DC_TAG, ELM_SEV_CORRECTED, (uint64_t)(uintptr_t)p, 23);
  if (rc) return rc;
  if (trap_info[0] != 0) return 27;

  /* ---- 3. data, two bits (bits 20 and 21 of the first word), clean line ---- */
  warm();
  p = line_of_set(SET_DATA2);
  elm_safety_inject(ELM_INJ_DC_DATA, 20, 1, (int)SET_DATA2);
  v = dc_load(after_arm(p) + 3);
  if (v != PAT(SET_DATA2 * WORDS_PER_LINE + 3)) return 30;
  if (wait_taken(ELM_INJ_DC_DATA)) return 31;
  v = dc_load(p); /* double error in a clean line: invalidated and refilled */
  if (v != PAT(SET_DATA2 * WORDS_PER_LINE)) return 32;
  v = dc_load(p + 1);
  if (v != PAT(SET_DATA2 * WORDS_PER_LINE + 1)) return 33;
  rc = check_record(ELM_SRC_DC_DATA, ELM_SEV_CORRECTED, (uint64_t)(uintptr_t)p, 34);
  if (rc) return rc;
  if (trap_info[0] != 0) return 38;

  /* ---- 4. data, two bits (bits 40 and 41 of the first word), dirty line ---- */
  warm();
  p = line_of_set(SET_DIRTY2);
  elm_safety_inject(ELM_INJ_DC_DATA, 40, 1, (int)SET_DIRTY2);
  after_arm(p)[2] = 0x5555aaaa5555aaaaull; /* store miss: merged into the fill (Dirty) */
  __asm__ volatile("fence" ::: "memory");
  if (wait_taken(ELM_INJ_DC_DATA)) return 41;
  v = dc_load(p); /* double error in a dirty line: cause 19 at the load */
  if (v != 0) return 42;
  if (trap_info[0] != 1) return 43;
  if (trap_info[1] != CAUSE_HW_ERR) return 44;
  if (trap_info[2] != (uint64_t)(uintptr_t)dc_load_pc) return 45;
  rc = check_record(ELM_SRC_DC_DATA, ELM_SEV_UNCORRECTED, (uint64_t)(uintptr_t)p, 46);
  if (rc) return rc;
  /* the other rows of the line are intact: the store's row and a clean word */
  if (p[2] != 0x5555aaaa5555aaaaull) return 50;
  if (p[5] != PAT(SET_DIRTY2 * WORDS_PER_LINE + 5)) return 51;
  if (trap_info[0] != 1) return 52;
  return 0;
}
