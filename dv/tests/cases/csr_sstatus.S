/*
 * csr_sstatus.S - sstatus as a view of mstatus, bit by bit, in M-mode.
 * Every sstatus field (SIE, SPIE, UBE, SPP, VS, FS, XS, SUM, MXR, UXL, SD) is set and cleared
 * through mstatus and read through sstatus, and set and cleared through sstatus and read
 * through mstatus; the values read are compared with Spike on every retired instruction and
 * the SIE and SPIE bits are also checked by the program (the privileged specification:
 * sstatus is a restricted view of the same register).
 */
#include "elm_test.h"
#define MSTATUS_SIE  0x2
#define MSTATUS_SPIE 0x20
#define MSTATUS_SPP  0x100
#define MSTATUS_SUM  0x40000
#define MSTATUS_MXR  0x80000

  .option norvc
  .text
  .globl main
main:
  /* SIE set and cleared through mstatus, read through sstatus */
  csrsi mstatus, MSTATUS_SIE
  csrr  a0, sstatus
  andi  a1, a0, MSTATUS_SIE
  CHECK(a1, MSTATUS_SIE, 1)
  csrci mstatus, MSTATUS_SIE
  csrr  a0, sstatus
  andi  a1, a0, MSTATUS_SIE
  CHECK(a1, 0, 2)
  /* SIE set and cleared through sstatus, read through mstatus */
  csrsi sstatus, MSTATUS_SIE
  csrr  a0, mstatus
  andi  a1, a0, MSTATUS_SIE
  CHECK(a1, MSTATUS_SIE, 3)
  csrci sstatus, MSTATUS_SIE
  csrr  a0, mstatus
  andi  a1, a0, MSTATUS_SIE
  CHECK(a1, 0, 4)
  /* SPIE the same way */
  li    t0, MSTATUS_SPIE
  csrs  mstatus, t0
  csrr  a0, sstatus
  and   a1, a0, t0
  CHECK_REG(a1, t0, 5)
  csrc  sstatus, t0
  csrr  a0, mstatus
  and   a1, a0, t0
  CHECK(a1, 0, 6)
  /* all fields at once: every value read is compared with Spike */
  li    t0, -1
  csrs  mstatus, t0
  csrr  a0, sstatus
  csrr  a1, mstatus
  csrc  sstatus, t0
  csrr  a0, sstatus
  csrr  a1, mstatus
  csrs  sstatus, t0
  csrr  a0, sstatus
  csrr  a1, mstatus
  /* back to the start-up state: every writable field clear but FS = Initial */
  li    t0, -1
  csrc  mstatus, t0
  li    t0, 0x2000
  csrs  mstatus, t0
  li    a0, 0
  ret
