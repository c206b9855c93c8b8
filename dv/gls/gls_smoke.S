/*
 * gls_smoke.S - the program of the gate-level test (make gls-test), M-mode, bare metal, short
 * enough for the netlist in Icarus. It clears the integer registers it uses, then runs a small
 * loop of loads and stores to a cacheable array, adds, a multiply, a divide, branches and a
 * call, and stores each result to the signature words at 0x6000_0100 (device region: every
 * store reaches the bus in program order); the test compares them with Spike's stores to the
 * same addresses. It ends with tohost = 1. A trap writes tohost = (1000 + mcause) << 1 | 1.
 */
  .section .text.init, "ax", @progbits
  .globl _start
_start:
  li    x1, 0
  li    x5, 0
  li    x6, 0
  li    x7, 0
  li    x10, 0
  li    x11, 0
  li    x12, 0
  li    x13, 0
  li    x28, 0
  li    x29, 0
  la    t0, trap
  csrw  mtvec, t0
  li    t2, 0x60000100          /* signature words */
  la    a0, data
  li    a1, 8                   /* loop count */
  li    a2, 0                   /* running sum */
  li    a3, 3
1:
  sd    a3, 0(a0)               /* store, then load back from the cached line */
  ld    t1, 0(a0)
  add   a2, a2, t1
  slli  a3, a3, 1
  addi  a3, a3, 1
  addi  a0, a0, 8
  addi  a1, a1, -1
  bnez  a1, 1b
  sd    a2, 0(t2)               /* signature 0: sum of the stored values */
  li    t3, 12345
  mul   t4, a2, t3
  sd    t4, 8(t2)               /* signature 1: product */
  li    t3, 97
  divu  t4, t4, t3
  remu  t5, a2, t3
  sd    t4, 16(t2)              /* signature 2: quotient */
  sd    t5, 24(t2)              /* signature 3: remainder */
  mv    a0, a2
  call  twice
  sd    a0, 32(t2)              /* signature 4: result of the call */
  li    t5, 1
  la    t6, tohost
  sd    t5, 0(t6)
2:
  j     2b

twice:
  add   a0, a0, a0
  ret

  .balign 4
trap:
  csrr  t5, mcause
  andi  t5, t5, 0xff
  addi  t5, t5, 1000
  slli  t5, t5, 1
  ori   t5, t5, 1
  la    t6, tohost
  sd    t5, 0(t6)
3:
  j     3b

  .data
  .balign 64
data:
  .zero 64

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
