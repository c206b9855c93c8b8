/*
 * cov_mshr_snoop.S - bursts of independent load misses to lines shared with a second agent,
 * for snoops timed against each state of a D-cache MSHR (covergroup cg_mshr_snoop of the
 * test plan: no entry, allocated with the refill read not sent, read sent with no beat in,
 * some beats in; crossed with invalidate, clean and clean-and-invalidate).
 * Run with +coh_check and +snoop_mshr_pct (the snoop BFM aims its snoops at the lines the
 * coherence probe publishes for the three MSHR states, each state in turn and each op in turn
 * per state); the suite line stalls every read address for a few cycles (the refill reads
 * wait unsent), makes the memory slow (reads sent, no beat) and puts gaps between R beats
 * (some beats in).
 * ELM_AGENT_REGION: cov_ms_lo cov_ms_hi
 * The region is 64 KiB (1024 lines), twice the Application D-cache, so that every pass
 * misses again in both configurations. Each pass reads one dword of every line, eight
 * independent loads at a time, in the order line = (i * 197) mod 1024 (no constant stride
 * for the prefetcher to follow). The loaded values are not used (the comparison with Spike
 * skips the registers of accesses to the agent region; the memory checker checks each value
 * against the agent's versions of the line). After the passes the program sums a local
 * buffer it wrote (check 1), so that the run also ends on a value Spike compares.
 * Registers: s0 region base, s1 line counter, s2 pass counter, s3 mask, t0 address, t1 index,
 * a1..a7, t2..t6 loaded values (unused), s4 local sum.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define LINES    1024
#define STEP     197
#define PASSES   3
#define LOCAL_WORDS 64

  .option norvc
  .text
  .globl main
main:
  /* eight loads at a time to lines (i + k) * STEP mod LINES, dword k of its line */
  COH_MSHR_PASSES(cov_ms_lo, PASSES, LINES, STEP)
  /* registers that held agent values cleared, the local buffer summed */
  COH_LOCAL_END(cov_ms_local, LOCAL_WORDS, 2016)
  TEST_PASS

  COH_MSHR_DATA(LINES, LOCAL_WORDS)
