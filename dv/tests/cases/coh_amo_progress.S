/*
 * coh_amo_progress.S - forward progress of an AMO whose line a second agent snoops in every
 * refill window.
 * ELM_AGENT_REGION: cov_ms_lo cov_ms_hi
 * Run with +coh_check and +snoop_mshr_pct (the snoop BFM aims its snoops at the lines the
 * coherence probe publishes for the three MSHR states, each state in turn and each op in turn
 * per state: two of the three ops invalidate), the memory stalls and delays of the
 * cov_mshr_snoop suite line.
 * 1. As cov_mshr_snoop: three passes of one dword of every line of the 64 KiB agent region,
 *    eight independent loads at a time, in the order line = (i * 197) mod 1024.
 * 2. For each of 64 sets, an AMOADD (rd = x0) on line A of the set, a fence, loads of other
 *    lines of the set (4 KiB apart: two, then six more) that evict the dirty A into the
 *    write-back buffer, and a load of A that depends on them (its read then waits for the
 *    write-back). The AMO misses; an invalidating snoop of a line whose refill read is out
 *    frees the MSHR without a fill after the last beat, and an atomic waiting on it
 *    allocates again (D-cache chapter, section Snoop channel). The test checks that the AMO
 *    still completes: the watchdog of the suite line ends a run in which it does not.
 *    Without snoops (+snoop_mshr_pct=0) the program passes on the Management core.
 * The loaded values are not used (the comparison with Spike skips the registers of accesses
 * to the agent region; the memory checker checks each value against the agent's versions of
 * the line). Afterwards the program sums a local buffer it wrote (check 1).
 * Registers: s0 region base, s1 line or set counter, s2 pass counter, s3 mask, s5 address of
 * A, t0 address, t1 index or addend, a0..a7 loaded values (unused), t2 and t3 zero from
 * them, s4 local sum.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define LINES    1024
#define STEP     197
#define PASSES   3
#define LOCAL_WORDS 64
#define WAY      4096
#define WB_SETS  64
/* A loaded after the loads of a1 and a3 return (each agent value zeroed in the instruction
   that reads it: t2 = t3 = 0, as in Spike) and a few cycles more, so that their fills have
   evicted A before A is looked up */
#define RELOAD_A         \
  and   t2, a1, x0;      \
  and   t3, a3, x0;      \
  or    t2, t2, t3;      \
  mul   t2, t2, t2;      \
  mul   t2, t2, t2;      \
  add   t2, s5, t2;      \
  ld    a2, 16(t2)

  .option norvc
  .text
  .globl main
main:
  /* 1. eight loads at a time to lines (i + k) * STEP mod LINES, dword k of its line */
  COH_MSHR_PASSES(cov_ms_lo, PASSES, LINES, STEP)
  /* 2. per set: A dirty (AMO), evicted by loads of the set, then loaded again */
  li    s1, 0
  li    t1, 1
5:
  slli  s5, s1, 6
  add   s5, s0, s5
  amoadd.d x0, t1, (s5)
  fence rw, rw
  /* two ways (Management): two more lines of the set evict A, then A again */
  li    t0, 1 * WAY
  add   t0, s5, t0
  ld    a1, 8(t0)
  li    t0, 2 * WAY
  add   t0, s5, t0
  ld    a3, 8(t0)
  RELOAD_A
  /* eight ways (Application): six more; A, clean again in the Management core, once more */
  .irp w, 3, 4, 5, 6, 7, 8
  li    t0, \w * WAY
  add   t0, s5, t0
  ld    a1, 8(t0)
  .endr
  RELOAD_A
  addi  s1, s1, 1
  li    t0, WB_SETS
  bltu  s1, t0, 5b
  /* registers that held agent values cleared, the local buffer summed */
  COH_LOCAL_END(cov_ms_local, LOCAL_WORDS, 2016)
  TEST_PASS

  COH_MSHR_DATA(LINES, LOCAL_WORDS)
