/*
 * isa_fencei.S - instruction stores made visible to fetch by FENCE.I (Zifencei).
 * Code is written into a data buffer with stores (so the D-cache holds its lines dirty),
 * FENCE.I is executed and the code is called. The buffer is rewritten and called again
 * while its old code is still in the I-cache, with 32-bit and compressed instructions,
 * over two lines, and in a loop of 24 rewrites. The stores reach fetch through the clean
 * snoop the L2 sends before a fetch read of a line the D-cache holds dirty (integration
 * chapter, coherence contract), which the AXI model's directory sends.
 */
#include "elm_test.h"

#define OP_ADDI_A0 0x00000513 /* addi a0, x0, 0 */
#define OP_ADDI_A1 0x00058593 /* addi a1, a1, 0 */
#define OP_RET     0x00008067 /* jalr x0, 0(ra) */
#define OP_NOP     0x00000013 /* addi x0, x0, 0 */
#define C_LI_A0    0x4501     /* c.li a0, 0 */
#define C_JR_RA    0x8082     /* c.jr ra */

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  la    s0, smc_buf

  /* 1: addi a0, x0, 123; ret */
  li    a0, 123
  jal   ra, put_addi_a0
  li    t0, OP_RET
  sw    t0, 4(s0)
  fence.i
  li    a0, 0
  jalr  ra, 0(s0)
  CHECK(a0, 123, 1)

  /* 2: the same words rewritten while the old code is in the I-cache */
  li    a0, -77
  jal   ra, put_addi_a0
  fence.i
  li    a0, 0
  jalr  ra, 0(s0)
  CHECK(a0, -77, 2)

  /* 3: compressed: c.li a0, 21; c.jr ra (two halfwords) */
  li    t0, C_LI_A0 | (21 << 2)
  sh    t0, 0(s0)
  li    t0, C_JR_RA
  sh    t0, 2(s0)
  fence.i
  li    a0, 0
  jalr  ra, 0(s0)
  CHECK(a0, 21, 3)

  /* 4: code across two lines: nops from offset 48 to 72, then addi a0 and ret */
  li    t0, OP_NOP
  addi  t1, s0, 48
  addi  t2, s0, 72
4:
  sw    t0, 0(t1)
  addi  t1, t1, 4
  bltu  t1, t2, 4b
  li    t0, OP_ADDI_A0 | (555 << 20)
  sw    t0, 72(s0)
  li    t0, OP_RET
  sw    t0, 76(s0)
  fence.i
  li    a0, 0
  addi  t3, s0, 48
  jalr  ra, 0(t3)
  CHECK(a0, 555, 4)

  /* 5: 24 rewrites of an addi a1, a1, k; the sum of k = 1..24 is 300 */
  li    a1, 0
  li    s1, 1
  li    s2, 25
  li    t0, OP_RET
  sw    t0, 132(s0)
5:
  li    t0, OP_ADDI_A1
  slli  t1, s1, 20
  or    t0, t0, t1
  sw    t0, 128(s0)
  fence.i
  addi  t3, s0, 128
  jalr  ra, 0(t3)
  addi  s1, s1, 1
  bltu  s1, s2, 5b
  CHECK(a1, 300, 5)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  TEST_PASS

/* put_addi_a0: writes `addi a0, x0, a0` (a0 in [-2048, 2047]) to 0(s0). Clobbers t0, t1. */
put_addi_a0:
  li    t0, OP_ADDI_A0
  slli  t1, a0, 52
  srli  t1, t1, 32
  or    t0, t0, t1
  sw    t0, 0(s0)
  ret

  .data
  .balign 64
smc_buf:
  .space 256
