/*
 * dbg_fetch_stall.S - a debug halt while instruction fetch is stalled. main calls stall_fn,
 * which sits alone in the 64-byte line at 0x8001_0000 (64 KiB into the image); the suite runs
 * it with the AXI model holding back the first read of that line (+axi_drop_addr,
 * +axi_late_cycles: answered tens of thousands of cycles late, bus timers off), so the hart
 * waits at the fetch with its ROB empty when the halt request comes (+dbg_seq=halt_regs).
 * The hart must halt at once, with dpc the address of the next instruction to execute
 * (stall_fn; compared with Spike by --dbg-check), and go on after the resume once the line
 * arrives. Returns 0.
 */
#include "elm_test.h"

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    a0, 0x5a5a
  li    a1, 7
  add   a2, a0, a1
  jal   ra, stall_fn
  ld    ra, 0(sp)
  addi  sp, sp, 16
  ret

  /* alone in its line, in a section of its own placed after the rest of the code: nothing
   * else of the program is fetched or read from that line */
  .section .text.stall, "ax", @progbits
  .balign 0x10000
stall_fn:
  sub   a0, a2, a1
  li    t0, 0x5a5a
  sub   a0, a0, t0
  ret
  .balign 64
