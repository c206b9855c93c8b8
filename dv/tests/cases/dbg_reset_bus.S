/*
 * dbg_reset_bus.S - cacheable refills, write-backs and device reads for Debug Module resets
 * under bus traffic.
 *
 * Run with +dbg_seq=ndmreset_loop or hartreset_loop, AXI read latency of 40 to 300 cycles
 * and random snoops, --no-spike (each reset restarts the program at the boot address; Spike
 * sees one run). Each iteration loads the first dword of one of 16 lines that share a
 * D-cache set (4 KB apart, more lines than ways: every load refills), checks it, stores the
 * line's own value there (so evictions write lines back) and reads a device dword the
 * program wrote at its start. Memory is not reloaded by a Debug Module reset and a reset
 * may discard dirty lines, so a line's dword is either 0 (never written back) or its value;
 * anything else (another line's data, a late beat of a request from before a reset) fails.
 * Restartable: every store writes a value that depends on the address only.
 */
#include "elm_test.h"

#define BASE    0x80400000
#define DEV     0x60000400
#define DEVPAT  0x0de71ce5a11d0a7a
#define LINEPAT 0x11e5000000000000
#define ITER    64

  .text
  .globl main
main:
  li    s0, DEV
  li    s6, DEVPAT
  sd    s6, 0(s0)
  fence rw, rw
  li    s1, ITER
  li    s2, 0
  li    s4, BASE
  li    s5, LINEPAT
loop:
  slli  t1, s2, 12
  add   t1, t1, s4
  xor   t2, t1, s5
  ld    t3, 0(t1)
  beqz  t3, 1f
  CHECK_REG(t3, t2, 1)
1:
  sd    t2, 0(t1)
  ld    t4, 0(s0)
  CHECK_REG(t4, s6, 2)
  addi  s2, s2, 1
  andi  s2, s2, 15
  addi  s1, s1, -1
  bnez  s1, loop
  li    a0, 0
  ret
