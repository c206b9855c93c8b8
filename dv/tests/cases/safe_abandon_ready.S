/*
 * safe_abandon_ready.S - safe state entered while a read address waits on AR ready.
 *
 * Run with  --no-spike +safety_allow_faults +safety_expect_fatal +safety_expect_safe_state
 *           +axi_ar_stall_lo=80200000 +axi_ar_stall_hi=80201000 +axi_ar_stall_cycles=2800
 * The response timers stay off (bustimeout = 0); the watchdog limit is 500 reference cycles,
 * the drain limit 64 and the quiescence limit 256 (4 core cycles a reference cycle). The load
 * from the stalled line leaves its read address on AR, and the memory model keeps AR ready low
 * for 2800 core cycles. Retirement stops, the watchdog expires about 2000 core cycles later,
 * the sequencer drains, and after the drain limit abandons the open read while its AR valid
 * is still waiting: the bus block must keep that valid up (the memory model's AXI check fails
 * the test on a valid dropped before ready, as the core's port assertion does) and take no new
 * handshake. The model then takes the address and returns the line, which the BIU discards
 * (its ID is quarantined); the core is quiet, requests safe state and the testbench ends the
 * test at the grant: no AXI transaction open, the AXI valids low, the core clock off.
 * Timing (Application, seed 1): the load's AR rises near core cycle 650, the abandon step
 * starts near 3040 and its quiescence limit would request safe state near 4060, so the stalled
 * address is taken about 400 cycles into the abandon step (grant at 3601; with a stall that
 * never ends the grant comes at the limit, 4141, with the AR valid still up).
 * ELM_LDFLAGS: -Wl,--section-start=.stalldata=0x80200000
 */
#include "elm_test.h"
#define CSR_BUSTIMEOUT 0x7C7
#define CSR_WDOGLIMIT  0x7C8
#define CSR_SAFECTRL   0x7C9
#define STALL_DATA     0x80200000

  .text
  .globl main
main:
  csrw  CSR_BUSTIMEOUT, zero
  li    t0, ((256 << 16) | 64)
  csrw  CSR_SAFECTRL, t0
  li    t0, 500
  csrw  CSR_WDOGLIMIT, t0
  csrr  t1, CSR_WDOGLIMIT
  CHECK_REG(t0, t1, 1)
  li    s2, STALL_DATA
  ld    a0, 0(s2)
  add   a1, a0, a0
  TEST_FAIL(2)                  /* the stalled load completed */

  .section .stalldata, "aw", @progbits
  .dword 0x1122334455667788
