/*
 * elm_devpage.h - the AXI model's device test page as the tests use it (run with
 * +axi_dev_regs=60001000; the testbench chapter describes the page).
 *   DEV_PAGE + o, o < 0x380   counted words: each read and write at the bus is counted
 *   DEV_PAGE + DEV_CNT + o    {reads[31:0], writes[31:0]} of the word at o
 *   DEV_PAGE + DEV_IRQ        a write sets irq_m_ext (bit 0) and irq_m_timer (bit 1) and
 *                             cancels an armed timer
 *   DEV_PAGE + DEV_ARM        a write of D > 0 raises irq_m_timer D core cycles later
 *   DEV_PAGE + DEV_SLOW       a counted word whose reads are answered +axi_dev_slow cycles (40)
 *                             later than others
 */
#ifndef ELM_DEVPAGE_H
#define ELM_DEVPAGE_H
#define DEV_PAGE      0x60001000
#define DEV_CNT       0x400
#define DEV_IRQ       0x780
#define DEV_ARM       0x788
#define DEV_SLOW      0x378
#define DEV_IRQ_EXT   1
#define DEV_IRQ_TIMER 2
#define MIP_MTIP      0x80
#define MIP_MEIP      0x800
#define MSTATUS_MIE   0x8
#define CAUSE_MEI     0x800000000000000b
#define CAUSE_MTI     0x8000000000000007

/*
 * DEV_IRQ_HANDLER(CAUSE, MIP_BIT): the trap vector of the dev_irq programs. Counts the trap in
 * s7 and its mepc in s9, keeps in s8 a cause other than CAUSE, ends the test on an exception
 * (code 50), clears the page's interrupt lines and waits for MIP_BIT low in mip. Clobbers t3,
 * t4 and t5.
 */
#define DEV_IRQ_HANDLER(CAUSE, MIP_BIT)                                          \
  .balign 4;                                                                     \
  .globl elm_trap_vector;                                                        \
elm_trap_vector:                                                                 \
  addi  s7, s7, 1;                                                               \
  csrr  s9, mepc;                                                                \
  csrr  t4, mcause;                                                              \
  bltz  t4, 3f;                                                                  \
  li    t5, 50;                                                                  \
  j     elm_fail;                                                                \
3:;                                                                              \
  li    t3, CAUSE;                                                               \
  beq   t4, t3, 1f;                                                              \
  mv    s8, t4;                                                                  \
1:;                                                                              \
  sd    zero, DEV_IRQ(tp);                                                       \
2:;                                                                              \
  csrr  t4, mip;                                                                 \
  li    t3, MIP_BIT;                                                             \
  and   t4, t4, t3;                                                              \
  bnez  t4, 2b;                                                                  \
  mret
#endif
