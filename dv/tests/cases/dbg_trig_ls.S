/*
 * dbg_trig_ls.S - Sdtrig load and store address triggers with action 0 (breakpoint
 * exception), compared with Spike on every retired instruction. Uses triggers 0 and 1 only
 * (both configurations).
 *
 *   1. M-mode, load, equal: one breakpoint, cause 3, mtval = the address, mepc = the load;
 *      the destination keeps its value; the handler reads tdata1 (hit0 set). An access
 *      matches when any of its bytes does (as on the reference model).
 *   2. M-mode, store, equal: one breakpoint; memory keeps its old value (read back with the
 *      trigger off); a load from the address does not fire a store trigger.
 *   3. NAPOT over 16 bytes on loads: the loads at +0 and +8 fire, the one at +16 does not.
 *   4. GE on trigger 0 chained with LT on trigger 1, stores: the stores with a byte in
 *      [lo, hi) fire.
 *   5. A misaligned load crossing a 16-byte row and a misaligned store crossing a page:
 *      each fires once (the reference model checks triggers before alignment).
 *   6. AMOs: amoadd.d fires a load trigger and a store trigger, memory unchanged; lr.d fires a
 *      load trigger, sc.w a store trigger.
 *   7. A load and a store to the device region fire before any bus access.
 *   8. M-mode with mstatus.MIE clear: no breakpoint (the re-entry rule of action 0).
 *   9. S-mode: a load trigger with s set fires, one with m only does not; U-mode: a store
 *      trigger with u set fires.
 *  10. S-mode with breakpoints delegated (medeleg bit 3): no breakpoint while sstatus.SIE is
 *      clear (the S-mode counterpart of the MIE rule, as on the reference model); with SIE
 *      set the breakpoint is taken by the S-mode handler (s_trap).
 * The trap handler counts breakpoints in s0, keeps mtval in s2 and mepc in s3, and returns
 * after the instruction (4 bytes: no RVC); an ECALL from S or U returns to M-mode at s1.
 */
#include "elm_test.h"
#include "elm_seq.h"

#define DEV_ADDR  0x60000100

  .option norvc
  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s0, 0
  csrw  mie, zero
  csrw  medeleg, zero
  PMP_ALLOW_ALL
  csrsi mstatus, 8
  la    s4, buf
  /* fill the first 64 bytes with a pattern */
  li    t1, 0x0706050403020100
  li    t2, 0x0808080808080808
  li    t3, 8
  mv    t4, s4
1:
  sd    t1, 0(t4)
  add   t1, t1, t2
  addi  t4, t4, 8
  addi  t3, t3, -1
  bnez  t3, 1b

  /* 1: load, equal, M-mode */
  TRIG_REG(0, s4, 8, TYPE6 | MC_M | MC_LOAD | MATCH_EQ)
  li    a0, 0x55
  ld    a0, 8(s4)
  csrr  a1, CSR_TDATA1
  li    t1, 0x55
  CHECK_REG(a0, t1, 1)
  CHECK(s0, 1, 2)
  addi  t1, s4, 8
  CHECK_REG(s2, t1, 3)
  ld    a2, 0(s4)              /* bytes 0-7 and 12-15: no breakpoint */
  lw    a2, 12(s4)
  CHECK(s0, 1, 4)
  lh    a2, 7(s4)              /* bytes 7-8: any byte of the access matches */
  lbu   a2, 9(s4)
  CHECK(s0, 2, 22)

  /* 2: store, equal: the store does not write; a load does not fire a store trigger */
  TRIG_REG(0, s4, 16, TYPE6 | MC_M | MC_STORE | MATCH_EQ)
  li    a0, 0x1234
  sd    a0, 16(s4)
  ld    a3, 16(s4)
  CHECK(s0, 3, 5)
  TRIG_OFF(0)
  ld    a3, 16(s4)
  li    t1, 0x1716151413121110
  CHECK_REG(a3, t1, 6)

  /* 3: NAPOT over 16 bytes on loads */
  TRIG_REG(0, s4, 32 + 7, TYPE6 | MC_M | MC_LOAD | MATCH_NAPOT)
  ld    a0, 32(s4)
  ld    a0, 40(s4)
  ld    a0, 48(s4)
  lbu   a0, 47(s4)
  CHECK(s0, 6, 7)
  TRIG_OFF(0)

  /* 4: GE chained with LT on stores: [buf+8, buf+24) */
  TRIG_REG(0, s4, 8, TYPE6 | MC_M | MC_STORE | MATCH_GE | MC_CHAIN)
  TRIG_REG(1, s4, 24, TYPE6 | MC_M | MC_STORE | MATCH_LT)
  li    a0, -1
  sd    a0, 0(s4)
  sd    a0, 8(s4)
  sw    a0, 20(s4)
  sd    a0, 24(s4)
  sd    a0, 32(s4)
  sw    a0, 6(s4)              /* bytes 6-9: the last one is at or above lo */
  sh    a0, 23(s4)             /* bytes 23-24: the first one is below hi */
  CHECK(s0, 10, 8)
  TRIG_OFF(1)
  TRIG_OFF(0)
  ld    a5, 8(s4)
  ld    a6, 16(s4)
  ld    a7, 24(s4)

  /* 5: misaligned accesses that cross a row and a page fire once */
  TRIG_REG(0, s4, 12, TYPE6 | MC_M | MC_LOAD | MATCH_EQ)
  ld    a0, 12(s4)
  CHECK(s0, 11, 9)
  addi  t1, s4, 12
  CHECK_REG(s2, t1, 10)
  TRIG_OFF(0)
  la    s5, page_end
  TRIG_REG(0, s5, -4, TYPE6 | MC_M | MC_STORE | MATCH_EQ)
  li    a0, -1
  sd    a0, -4(s5)
  CHECK(s0, 12, 11)
  addi  t1, s5, -4
  CHECK_REG(s2, t1, 12)
  TRIG_OFF(0)
  lw    a4, -4(s5)

  /* 6: AMOs */
  TRIG_REG(0, s4, 40, TYPE6 | MC_M | MC_LOAD | MATCH_EQ)
  addi  t5, s4, 40
  li    a0, 100
  amoadd.d a1, a0, (t5)
  CHECK(s0, 13, 13)
  lr.d  a1, (t5)
  CHECK(s0, 14, 14)
  TRIG_OFF(0)
  TRIG_REG(0, s4, 40, TYPE6 | MC_M | MC_STORE | MATCH_EQ)
  amoadd.d a1, a0, (t5)
  CHECK(s0, 15, 15)
  lr.w  a1, (t5)               /* a load: no store trigger */
  sc.w  a2, a0, (t5)
  CHECK(s0, 16, 16)
  TRIG_OFF(0)
  ld    a3, 40(s4)
  li    t1, 0x2f2e2d2c2b2a2928
  CHECK_REG(a3, t1, 17)

  /* 7: device region */
  li    s6, DEV_ADDR
  TRIG_REG(0, s6, 0, TYPE6 | MC_M | MC_LOAD | MC_STORE | MATCH_EQ)
  li    a0, 0x77
  ld    a0, 0(s6)
  sd    a0, 0(s6)
  CHECK(s0, 18, 18)
  TRIG_OFF(0)

  /* 8: M-mode with MIE clear: no breakpoint */
  csrci mstatus, 8
  TRIG_REG(0, s4, 0, TYPE6 | MC_M | MC_LOAD | MATCH_EQ)
  ld    a0, 0(s4)
  TRIG_OFF(0)
  csrsi mstatus, 8
  CHECK(s0, 18, 19)

  /* 9: S-mode load triggers (s fires, m only does not), U-mode store trigger */
  TRIG_REG(0, s4, 0, TYPE6 | MC_S | MC_LOAD | MATCH_EQ)
  TRIG_REG(1, s4, 8, TYPE6 | MC_M | MC_LOAD | MATCH_EQ)
  la    s1, 5f
  MRET_TO_S(s_code)
5:
  TRIG_OFF(0)
  TRIG_OFF(1)
  CHECK(s0, 19, 20)
  TRIG_REG(0, s4, 24, TYPE6 | MC_U | MC_STORE | MATCH_EQ)
  la    s1, 6f
  MRET_TO_U(u_code)
6:
  TRIG_OFF(0)
  CHECK(s0, 20, 21)

  /* 10: S-mode, breakpoints delegated: SIE clear, no breakpoint; SIE set, S handler */
  la    t0, s_trap
  csrw  stvec, t0
  li    t0, 8
  csrw  medeleg, t0
  TRIG_REG(0, s4, 32, TYPE6 | MC_S | MC_LOAD | MATCH_EQ)
  la    s1, 7f
  MRET_TO_S(s_deleg)
7:
  TRIG_OFF(0)
  csrw  medeleg, zero
  CHECK(s0, 21, 23)

  ld    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

s_code:
  ld    a0, 0(s4)
  ld    a1, 8(s4)
  sd    a1, 0(s4)
  ecall

s_deleg:
  csrci sstatus, 2
  ld    a0, 32(s4)             /* SIE clear: no breakpoint */
  csrsi sstatus, 2
  ld    a0, 32(s4)             /* SIE set: breakpoint in S-mode */
  csrci sstatus, 2
  ecall

  .balign 4
s_trap:
  addi  s0, s0, 1
  csrr  s2, stval
  csrr  t4, sepc
  addi  t4, t4, 4
  csrw  sepc, t4
  sret

u_code:
  sd    a0, 16(s4)
  sd    a0, 24(s4)
  ld    a2, 24(s4)
  ecall

  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  t2, mcause
  li    t3, 3
  bne   t2, t3, 1f
  addi  s0, s0, 1
  csrr  s2, mtval
  csrr  s3, mepc
  csrr  t6, CSR_TDATA1
  addi  t4, s3, 4
  csrw  mepc, t4
  mret
1:
  /* ECALL from S or U: back to M-mode at s1 (MPP = M) */
  li    t3, MSTATUS_MPP
  csrs  mstatus, t3
  csrw  mepc, s1
  mret

  .data
  .balign 4096
buf:
  .space 4096
page_end:
  .space 64
