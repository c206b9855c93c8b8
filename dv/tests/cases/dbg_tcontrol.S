/*
 * dbg_tcontrol.S - Sdtrig tcontrol (mte, mpte) and its M-mode rule, on the test
 * configuration mgmt_tc (Management with Cfg.Tcontrol set). Self-checking, no Spike: the
 * installed reference model has no tcontrol (the register is an illegal instruction there
 * and it applies the mstatus.MIE alternative). Expected values from the RISC-V Debug
 * Specification, Sdtrig, tcontrol: mte (bit 3) and mpte (bit 7), reset 0; action-0
 * triggers do not match or fire in M-mode while mte is 0; a trap into M-mode sets mpte to
 * mte and mte to 0; MRET sets mte to mpte.
 *   1. tcontrol reads 0 after reset; a write of all ones reads 0x88; a write of 0 reads 0.
 *   2. mte 0, mstatus.MIE 1: an M-mode execute trigger does not fire.
 *   3. mte 1, MIE 0: it fires (cause 3, mtval the pc); the handler reads mte 0, mpte 1;
 *      after MRET tcontrol reads 0x88 again.
 *   4. mte 1: a trigger on the handler's first instruction does not fire when an ECALL
 *      enters the handler (mte is 0 there); tcontrol reads 0x80 inside, 0x88 after MRET.
 *   5. A load address trigger (matched in the load-store unit): fires with mte 1 and MIE 0
 *      (mtval the address), not with mte 0 and MIE 1.
 *   6. icount with m and count 1: with mte 0 (MIE 1) it does not count; with mte 1 it
 *      counts one instruction and fires before the next one (cause 3, mtval 0).
 * Trap handler: s1 tcontrol, s2 mcause, s3 mtval on entry; s0 counts breakpoints; returns
 * to the instruction after the one at mepc (every one of them is 4 bytes).
 */
#include "elm_test.h"
#include "elm_seq.h"

#define TYPE6        (6 << 60)
#define TYPE_ICOUNT  (3 << 60)
#define MC_M         (1 << 6)
#define MC_EXEC      (1 << 2)
#define MC_LOAD      (1 << 0)
#define IC_M         (1 << 9)
#define IC_COUNT1    (1 << 10)
#define CSR_TSELECT  0x7a0
#define CSR_TDATA1   0x7a1
#define CSR_TDATA2   0x7a2
#define CSR_TCONTROL 0x7a5
#define TC_MTE       0x08
#define TC_MPTE      0x80

  .option norvc
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s0, 0
  csrw  mie, zero
  csrw  medeleg, zero

  /* 1: reset value, WARL fields */
  csrr  a0, CSR_TCONTROL
  CHECK(a0, 0, 1)
  li    t0, -1
  csrw  CSR_TCONTROL, t0
  csrr  a0, CSR_TCONTROL
  CHECK(a0, TC_MTE | TC_MPTE, 2)
  csrw  CSR_TCONTROL, zero
  csrr  a0, CSR_TCONTROL
  CHECK(a0, 0, 3)

  /* 2: mte 0, MIE 1: no breakpoint */
  csrsi mstatus, 8
  TRIG_LABEL(0, t_two, TYPE6 | MC_M | MC_EXEC)
  nop
t_two:
  addi  a4, a4, 1
  TRIG_OFF(0)
  CHECK(s0, 0, 4)

  /* 3: mte 1, MIE 0: breakpoint; mte saved in mpte and cleared; MRET restores it */
  csrci mstatus, 8
  li    t0, TC_MTE
  csrw  CSR_TCONTROL, t0
  TRIG_LABEL(0, t_three, TYPE6 | MC_M | MC_EXEC)
  nop
t_three:
  addi  a4, a4, 1
  csrr  a1, CSR_TCONTROL
  TRIG_OFF(0)
  CHECK(s0, 1, 5)
  CHECK(s1, TC_MPTE, 6)
  CHECK(s2, 3, 7)
  la    t0, t_three
  CHECK_REG(s3, t0, 8)
  CHECK(a1, TC_MTE | TC_MPTE, 9)

  /* 4: no re-entry: the handler's first instruction does not fire inside the handler */
  TRIG_LABEL(0, elm_trap_vector, TYPE6 | MC_M | MC_EXEC)
  ecall
  csrr  a1, CSR_TCONTROL
  TRIG_OFF(0)
  CHECK(s0, 1, 10)
  CHECK(s2, 11, 11)
  CHECK(s1, TC_MPTE, 12)
  CHECK(a1, TC_MTE | TC_MPTE, 13)

  /* 5: load trigger: fires with mte 1 (MIE 0), not with mte 0 (MIE 1) */
  la    t1, t_data
  TRIG_LABEL(0, t_data, TYPE6 | MC_M | MC_LOAD)
  ld    a2, 0(t1)
  CHECK(s0, 2, 14)
  CHECK(s2, 3, 15)
  la    t0, t_data
  CHECK_REG(s3, t0, 16)
  csrw  CSR_TCONTROL, zero
  csrsi mstatus, 8
  ld    a2, 0(t1)
  li    t0, 0x1122334455667788
  CHECK_REG(a2, t0, 17)
  CHECK(s0, 2, 18)
  TRIG_OFF(0)

  /* 6: icount, count 1, m: mte 0 (MIE 1) does not count; mte 1 counts and fires */
  li    t0, 0
  csrw  CSR_TSELECT, t0
  li    t0, TYPE_ICOUNT | IC_M | IC_COUNT1
  csrw  CSR_TDATA1, t0
  nop
  nop
  csrr  a3, CSR_TDATA1
  li    t0, TYPE_ICOUNT | IC_M | IC_COUNT1
  CHECK_REG(a3, t0, 19)
  CHECK(s0, 2, 20)
  csrci mstatus, 8
  li    t0, TC_MTE
  csrw  CSR_TCONTROL, t0
  li    t0, TYPE_ICOUNT | IC_M | IC_COUNT1
  csrw  CSR_TDATA1, t0
  nop
  nop
  nop
  nop
  CHECK(s0, 3, 21)
  CHECK(s2, 3, 22)
  CHECK(s3, 0, 23)
  TRIG_OFF(0)
  csrw  CSR_TCONTROL, zero

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  s1, CSR_TCONTROL
  csrr  s2, mcause
  csrr  s3, mtval
  li    t3, 3
  bne   s2, t3, 1f
  addi  s0, s0, 1
1:
  csrr  t4, mepc
  addi  t4, t4, 4
  csrw  mepc, t4
  mret

  .data
  .balign 8
t_data:
  .dword 0x1122334455667788
