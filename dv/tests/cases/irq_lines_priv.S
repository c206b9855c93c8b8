/*
 * irq_lines_priv.S - machine interrupt lines (software, timer, external) taken from U and S.
 *
 * Directed test for the trap covergroup of the test plan (interrupt causes per privilege).
 * Run on the core with --no-spike: the interrupt BFM raises one machine line at reference
 * cycle 1200, another at 1800 and the third at 2400, each for 100 cycles (the suite lines
 * rotate which line comes when, so each line is taken from U and from S over the three runs).
 * The program waits in U-mode for the first interrupt, in S-mode for the second and in U-mode
 * for the third. Machine interrupts are always enabled below M (mstatus.MIE stays clear).
 * Checks: three interrupts, one per line (causes 3, 7 and 11, each once), taken from U, S and
 * U (mstatus.MPP in the handler), mtval = 0, mepc inside the waiting loop of that privilege;
 * the handler waits until the BFM lowers the line and returns to the loop, whose running sum
 * stays intact (the interrupted instruction resumed exactly once).
 * Waiting loop: s6 target count, s8 iteration bound, s1/s2 running sum (the handler uses
 * t3 to t6 only).
 * Handler: s7 count; per interrupt, mcause, mepc, mtval and MPP stored in the table irq_log.
 * A trap with a7 = 1 is a service call: back to M-mode at the address in a0.
 */
#include "elm_test.h"
#include "elm_seq.h"
#define MIE_LINES     0x888
#define CAUSE_IRQ     0x8000000000000000
#define WAIT_LIMIT    400000
#define CLEAR_LIMIT   100000

/* Wait (in S or U) until s7 reaches n, keeping a running sum in s2 and in memory at s0;
 * a bad sum or WAIT_LIMIT iterations go to M at fail_sum / fail_wait. */
#define WAIT_IRQ(n, lbl)        \
  li    s6, n;                  \
  li    s8, WAIT_LIMIT;         \
lbl:                            \
  addi  s1, s1, 1;              \
  add   s2, s2, s1;             \
  ld    t2, 0(s0);              \
  add   t2, t2, s1;             \
  sd    t2, 0(s0);              \
  bne   t2, s2, 8f;             \
  addi  s8, s8, -1;             \
  beqz  s8, 9f;                 \
  bne   s7, s6, lbl;            \
  j     7f;                     \
8: GO_M(fail_sum);              \
9: GO_M(fail_wait);             \
7:

  .option norvc
  .text
  .globl main
main:
  li    s7, 0
  li    a7, 0
  csrw  medeleg, zero
  csrw  mideleg, zero
  /* PMP entry 0: NAPOT over everything, RWX (S and U need one) */
  PMP_ALLOW_ALL
  li    t0, MIE_LINES
  csrw  mie, t0
  la    s0, buf
  li    s1, 0
  li    s2, 0
  sd    zero, 0(s0)

  MRET_TO_U(u_wait1)
u_wait1:
  WAIT_IRQ(1, u_loop1)
u_loop1_end:
  GO_M(m_phase2)
m_phase2:
  MRET_TO_S(s_wait2)
s_wait2:
  WAIT_IRQ(2, s_loop2)
s_loop2_end:
  GO_M(m_phase3)
m_phase3:
  MRET_TO_U(u_wait3)
u_wait3:
  WAIT_IRQ(3, u_loop3)
u_loop3_end:
  GO_M(m_check)

m_check:
  csrw  mie, zero
  CHECK(s7, 3, 1)
  la    s3, irq_log
  li    s4, 0                  /* causes seen, one bit each */
  li    s5, 0                  /* entry index */
1:
  ld    t0, 0(s3)              /* mcause */
  li    t1, CAUSE_IRQ
  and   t2, t0, t1
  CHECK(t2, CAUSE_IRQ, 2)
  xor   t0, t0, t1
  li    t1, 3
  beq   t0, t1, 2f
  li    t1, 7
  beq   t0, t1, 2f
  li    t1, 11
  beq   t0, t1, 2f
  TEST_FAIL(3)                 /* not a machine line */
2:
  li    t1, 1
  sll   t1, t1, t0
  and   t2, s4, t1
  CHECK(t2, 0, 4)              /* each line once */
  or    s4, s4, t1
  ld    t0, 16(s3)             /* mtval */
  CHECK(t0, 0, 5)
  ld    t0, 24(s3)             /* MPP: U, S, U */
  li    t1, 1
  bne   s5, t1, 3f
  CHECK(t0, MSTATUS_MPP_S, 6)
  la    t1, s_loop2
  la    t2, s_loop2_end
  j     4f
3:
  CHECK(t0, 0, 7)
  la    t1, u_loop1
  la    t2, u_loop1_end
  beqz  s5, 4f
  la    t1, u_loop3
  la    t2, u_loop3_end
4:
  ld    t0, 8(s3)              /* mepc inside the loop of its phase */
  bgeu  t0, t1, 5f
  TEST_FAIL(8)
5:
  bltu  t0, t2, 6f
  TEST_FAIL(9)
6:
  addi  s3, s3, 32
  addi  s5, s5, 1
  li    t0, 3
  bne   s5, t0, 1b
  ld    t0, 0(s0)
  CHECK_REG(t0, s2, 10)
  TEST_PASS

fail_sum:
  TEST_FAIL(11)
fail_wait:
  TEST_FAIL(12)

/* ---------------------------------------------------------------------------------------
 * M-mode handler
 * ------------------------------------------------------------------------------------- */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  M_SERVICE_DISPATCH
  csrr  t3, mcause
  bgez  t3, m_exc
  /* log the interrupt: mcause, mepc, mtval, MPP */
  la    t6, irq_log
  slli  t4, s7, 5
  add   t6, t6, t4
  sd    t3, 0(t6)
  csrr  t4, mepc
  sd    t4, 8(t6)
  csrr  t4, mtval
  sd    t4, 16(t6)
  csrr  t4, mstatus
  li    t6, MSTATUS_MPP
  and   t4, t4, t6
  la    t6, irq_log
  slli  t5, s7, 5
  add   t6, t6, t5
  sd    t4, 24(t6)
  addi  s7, s7, 1
  /* wait until the BFM lowers the line (mip bit of the cause clear) */
  slli  t3, t3, 1
  srli  t3, t3, 1
  li    t4, 1
  sll   t4, t4, t3
  li    t5, CLEAR_LIMIT
1:
  csrr  t6, mip
  and   t6, t6, t4
  beqz  t6, 2f
  addi  t5, t5, -1
  bnez  t5, 1b
  TEST_FAIL(13)                /* the line stayed high */
2:
  mret
m_exc:
  TEST_FAIL(14)                /* no exception is expected */
m_service:
  M_SERVICE_RETURN

  .data
  .balign 8
buf:
  .dword 0
irq_log:
  .fill 16, 8, 0
