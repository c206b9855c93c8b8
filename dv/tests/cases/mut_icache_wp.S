/*
 * mut_icache_wp.S - I-cache way prediction of lines that live in a way other than the
 * first. Blocks of straight-line code share their I-cache sets: each block is 16 lines
 * (1 KB, 255 adds and a return) at offset 512 of its own 8 KB-aligned region, so that
 * every block uses the same 16 sets in both configurations (set index VA[11:6] in the
 * Management configuration, VA[12:6] in the Application one).
 *   1  block 0 runs once (its lines fill the first way of the 16 sets), then block 1 runs
 *      64 times: its lines fill another way and stay resident, a loop in multi-way sets;
 *   2  blocks 2 to 7 run once each: every line misses and is filled into a way chosen by
 *      the victim rule (first invalid way, else the round-robin way).
 * Bound (the L1 instruction cache chapter: a line fill writes the set's predictor entry
 * with the filled way, a hit in another way updates it and replays): a lookup can find the
 * predictor pointing at another way only when another line of its set was filled or hit
 * since the line's own fill or last hit. Here no line of the blocks' sets is fetched after
 * another line of its set, except the lines of block 1 after block 0 and the lines of
 * blocks 2 to 7, which miss and are filled before they hit. The line after each block's
 * return (set 24: fetched on the wrong path or prefetched) is a line of its own region, so
 * it too misses before it hits; main (sets 40 and 41), the start-up code (sets 0 to 3) and
 * the FP start-up code (after the stack, outside sets 8 to 24) keep one line per set.
 * So the run has no way misprediction: the suite line's bound is 0.
 * Self-checking on the count of adds; compared with Spike on every retired instruction.
 */
#include "elm_test.h"
#define LOOPS    64
#define ADDS     255

  .option norvc
  .text
/* One block: 16 lines of 64 bytes at offset 512 of an 8 KB-aligned region */
#define BLOCK(name)        \
  .balign 8192;            \
  .skip 512;               \
name:                      \
  .rept ADDS;              \
  addi  a1, a1, 1;         \
  .endr;                   \
  ret

  BLOCK(blk0)
  BLOCK(blk1)
  BLOCK(blk2)
  BLOCK(blk3)
  BLOCK(blk4)
  BLOCK(blk5)
  BLOCK(blk6)
  BLOCK(blk7)

  /* main in sets 40 and 41: neither the blocks' sets nor set 24, where the line after each
   * block's return lies (fetched on the wrong path or prefetched) */
  .skip 1024
  .globl main
main:
  mv    s0, ra
  li    a1, 0
  /* 1: block 0 once, then block 1 LOOPS times */
  call  blk0
  li    s1, LOOPS
1:
  call  blk1
  addi  s1, s1, -1
  bnez  s1, 1b
  /* 2: blocks 2 to 7 once each */
  call  blk2
  call  blk3
  call  blk4
  call  blk5
  call  blk6
  call  blk7
  li    t0, (LOOPS + 7) * ADDS
  CHECK_REG(a1, t0, 1)
  li    a0, 0
  mv    ra, s0
  ret
  /* the text ends on an 8 KB boundary: the FP start-up code (placed after the stack) then
   * lies outside the blocks' sets */
  .balign 8192
