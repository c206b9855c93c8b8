/*
 * bus_err_load.S - precise access faults from bus errors on loads (and device stores).
 *
 * Run with one error type on each of the two pages, either way round:
 *   +axi_slverr_lo=90000000 +axi_slverr_hi=90001000
 *   +axi_decerr_lo=70000000 +axi_decerr_hi=70001000 +safety_allow_faults
 * or  +axi_slverr_lo=70000000 +axi_slverr_hi=70001000
 *     +axi_decerr_lo=90000000 +axi_decerr_hi=90001000 +safety_allow_faults
 * 0x9000_0000 is cacheable main memory for the core (an errored line refill), 0x7000_0000 is
 * device memory (an errored single-beat access at the ROB head). Neither page is in Spike's
 * memory, so Spike takes the same access faults (load: mcause 5, store: mcause 7,
 * mtval = the address, mepc = the instruction) and the run is compared with Spike.
 * Cases:
 *   1. LD from the main page: precise - the faulting load writes no register, the next
 *      instruction (addi s1) and a later store have not retired at handler entry; after
 *      the handler skips the load, both execute once.
 *   2. the same load again (the errored line must not have been filled).
 *   3. LBU, LH, LW at other offsets and lines (mtval = the exact byte address).
 *   4. a load whose result feeds an ADD and a store: neither retires.
 *   5. a load to the error page on the wrong path of a branch: no trap.
 *   6. device page: LD, LW (load access fault) and SD, SB (store access fault, precise: the
 *      store does not retire and the next instruction has not retired).
 * Handler: s7 trap count, s8 mcause, s9 mepc, s10 mtval, s11 = s1 at entry, a6 = the
 * doubleword at `mark` at entry; it resumes after the trapping instruction.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define MAIN_PAGE     0x90000000
#define DEV_PAGE      0x70000000
#define CAUSE_LACC    5
#define CAUSE_SACC    7
#define SENTINEL      0x5a5a5a5a5a5a5a5a
  .option rvc
  .text
  .globl main
main:
  li    s7, 0
  la    s0, mark
  li    s4, MAIN_PAGE
  li    s5, DEV_PAGE

  /* ---- 1. precise load access fault ---- */
  li    s1, 0
  li    a0, SENTINEL
  sd    zero, 0(s0)
  li    t2, 0x77
  fence
ld1:
  ld    a0, 8(s4)
  addi  s1, s1, 1
  sd    t2, 0(s0)
  CHECK(s7, 1, 1)
  CHECK(s8, CAUSE_LACC, 2)
  la    t0, ld1
  CHECK_REG(s9, t0, 3)
  li    t0, MAIN_PAGE + 8
  CHECK_REG(s10, t0, 4)
  CHECK(a0, SENTINEL, 5)
  CHECK(s11, 0, 6)
  CHECK(a6, 0, 7)
  CHECK(s1, 1, 8)
  ld    t0, 0(s0)
  CHECK(t0, 0x77, 9)

  /* ---- 2. the same line again ---- */
ld2:
  ld    a0, 8(s4)
  CHECK(s7, 2, 10)
  CHECK(s8, CAUSE_LACC, 11)
  la    t0, ld2
  CHECK_REG(s9, t0, 12)
  CHECK(a0, SENTINEL, 13)

  /* ---- 3. other sizes, offsets and lines ---- */
  lbu   a0, 0x13(s4)
  CHECK(s7, 3, 20)
  CHECK(s8, CAUSE_LACC, 21)
  li    t0, MAIN_PAGE + 0x13
  CHECK_REG(s10, t0, 22)
  lh    a0, 0x102(s4)
  CHECK(s7, 4, 23)
  li    t0, MAIN_PAGE + 0x102
  CHECK_REG(s10, t0, 24)
  li    t1, 0x7fc
  add   t1, t1, s4
  lw    a0, 0(t1)
  CHECK(s7, 5, 25)
  CHECK(s8, CAUSE_LACC, 26)
  li    t0, MAIN_PAGE + 0x7fc
  CHECK_REG(s10, t0, 27)
  CHECK(a0, SENTINEL, 28)

  /* ---- 4. dependent instructions do not retire ---- */
  li    s1, 0
  li    a1, 3
  sd    zero, 0(s0)
ld4:
  ld    a0, 0x240(s4)
  add   a1, a0, a0
  sd    a1, 0(s0)
  addi  s1, s1, 1
  CHECK(s7, 6, 30)
  la    t0, ld4
  CHECK_REG(s9, t0, 31)
  CHECK(s11, 0, 32)
  CHECK(a6, 0, 33)
  /* after the skipped load: a1 = 2 * SENTINEL was stored */
  li    t0, SENTINEL + SENTINEL
  CHECK_REG(a1, t0, 34)
  ld    t1, 0(s0)
  CHECK_REG(t1, t0, 35)
  CHECK(s1, 1, 36)

  /* ---- 5. a load to the error page on a wrong path ---- */
  li    s2, 0
  li    a5, 1
5:
  bnez  a5, 6f
  ld    a0, 0x380(s4)
6:
  addi  s2, s2, 1
  li    t1, 8
  blt   s2, t1, 5b
  CHECK(s7, 6, 40)

  /* ---- 6. device page: loads and stores ---- */
  li    s1, 0
  sd    zero, 0(s0)
dl1:
  ld    a0, 0x10(s5)
  addi  s1, s1, 1
  CHECK(s7, 7, 50)
  CHECK(s8, CAUSE_LACC, 51)
  la    t0, dl1
  CHECK_REG(s9, t0, 52)
  li    t0, DEV_PAGE + 0x10
  CHECK_REG(s10, t0, 53)
  CHECK(s11, 0, 54)
  CHECK(a0, SENTINEL, 55)
  lw    a0, 0x204(s5)
  CHECK(s7, 8, 56)
  CHECK(s8, CAUSE_LACC, 57)
  li    t0, DEV_PAGE + 0x204
  CHECK_REG(s10, t0, 58)
  li    s1, 0
  li    t2, 0x99
ds1:
  sd    t2, 0x20(s5)
  addi  s1, s1, 1
  sd    t2, 0(s0)
  CHECK(s7, 9, 60)
  CHECK(s8, CAUSE_SACC, 61)
  la    t0, ds1
  CHECK_REG(s9, t0, 62)
  li    t0, DEV_PAGE + 0x20
  CHECK_REG(s10, t0, 63)
  CHECK(s11, 0, 64)
  CHECK(a6, 0, 65)
  CHECK(s1, 1, 66)
  sb    t2, 0x31(s5)
  CHECK(s7, 10, 67)
  CHECK(s8, CAUSE_SACC, 68)
  li    t0, DEV_PAGE + 0x31
  CHECK_REG(s10, t0, 69)

  li    a0, 0
  ret

/* Trap handler: record, then resume after the trapping instruction (2 or 4 bytes). */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_TRAP_RECORD
  mv    s11, s1
  ld    a6, 0(s0)
  lhu   t3, 0(s9)
  andi  t3, t3, 3
  addi  t4, s9, 2
  li    t6, 3
  bne   t3, t6, 1f
  addi  t4, s9, 4
1:
  csrw  mepc, t4
  mret

  .data
  .balign 64
mark:
  .dword 0
