/*
 * fe_resume_ret.S - resume-buffer hit on a fall-through that ends in a return.  A leaf
 * function counts down a trip count of 1 to 4 (from a xorshift64 sequence) in a loop whose
 * closing branch and the return after it share one 16-byte packet, so the loop exit
 * mispredicts (predicted taken) and resumes from a fall-through entry that ends in the
 * return: the front end then restarts at the restored return-stack top one cycle after the
 * mispredict.  512 calls; the total trip count and the final state are checked against an
 * independent host model of the sequence.  Raw mcycle/minstret values are stored for the
 * testbench's report.
 */
#include "elm_test.h"
#define N_CALLS 512
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s0, 0x9e3779b97f4a7c15
  li    s1, 0
  li    s2, N_CALLS
  csrr  s4, mcycle
  csrr  s5, minstret
1:
  slli  t0, s0, 13
  xor   s0, s0, t0
  srli  t0, s0, 7
  xor   s0, s0, t0
  slli  t0, s0, 17
  xor   s0, s0, t0
  andi  a0, s0, 3
  addi  a0, a0, 1
  call  count_down
  addi  s2, s2, -1
  bnez  s2, 1b
  PERF_END(s4, s5)
  CHECK(s1, 1293, 1)
  CHECK(s0, 0x6ecc41a6a68bae2b, 2)
  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

  /* a0 = trip count (1 or more); adds it to s1. The four compressed instructions fill
   * parcels 0 to 3 of one packet: the branch in parcel 2, the return in parcel 3. */
  .balign 16
count_down:
  c.addi s1, 1
  c.addi a0, -1
  c.bnez a0, count_down
  c.jr  ra
