/*
 * isa_rvc.S - compressed (RVC) instruction coverage for RV64C integer forms:
 * C.ADDI, C.ADDIW, C.ADDI16SP, C.ADDI4SPN, C.LI, C.LUI, C.SRLI, C.SRAI,
 * C.ANDI, C.SUB, C.XOR, C.OR, C.AND, C.SUBW, C.ADDW, C.SLLI, C.MV, C.ADD,
 * C.LW, C.LD, C.SW, C.SD, C.LWSP, C.LDSP, C.SWSP, C.SDSP, C.J, C.JR, C.JALR,
 * C.BEQZ, C.BNEZ, C.NOP; mixed 16/32-bit streams, and 32-bit instructions that
 * straddle a 16-byte fetch block, a 64-byte line and a 4 KiB page boundary,
 * including a taken branch and a jump target that straddle.
 * (C.FLD/C.FSD/C.FLDSP/C.FSDSP wait for the FPU.)
 */
#include "elm_test.h"
  .option rvc
  .text
  .globl main
main:
  c.addi16sp sp, -64
  c.sdsp ra, 56(sp)

  c.li   a0, 31
  c.addi a0, -32
  CHECK(a0, -1, 1)
  c.li   a1, -1
  c.addiw a1, 0
  CHECK(a1, -1, 2)
  li     a2, 0x7fffffff
  c.addiw a2, 1
  CHECK(a2, 0xffffffff80000000, 3)
  c.lui  a3, 0xfffff
  CHECK(a3, 0xfffffffffffff000, 4)
  c.lui  a3, 1
  CHECK(a3, 0x1000, 5)
  li     s0, 0xf00000000000000f
  c.mv   s1, s0
  c.srli s1, 4
  CHECK(s1, 0x0f00000000000000, 6)
  c.mv   s1, s0
  c.srai s1, 60
  CHECK(s1, -1, 7)
  c.mv   s1, s0
  c.andi s1, -2
  CHECK(s1, 0xf00000000000000e, 8)
  c.slli s1, 1
  CHECK(s1, 0xe00000000000001c, 9)
  li     a4, 0x1234
  li     a5, 0x0ff0
  c.mv   a0, a4
  c.sub  a0, a5
  CHECK(a0, 0x0244, 10)
  c.mv   a0, a4
  c.xor  a0, a5
  CHECK(a0, 0x1dc4, 11)
  c.mv   a0, a4
  c.or   a0, a5
  CHECK(a0, 0x1ff4, 12)
  c.mv   a0, a4
  c.and  a0, a5
  CHECK(a0, 0x0230, 13)
  li     a0, 0x80000000
  c.li   a1, 1
  c.subw a0, a1
  CHECK(a0, 0x7fffffff, 14)
  c.addw a0, a1
  CHECK(a0, 0xffffffff80000000, 15)
  c.li   a0, 5
  c.add  a0, a4
  CHECK(a0, 0x1239, 16)

  /* stack-pointer relative and register based loads and stores */
  li     t0, 0x1122334455667788
  c.sdsp t0, 0(sp)
  c.swsp t0, 8(sp)
  c.ldsp a0, 0(sp)
  CHECK_REG(a0, t0, 20)
  c.lwsp a0, 8(sp)
  CHECK(a0, 0x55667788, 21)
  c.addi4spn s0, sp, 16
  addi   t1, sp, 16
  CHECK_REG(s0, t1, 22)
  li     a5, 0xfedcba9887654321
  c.sd   a5, 8(s0)
  c.sw   a5, 0(s0)
  c.ld   a0, 8(s0)
  CHECK_REG(a0, a5, 23)
  c.lw   a0, 0(s0)
  CHECK(a0, 0xffffffff87654321, 24)
  c.lw   a0, 12(s0)
  CHECK(a0, 0xfffffffffedcba98, 25)

  /* compressed control flow */
  c.li   a0, 0
  c.j    1f
  c.addi a0, 1
1:
  c.li   a1, 0
  c.beqz a1, 2f
  c.addi a0, 2
2:
  c.bnez a1, 3f
  c.addi a0, 4
3:
  c.li   a1, 3
4:
  c.addi a0, 8
  c.addi a1, -1
  c.bnez a1, 4b
  CHECK(a0, 4 + 24, 26)
  la     t2, 5f
  c.jr   t2
  c.addi a0, 1
5:
  la     t2, csub
  c.jalr t2
  CHECK(a0, 4 + 24 + 0x100, 27)
  c.nop

  /* 32-bit instructions straddling a 16-byte boundary */
  c.li   a0, 0
  .p2align 4
  .rept 7
  c.nop
  .endr
  .option push
  .option norvc
  addi   a0, a0, 0x11
  .option pop
  c.addi a0, 1
  CHECK(a0, 0x12, 30)

  /* straddling taken branch and straddling jump target (64-byte line) */
  c.li   a0, 0
  j      6f
  .p2align 6
  .rept 31
  c.nop
  .endr
  .option push
  .option norvc
7:
  beq    zero, zero, 8f
  addi   a0, a0, 1
8:
  addi   a0, a0, 2
  .option pop
  j      9f
6:
  j      7b
9:
  CHECK(a0, 2, 31)

  /* straddling a 4 KiB page boundary */
  c.li   a0, 0
  j      10f
  .p2align 12
  .skip  4096 - 2
  .option push
  .option norvc
10:
  lui    a0, 0x12345
  .option pop
  c.addi a0, 6
  CHECK(a0, 0x12345006, 32)

  c.ldsp ra, 56(sp)
  c.addi16sp sp, 64
  c.li   a0, 0
  c.jr   ra

csub:
  addi   a0, a0, 0x100
  c.jr   ra
