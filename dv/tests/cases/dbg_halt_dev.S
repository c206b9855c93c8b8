/*
 * dbg_halt_dev.S - device stores and loads under debug halts: a halt request in the cycle a
 * device access starts is taken before the access or after it retires (debug chapter, run
 * control: a halt request is taken like an interrupt; load-store unit chapter, Device
 * accesses: performed once).
 *
 * Run on the core with --no-spike, +axi_dev_regs=60001000 (device test page, see
 * elm_devpage.h) and +dbg_seq=halt_gaps (the debugger halts and resumes at random gaps of 10
 * to 220 cycles; at its last halt it sets s11 = x27 to 1). The loop stores its iteration
 * count n to counted word n mod 64 and loads counted word 110, until s11 is set (at least
 * 256 iterations, at most ITER_MAX).
 * Checks: 1 the halts ended within ITER_MAX iterations, 2 every word w < 64 was written
 * (n / 64) + (w < n mod 64 ? 1 : 0) times at the bus and read never (a store performed
 * twice makes a count higher), 3 word 110 was read n times and written never, 4 word w holds
 * the last value stored to it.
 */
#include "elm_test.h"
#include "elm_devpage.h"
#define ITER_MIN   256
#define ITER_MAX   40000
#define LD_OFF     0x370

  .text
  .globl main
main:
  li    s11, 0
  li    tp, DEV_PAGE
  li    s2, 0
loop:
  andi  t0, s2, 63
  slli  t0, t0, 3
  add   t0, t0, tp
  sd    s2, 0(t0)
  ld    t1, LD_OFF(tp)
  addi  s2, s2, 1
  li    t0, ITER_MAX
  bgeu  s2, t0, fail_limit
  li    t0, ITER_MIN
  bltu  s2, t0, loop
  beqz  s11, loop

  /* counts of the stored words */
  li    s3, 0                 /* w */
  srli  s4, s2, 6             /* n / 64 */
  andi  s5, s2, 63            /* n mod 64 */
1:
  slli  t0, s3, 3
  add   t0, t0, tp
  ld    t1, DEV_CNT(t0)
  mv    t2, s4
  bgeu  s3, s5, 2f
  addi  t2, t2, 1
2:
  CHECK_REG(t1, t2, 2)
  /* last value: n - 1 - ((n - 1 - w) mod 64) */
  ld    t1, 0(t0)
  addi  t2, s2, -1
  sub   t2, t2, s3
  andi  t2, t2, 63
  sub   t2, s2, t2
  addi  t2, t2, -1
  CHECK_REG(t1, t2, 4)
  addi  s3, s3, 1
  li    t0, 64
  bltu  s3, t0, 1b
  /* the loaded word */
  ld    t1, DEV_CNT + LD_OFF(tp)
  slli  t2, s2, 32
  CHECK_REG(t1, t2, 3)
  li    a0, 0
  ret
fail_limit:
  TEST_FAIL(1)
