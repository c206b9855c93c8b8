/*
 * csr_trap.S - M-mode CSRs and traps.
 *   mscratch: CSRRW/CSRRS/CSRRC and immediate forms, read-only CSRRS x0.
 *   mtvec direct: ECALL (cause 11, mtval 0), EBREAK and C.EBREAK (cause 3),
 *     illegal instruction (32-bit write to the read-only CSR cycle and the
 *     all-zero 16-bit parcel; cause 2, mtval 0 or the instruction bits),
 *     mepc = address of the trapping instruction; mstatus MPP/MPIE/MIE on
 *     trap entry and after MRET.
 *   mtvec vectored: exceptions enter at BASE, the supervisor software
 *     interrupt (mip.SSIP set by M-mode software) enters at BASE + 4 with
 *     mcause = 2^63 + 1 and mepc = the next instruction; the interrupt must be
 *     taken right after the CSR write that enables it.  The same interrupt
 *     in direct mode enters at BASE.
 *   mepc bit 0 reads as zero.
 * Handler results: s7 trap count, s8 mcause, s9 mepc, s10 mtval,
 * s11 mstatus at handler entry, s6 vector entry taken (0 = BASE, 1 = BASE+4).
 */
#include "elm_test.h"
#include "elm_seq.h"
#define MSTATUS_MPIE  0x80
#define MIP_SSIP      0x2
  .option rvc
  .text
  .globl main
main:
  la    s0, data
  li    s7, 0

  /* ---- mscratch ---- */
  li    t0, 0x0123456789abcdef
  csrw  mscratch, t0
  csrr  a0, mscratch
  CHECK_REG(a0, t0, 1)
  li    t1, 0xff00
  csrrs a0, mscratch, t1
  CHECK_REG(a0, t0, 2)
  csrr  a0, mscratch
  CHECK(a0, 0x0123456789abffef, 3)
  li    t1, 0xf0000000000000f0
  csrrc a0, mscratch, t1
  CHECK(a0, 0x0123456789abffef, 4)
  csrrs a0, mscratch, zero
  CHECK(a0, 0x0123456789abff0f, 5)
  csrrwi a0, mscratch, 0x15
  CHECK(a0, 0x0123456789abff0f, 6)
  csrrsi a0, mscratch, 0x0a
  CHECK(a0, 0x15, 7)
  csrrci a0, mscratch, 0x01
  CHECK(a0, 0x1f, 8)
  csrr  a0, mscratch
  CHECK(a0, 0x1e, 9)
  li    t0, -1
  csrrw a0, mscratch, t0
  csrr  a1, mscratch
  CHECK(a1, -1, 10)

  /* ---- mepc bit 0 ---- */
  li    t0, 0x80000003
  csrw  mepc, t0
  csrr  a0, mepc
  CHECK(a0, 0x80000002, 11)

  /* ---- direct mode ---- */
  la    t0, handler
  csrw  mtvec, t0
  csrr  a0, mtvec
  CHECK_REG(a0, t0, 20)
  csrci mstatus, MSTATUS_MIE

ecall_pc:
  ecall
  CHECK(s7, 1, 21)
  CHECK(s8, 11, 22)
  la    t0, ecall_pc
  CHECK_REG(s9, t0, 23)
  CHECK(s10, 0, 24)
  li    t0, MSTATUS_MPP | MSTATUS_MPIE | MSTATUS_MIE
  and   a0, s11, t0
  CHECK(a0, MSTATUS_MPP, 25)

  /* MIE = 1 before the trap: MPIE = 1, MIE = 0 in the handler, MIE = 1 after MRET */
  csrsi mstatus, MSTATUS_MIE
ebreak_pc:
  .option push
  .option norvc
  ebreak
  .option pop
  csrr  a1, mstatus
  CHECK(s7, 2, 26)
  CHECK(s8, 3, 27)
  la    t0, ebreak_pc
  CHECK_REG(s9, t0, 28)
  li    t0, MSTATUS_MPP | MSTATUS_MPIE | MSTATUS_MIE
  and   a0, s11, t0
  CHECK(a0, MSTATUS_MPP | MSTATUS_MPIE, 29)
  andi  a1, a1, MSTATUS_MIE
  CHECK(a1, MSTATUS_MIE, 30)
  csrci mstatus, MSTATUS_MIE

cebreak_pc:
  c.ebreak
  CHECK(s7, 3, 31)
  CHECK(s8, 3, 32)
  la    t0, cebreak_pc
  CHECK_REG(s9, t0, 33)

illegal32_pc:
  csrrw x0, cycle, x0
  CHECK(s7, 4, 34)
  CHECK(s8, 2, 35)
  la    t0, illegal32_pc
  CHECK_REG(s9, t0, 36)
  beqz  s10, 1f
  CHECK(s10, 0xc0001073, 37)
1:

illegal16_pc:
  .2byte 0x0000
  CHECK(s7, 5, 38)
  CHECK(s8, 2, 39)
  la    t0, illegal16_pc
  CHECK_REG(s9, t0, 40)
  CHECK(s10, 0, 41)

  /* interrupt in direct mode: enters at BASE */
  li    s6, -1
  li    t0, MIP_SSIP
  csrs  mie, t0
  csrs  mip, t0
  csrsi mstatus, MSTATUS_MIE
ssi_direct_next:
  csrci mstatus, MSTATUS_MIE
  CHECK(s7, 6, 51)
  li    t0, 0x8000000000000001
  CHECK_REG(s8, t0, 52)
  la    t0, ssi_direct_next
  CHECK_REG(s9, t0, 53)
  CHECK(s6, -1, 54)

  /* ---- vectored mode ---- */
  la    t0, vectors
  ori   t0, t0, 1
  csrw  mtvec, t0
  csrr  a0, mtvec
  CHECK_REG(a0, t0, 60)
vec_ecall_pc:
  ecall
  CHECK(s7, 7, 61)
  CHECK(s8, 11, 62)
  CHECK(s6, 0, 63)
  la    t0, vec_ecall_pc
  CHECK_REG(s9, t0, 64)

  li    s6, -1
  li    t0, MIP_SSIP
  csrs  mip, t0
  csrsi mstatus, MSTATUS_MIE
ssi_vec_next:
  csrci mstatus, MSTATUS_MIE
  CHECK(s7, 8, 65)
  li    t0, 0x8000000000000001
  CHECK_REG(s8, t0, 66)
  CHECK(s6, 1, 67)
  la    t0, ssi_vec_next
  CHECK_REG(s9, t0, 68)
  csrr  a0, mip
  andi  a0, a0, MIP_SSIP
  CHECK(a0, 0, 69)
  li    t0, MIP_SSIP
  csrc  mie, t0

  la    t0, elm_trap_vector
  csrw  mtvec, t0
  li    a0, 0
  ret

/* Common handler: record the trap; skip the instruction for exceptions;
 * clear mip.SSIP for interrupts. Uses t3, t4 only. */
  .balign 4
handler:
  li    s6, -1
handler_body:
  M_TRAP_RECORD
  csrr  s11, mstatus
  bltz  s8, 2f
  addi  t3, s9, 2
  lhu   t4, 0(s9)
  andi  t4, t4, 3
  addi  t4, t4, -3
  bnez  t4, 3f
  addi  t3, t3, 2
3:
  csrw  mepc, t3
  mret
2:
  li    t3, MIP_SSIP
  csrc  mip, t3
  mret

  .balign 256
vectors:
  .option push
  .option norvc
  j     vec_exc
  j     vec_ssi
  .rept 14
  j     vec_bad
  .endr
  .option pop
vec_exc:
  li    s6, 0
  j     handler_body
vec_ssi:
  li    s6, 1
  j     handler_body
vec_bad:
  TEST_FAIL(90)

  .data
  .balign 16
data:
  .dword 0, 0
