/*
 * perf_load_use.S - load-to-use latency probe: a dependent pointer chase
 * (each load address is the previous load's result) over a 64-node circular
 * list of 16-byte nodes (1 KB, L1-resident).  Node i links to node
 * (i + 21) mod 64, a single cycle through all nodes.  The first lap warms the
 * cache; the measured part is 2048 steps (32 laps), unrolled by 8, which
 * must end on node 0; a further 7 steps must end on node 19.
 * raw mcycle/minstret values of the measured part are stored for the report.
 */
#include "elm_test.h"
#define N_NODES 64
#define STRIDE 21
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

  csrr  s4, mcycle
  csrr  s5, minstret
  li    t0, 2048 / 8
3:
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  addi  t0, t0, -1
  bnez  t0, 3b
  PERF_END(s4, s5)
  CHECK_REG(a0, s0, 2)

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
