/*
 * coh_agent.S - the core and a second agent (the snoop BFM) share lines. Run with
 * +snoop_agent and the memory checker (+coh_check); the agent region is [coh_agent_lo,
 * coh_agent_hi), the acknowledgement dword coh_ack.
 * ELM_AGENT_REGION: coh_agent_lo coh_agent_hi
 * ELM_COH_ACK: coh_ack
 * ELM_COMPARE_SKIP_PC: coh_poll_lo coh_poll_hi
 * 1. Flag and data, N_ROUNDS rounds: poll the flag (first dword of the region) until it holds
 *    the round number (the agent writes it after invalidating and rewriting the data lines),
 *    FENCE R,R, read every dword of the four data lines, run a 4 KB block of straight-line
 *    code (I-cache fetches for the timed snoops), store the round to coh_ack (the agent reads
 *    it through a clean snoop and only then starts the next round, so the next poll waits).
 *    Spike never sees the agent: its poll loop runs out after POLL_MAX tries; the comparison
 *    skips the poll loop's instructions (coh_poll_lo..hi).
 * 2. Race: per race line, an older load whose address waits on a divide chain and a younger
 *    load of the same dword that misses first; the timed agent invalidates the line once its
 *    refill has forwarded a beat to the younger load.
 * 3. LR/SC and AMOs on agent lines: an SC right after its LR (a snoop of the reserved line
 *    is held until the SC), and one after a loop of 300 iterations, longer than the
 *    reservation hold bound (a held snoop is applied before the SC, which then fails);
 *    AMOADD and AMOSWAP. With +snoop_resv the agent snoops every new reservation.
 * 4. Write-back pressure: 48 KB written and read back (sum checked), for snoops on lines in
 *    the write-back buffer, the merge buffer and the store queue.
 * Values read from agent lines are not used by later instructions (their registers differ
 * from Spike's and are checked by the memory checker instead).
 */
#include "elm_test.h"
#define N_ROUNDS 8
#define POLL_MAX 4000
#define N_DATA_LINES 4
#define RACE_LINE0 8
#define N_RACE 32
#define SC_LINE0 48
#define N_SC 8
#define WB_WORDS 6144
  .text
  .globl main
main:
  mv    s11, ra
  la    a0, coh_agent_lo
  la    a1, coh_ack
  li    s1, 1
  li    s2, N_ROUNDS + 1
  /* 1. flag and data */
round:
  .globl coh_poll_lo
coh_poll_lo:
  li    t2, POLL_MAX
1:
  ld    t0, 0(a0)
  beq   t0, s1, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
2:
  nop
  .globl coh_poll_hi
coh_poll_hi:
  fence r, r
  addi  a2, a0, 64
  li    t3, N_DATA_LINES * 8
3:
  ld    t4, 0(a2)
  addi  a2, a2, 8
  addi  t3, t3, -1
  bnez  t3, 3b
  jal   ra, code_block
  sd    s1, 0(a1)
  addi  s1, s1, 1
  blt   s1, s2, round

  /* 2. race: X (older, late address) and Y (younger, same dword) */
  addi  a3, a0, RACE_LINE0 * 64
  li    s3, N_RACE
  li    t5, 1000
  li    t6, 7
4:
  div   t3, t5, t6
  div   t3, t3, t5
  div   t3, t3, t6
  add   a4, a3, t3
  ld    s4, 8(a4)
  ld    s5, 8(a3)
  addi  a3, a3, 64
  addi  s3, s3, -1
  bnez  s3, 4b

  /* 3. LR/SC and AMOs on agent lines */
  li    t0, SC_LINE0 * 64
  add   a5, a0, t0
  li    s3, N_SC
  li    t1, 0x5c5c
5:
  lr.d  t0, (a5)
  sc.d  t2, t1, (a5)
  addi  a6, a5, 8
  lr.d  t0, (a6)
  li    t3, 300
8:
  addi  t3, t3, -1
  bnez  t3, 8b
  sc.d  t2, t1, (a6)
  addi  a6, a5, 16
  amoadd.d t4, t1, (a6)
  addi  a6, a5, 24
  amoswap.d t4, t1, (a6)
  addi  a6, a5, 32
  amoadd.w t4, t1, (a6)
  addi  a5, a5, 64
  addi  s3, s3, -1
  bnez  s3, 5b
  li    t0, 0
  li    t2, 0
  li    t4, 0
  li    s4, 0
  li    s5, 0

  /* 4. write-back pressure, sum checked */
  la    a0, coh_wb
  li    a1, WB_WORDS * 8
  add   a1, a1, a0
  li    t1, 0
6:
  sd    t1, 0(a0)
  addi  t1, t1, 1
  addi  a0, a0, 8
  bltu  a0, a1, 6b
  la    a0, coh_wb
  li    s0, 0
7:
  ld    t0, 0(a0)
  add   s0, s0, t0
  addi  a0, a0, 8
  bltu  a0, a1, 7b
  li    t3, (WB_WORDS * (WB_WORDS - 1)) / 2
  CHECK_REG(s0, t3, 1)
  mv    ra, s11
  li    a0, 0
  ret

  /* 4 KB of straight-line code: fetched line by line */
  .balign 64
code_block:
  .option push
  .option norvc
  .rept 1023
  addi  x0, x0, 0
  .endr
  .option pop
  ret

  .data
  .balign 4096
  .globl coh_agent_lo
coh_agent_lo:
  .space 4096
  .globl coh_agent_hi
coh_agent_hi:
  /* another set than the flag line: a load is held while a store to its set and bank waits
     in the merge buffer, which would slow the poll after each acknowledgement */
  .space 5 * 64
  .globl coh_ack
coh_ack:
  .dword 0
  .balign 64

  .bss
  .balign 64
coh_wb:
  .space WB_WORDS * 8
