/*
 * perf_load_use.S - load-to-use latency probe: a dependent pointer chase
 * (each load address is the previous load's result) over a 64-node circular
 * list of 16-byte nodes (1 KB, L1-resident).  Node i links to node
 * (i + 21) mod 64, a single cycle through all nodes.  The first lap warms the
 * cache; then two chases are measured with the same loop (unrolled by 8, each
 * copy aligned alike): a long one of 2048 steps and a short one of 1024 steps,
 * each ending on node 0; a further 7 steps must end on node 19.
 * The reported part is the long chase less the short one: the start and end of
 * each loop (the counter reads, the pipeline filling before the first load and
 * draining after the last) cancel, so its mcycle is the latency of 1024
 * dependent loads alone and its minstret their instructions.  The counters are
 * read raw; the difference is formed and stored to the performance mailbox in
 * perf_diff_lo..perf_diff_hi, whose values depend on the counters and which the
 * comparison with Spike therefore skips.
 * ELM_COMPARE_SKIP_PC: perf_diff_lo perf_diff_hi
 */
#include "elm_test.h"
#define N_NODES 64
#define STRIDE 21
#define LONG_STEPS 2048
#define SHORT_STEPS 1024

/* One measured chase of `steps` loads from a0: mcycle and minstret read raw into
 * cyc0/ins0 before and cyc1/ins1 after. */
#define CHASE(steps, cyc0, ins0, cyc1, ins1, lbl) \
  .balign 64;                      \
  csrr  cyc0, mcycle;              \
  csrr  ins0, minstret;            \
  li    t0, (steps) / 8;           \
lbl:                               \
  ld    a0, 0(a0);                 \
  ld    a0, 0(a0);                 \
  ld    a0, 0(a0);                 \
  ld    a0, 0(a0);                 \
  ld    a0, 0(a0);                 \
  ld    a0, 0(a0);                 \
  ld    a0, 0(a0);                 \
  ld    a0, 0(a0);                 \
  addi  t0, t0, -1;                \
  bnez  t0, lbl;                   \
  csrr  cyc1, mcycle;              \
  csrr  ins1, minstret

  .text
  .globl main
main:
  /* build the list: next(i) = &node[(i + STRIDE) & 63] */
  la    s0, nodes
  li    t0, 0
1:
  addi  t1, t0, STRIDE
  andi  t1, t1, N_NODES - 1
  slli  t1, t1, 4
  add   t1, t1, s0
  slli  t2, t0, 4
  add   t2, t2, s0
  sd    t1, 0(t2)
  sd    t0, 8(t2)
  addi  t0, t0, 1
  li    t3, N_NODES
  blt   t0, t3, 1b

  /* warm-up lap */
  mv    a0, s0
  li    t0, N_NODES
2:
  ld    a0, 0(a0)
  addi  t0, t0, -1
  bnez  t0, 2b
  CHECK_REG(a0, s0, 1)

  CHASE(LONG_STEPS, s4, s5, s6, s7, chase_long)
  CHECK_REG(a0, s0, 2)
  CHASE(SHORT_STEPS, s8, s9, s10, s11, chase_short)
  CHECK_REG(a0, s0, 4)

  /* mailbox: start = long start + short length, end = long end, so that the testbench's
   * end - start is the long chase less the short one */
  .globl perf_diff_lo
perf_diff_lo:
  sub   t1, s10, s8
  add   s4, s4, t1
  sub   t1, s11, s9
  add   s5, s5, t1
  li    t3, ELM_PERF_ADDR
  sd    s4, 0(t3)
  sd    s5, 8(t3)
  sd    s6, 16(t3)
  sd    s7, 24(t3)
  .globl perf_diff_hi
perf_diff_hi:
  li    t1, 0
  li    s4, 0
  li    s5, 0
  li    s6, 0
  li    s7, 0
  li    s8, 0
  li    s9, 0
  li    s10, 0
  li    s11, 0

  li    t0, 7
4:
  ld    a0, 0(a0)
  addi  t0, t0, -1
  bnez  t0, 4b
  ld    a1, 8(a0)
  CHECK(a1, (7 * STRIDE) % N_NODES, 3)
  li    a0, 0
  ret

  .bss
  .balign 64
nodes:
  .zero N_NODES * 16
