/*
 * isa_branch.S - conditional branches (taken and not taken, forward and
 * backward, signed/unsigned edge operands), JAL, JALR (offset, bit 0 cleared,
 * rd = rs1), a jump table, and nested call/return (recursion depth 11 on the
 * stack, exercising a return-address stack beyond shallow depths).
 */
#include "elm_test.h"
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s0, -1
  li    s1, 1
  li    s2, 0x8000000000000000

  /* not taken: each would skip the CHECK that must fail */
  li    a0, 0
  beq   s0, s1, 1f
  addi  a0, a0, 1
  bne   s0, s0, 1f
  addi  a0, a0, 1
  blt   s1, s0, 1f
  addi  a0, a0, 1
  bge   s0, s1, 1f
  addi  a0, a0, 1
  bltu  s0, s1, 1f
  addi  a0, a0, 1
  bgeu  s1, s0, 1f
  addi  a0, a0, 1
  blt   s1, s2, 1f
  addi  a0, a0, 1
1:
  CHECK(a0, 7, 1)

  /* taken forward: each skips an increment */
  li    a0, 0
  beq   s0, s0, 2f
  addi  a0, a0, 1
2:
  bne   s0, s1, 2f
  addi  a0, a0, 1
2:
  blt   s0, s1, 2f
  addi  a0, a0, 1
2:
  bge   s1, s0, 2f
  addi  a0, a0, 1
2:
  bltu  s1, s0, 2f
  addi  a0, a0, 1
2:
  bgeu  s0, s1, 2f
  addi  a0, a0, 1
2:
  blt   s2, s1, 2f
  addi  a0, a0, 1
2:
  bgeu  s2, s1, 2f
  addi  a0, a0, 1
2:
  bge   s1, s1, 2f
  addi  a0, a0, 1
2:
  CHECK(a0, 0, 2)

  /* backward loop: sum 1..100 */
  li    a0, 0
  li    t0, 100
3:
  add   a0, a0, t0
  addi  t0, t0, -1
  bnez  t0, 3b
  CHECK(a0, 5050, 3)

  /* nested loops, inner trip count depends on outer index */
  li    a0, 0
  li    t0, 10
4:
  mv    t1, t0
5:
  addi  a0, a0, 1
  addi  t1, t1, -1
  bgtz  t1, 5b
  addi  t0, t0, -1
  bnez  t0, 4b
  CHECK(a0, 55, 4)

  /* JAL link value */
  jal   t2, 6f
7:
  j     fail_jal
6:
  la    t3, 7b
  CHECK_REG(t2, t3, 5)

  /* JALR with offset, rd == rs1, bit 0 of the target cleared */
  la    t0, 8f - 5
  jalr  t0, 5(t0)
9:
  j     fail_jal
8:
  la    t3, 9b
  CHECK_REG(t0, t3, 6)

  /* jump table */
  li    a0, 0
  li    s3, 0
10:
  la    t0, jtab
  slli  t1, s3, 3
  add   t0, t0, t1
  ld    t0, 0(t0)
  jalr  ra, 0(t0)
  addi  s3, s3, 1
  li    t1, 4
  blt   s3, t1, 10b
  CHECK(a0, 0x4321, 7)

  /* nested calls: recursion computing fib(12) (depth 11) and call chains */
  li    a0, 12
  call  fib
  CHECK(a0, 144, 8)
  li    a0, 3
  call  chain_a
  CHECK(a0, 3 * 2 + 7 + 5, 9)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

fail_jal:
  TEST_FAIL(99)

case0:
  addi  a0, a0, 0x1
  ret
case1:
  addi  a0, a0, 0x20
  ret
case2:
  addi  a0, a0, 0x300
  ret
case3:
  li    t1, 0x4000
  add   a0, a0, t1
  ret

/* fib(n) recursive: fib(0) = 0, fib(1) = 1 */
fib:
  li    t0, 2
  blt   a0, t0, 1f
  addi  sp, sp, -32
  sd    ra, 0(sp)
  sd    s0, 8(sp)
  sd    s1, 16(sp)
  mv    s0, a0
  addi  a0, a0, -1
  call  fib
  mv    s1, a0
  addi  a0, s0, -2
  call  fib
  add   a0, a0, s1
  ld    ra, 0(sp)
  ld    s0, 8(sp)
  ld    s1, 16(sp)
  addi  sp, sp, 32
1:
  ret

/* chain_a(x) = chain_b(x * 2) + 5; chain_b(y) = chain_c(y) + 7; chain_c(z) = z */
chain_a:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  slli  a0, a0, 1
  call  chain_b
  addi  a0, a0, 5
  ld    ra, 0(sp)
  addi  sp, sp, 16
  ret
chain_b:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  call  chain_c
  addi  a0, a0, 7
  ld    ra, 0(sp)
  addi  sp, sp, 16
  ret
chain_c:
  ret

  .data
  .balign 8
jtab:
  .dword case0, case1, case2, case3
