/*
 * elm_seq.h - sequences shared by the assembly test programs (include after elm_test.h):
 * privilege changes, PMP and Sv39 set-up, SFENCE.VMA, the M-mode handlers' service call and
 * trap record, Sdtrig trigger set-up, the register-file error injection of the cause-19
 * programs, the load passes and closing checks of the coherence programs. Each macro names
 * the registers it clobbers.
 *
 * Service-call convention of the M-mode handlers: a trap taken with a7 = 1 is a request to
 * go back to M-mode at the address in a0 (M_SERVICE_DISPATCH at the handler's entry jumps to
 * the program's label m_service, which ends with M_SERVICE_RETURN).
 */
#ifndef ELM_SEQ_H
#define ELM_SEQ_H

/* Sv39 page-table entry bits */
#define PTE_V 0x1
#define PTE_R 0x2
#define PTE_W 0x4
#define PTE_X 0x8
#define PTE_U 0x10
#define PTE_A 0x40
#define PTE_D 0x80
/* satp.MODE = Sv39 */
#define SATP_SV39     (8 << 60)
/* mstatus and sstatus fields */
#define MSTATUS_SIE   0x2
#define MSTATUS_MIE   0x8
#define SSTATUS_SPP   0x100
#define MSTATUS_MPP   0x1800
#define MSTATUS_MPP_S 0x800
#define MSTATUS_MPRV  0x20000
#define MSTATUS_SUM   0x40000
#define MSTATUS_MXR   0x80000
/* page-fault causes */
#define CAUSE_IPF     12
#define CAUSE_LPF     13
#define CAUSE_SPF     15

/* Sdtrig trigger CSRs and mcontrol6 fields */
#define CSR_TSELECT 0x7a0
#define CSR_TDATA1  0x7a1
#define CSR_TDATA2  0x7a2
#define TYPE6       (6 << 60)
#define MC_LOAD     (1 << 0)
#define MC_STORE    (1 << 1)
#define MC_EXEC     (1 << 2)
#define MC_U        (1 << 3)
#define MC_S        (1 << 4)
#define MC_M        (1 << 6)
#define MC_CHAIN    (1 << 11)
#define MC_ACT1     (1 << 12)
#define MATCH_EQ    (0 << 7)
#define MATCH_NAPOT (1 << 7)
#define MATCH_GE    (2 << 7)
#define MATCH_LT    (3 << 7)

/* Safety CSRs and fields (chapter Control and status registers) */
#define CSR_ERRSEL    0x7C0
#define CSR_ERRINFO   0x7C1
#define CSR_ERRSTATUS 0x7C4
#define CSR_INJSEL    0x7C6
#define CSR_INJCTL    0x7CA
#define INJ_INT_RF    6
#define SRC_INT_RF    6
#define CAUSE_HW_ERR  19
#define CLEAR_ALL     (1 << 16)
#define INJ_ANY       4
#define INJ_DBL       2
#define INJ_ARM       1

#ifdef __ASSEMBLER__

/* PMP entry 0: NAPOT over the whole address space, R, W and X (S and U need a region).
 * Clobbers t0. */
#define PMP_ALLOW_ALL              \
  li    t0, -1;                    \
  csrw  pmpaddr0, t0;              \
  li    t0, 0x1f;                  \
  csrw  pmpcfg0, t0

/* menvcfg.ADUE: hardware A/D update (on Spike with Svadu, as this core does). Clobbers t0. */
#define MENVCFG_ADUE_SET           \
  li    t0, 1 << 61;               \
  csrs  menvcfg, t0

/* t0 = PTE of the physical page at label with flags (a leaf, or a pointer with PTE_V) */
#define MAKE_PTE(label, flags)     \
  la    t0, label;                 \
  srli  t0, t0, 12;                \
  slli  t0, t0, 10;                \
  ori   t0, t0, flags

/* Sv39 tables: root[2] = 1 GB identity leaf at 0x8000_0000 with flags, root[1] = pointer to
 * the level-1 table l1, l1[0] = pointer to the level-0 table l0 (VA 0x4000_0000 up).
 * Clobbers t0; leaves a1 = l1. */
#define SV39_TABLES(root, l1, l0, flags) \
  la    a1, root;                  \
  li    t0, (0x80000 << 10) | flags; \
  sd    t0, 16(a1);                \
  MAKE_PTE(l1, PTE_V);             \
  sd    t0, 8(a1);                 \
  la    a1, l1;                    \
  MAKE_PTE(l0, PTE_V);             \
  sd    t0, 0(a1)

/* Space for the three tables of SV39_TABLES, labels pt_root, pt_l1 and pt_l0 (in a data
 * section, 4 KiB aligned) */
#define SV39_TABLE_SPACE           \
pt_root:                           \
  .zero 4096;                      \
pt_l1:                             \
  .zero 4096;                      \
pt_l0:                             \
  .zero 4096

/* satp = Sv39 with ASID asid and the root table at label, then SFENCE.VMA. Clobbers t0, t1. */
#define SATP_SV39_SET(label, asid)  \
  la    t0, label;                  \
  srli  t0, t0, 12;                 \
  li    t1, SATP_SV39 | (asid << 44); \
  or    t0, t0, t1;                 \
  csrw  satp, t0;                   \
  sfence.vma

/* Translation off again: satp = 0 (Bare), then SFENCE.VMA */
#define SATP_BARE                  \
  csrw  satp, zero;                \
  sfence.vma

/* From M-mode, MRET to label in S-mode. Clobbers t0. */
#define MRET_TO_S(label)           \
  li    t0, MSTATUS_MPP;           \
  csrc  mstatus, t0;               \
  li    t0, MSTATUS_MPP_S;         \
  csrs  mstatus, t0;               \
  la    t0, label;                 \
  csrw  mepc, t0;                  \
  mret

/* From M-mode, MRET to label in U-mode. Clobbers t0. */
#define MRET_TO_U(label)           \
  li    t0, MSTATUS_MPP;           \
  csrc  mstatus, t0;               \
  la    t0, label;                 \
  csrw  mepc, t0;                  \
  mret

/* Service call from S or U: back to M-mode at label (the M-mode handler's m_service).
 * Clobbers a0, a7. */
#define GO_M(label)                \
  la    a0, label;                 \
  li    a7, 1;                     \
  ecall

/* Entry of an M-mode handler: a service call (a7 = 1) goes to m_service. Clobbers t3. */
#define M_SERVICE_DISPATCH         \
  li    t3, 1;                     \
  beq   a7, t3, m_service

/* Count the trap in s7 and record mcause, mepc and mtval in s8, s9 and s10 */
#define M_TRAP_RECORD              \
  addi  s7, s7, 1;                 \
  csrr  s8, mcause;                \
  csrr  s9, mepc;                  \
  csrr  s10, mtval

/* The service call: back to M-mode at the address in a0, a7 cleared. Clobbers t3. */
#define M_SERVICE_RETURN           \
  li    a7, 0;                     \
  li    t3, MSTATUS_MPP;           \
  csrs  mstatus, t3;               \
  csrw  mepc, a0;                  \
  mret

/* Body of an M-mode handler for programs whose S-mode part ends with an ECALL: the ECALL
 * from S (cause 9) returns to M-mode at the address in a0; any other trap fails the test with
 * code 100. Clobbers t0, t1. */
#define M_ECALL_RETURN_HANDLER     \
  csrr  t0, mcause;                \
  li    t1, 9;                     \
  bne   t0, t1, 1f;                \
  li    t0, MSTATUS_MPP;           \
  csrs  mstatus, t0;               \
  csrw  mepc, a0;                  \
  mret;                            \
1:                                 \
  li    t5, 100;                   \
  j     elm_fail

/* M-mode handler of the page-fault programs (cov_vm_faults, cov_pf_s), at elm_trap_vector:
 * a service call returns to M at a0; any other trap is recorded (M_TRAP_RECORD, and
 * mstatus.MPP in s11) and resumes after the trapping instruction, after an instruction page
 * fault at ra. Defines the labels m_to_ra and m_service. Clobbers t3. */
#define M_PF_HANDLER               \
  M_SERVICE_DISPATCH;              \
  M_TRAP_RECORD;                   \
  csrr  s11, mstatus;              \
  li    t3, MSTATUS_MPP;           \
  and   s11, s11, t3;              \
  li    t3, CAUSE_IPF;             \
  beq   s8, t3, m_to_ra;           \
  addi  t3, s9, 4;                 \
  csrw  mepc, t3;                  \
  mret;                            \
m_to_ra:                           \
  csrw  mepc, ra;                  \
  mret;                            \
m_service:                         \
  M_SERVICE_RETURN

/* Trigger n off: tdata1 = 0. Clobbers t0. */
#define TRIG_OFF(n)                \
  li    t0, n;                     \
  csrw  CSR_TSELECT, t0;           \
  csrw  CSR_TDATA1, zero

/* Trigger n: tdata2 = address of label, tdata1 = value. Clobbers t0. */
#define TRIG_LABEL(n, label, value) \
  li    t0, n;                     \
  csrw  CSR_TSELECT, t0;           \
  la    t0, label;                 \
  csrw  CSR_TDATA2, t0;            \
  li    t0, value;                 \
  csrw  CSR_TDATA1, t0

/* Trigger n: tdata2 = address of label plus low, tdata1 = value. Clobbers t0. */
#define TRIG_LABEL_OFF(n, label, low, value) \
  li    t0, n;                     \
  csrw  CSR_TSELECT, t0;           \
  la    t0, label;                 \
  addi  t0, t0, low;               \
  csrw  CSR_TDATA2, t0;            \
  li    t0, value;                 \
  csrw  CSR_TDATA1, t0

/* Trigger n: tdata2 = address in register r plus low, tdata1 = value. Clobbers t0. */
#define TRIG_REG(n, r, low, value) \
  li    t0, n;                     \
  csrw  CSR_TSELECT, t0;           \
  addi  t0, r, low;                \
  csrw  CSR_TDATA2, t0;            \
  li    t0, value;                 \
  csrw  CSR_TDATA1, t0

/* Register-file error injection (cov_hwerr_su, cov_trap_deleg): arm the injection ctl and
 * enter the loop at label with MPP = mpp and s4 = loops: no register write between the
 * arming CSR write and the MRET, and none after the MRET on its wrong path (a jump to
 * itself), so that the loop's first write takes the injection. Clobbers t0. */
#define RF_ARM_AND_ENTER(label, mpp, loops, ctl) \
  li    s4, loops;                  \
  li    t0, MSTATUS_MPP;            \
  csrc  mstatus, t0;                \
  li    t0, mpp;                    \
  csrs  mstatus, t0;                \
  la    t0, label;                  \
  csrw  mepc, t0;                   \
  li    t0, INJ_INT_RF;             \
  csrw  CSR_INJSEL, t0;             \
  li    t0, ctl;                    \
  csrw  CSR_INJCTL, t0;             \
  .rept 64;                         \
  nop;                              \
  .endr;                            \
  mret;                             \
1:                                  \
  j     1b

/* The loop run in S or U: every register written is read by the next instruction; the
 * first write (a0) is read together with the divide's result (s10 / s11). s4 times, then
 * back to M at back with a service call. */
#define RF_READ_LOOP(lbl, back)     \
lbl:                                \
  li    a0, 0x234;                  \
  divu  a5, s10, s11;               \
  add   a1, a0, a5;                 \
  addi  a2, a1, 1;                  \
  addi  s4, s4, -1;                 \
  bnez  s4, lbl;                    \
  la    a0, back;                   \
  li    a7, 1;                      \
  ecall

/* Rewrite the registers the loop writes (one of them may hold the flipped value) */
#define RF_REWRITE                  \
  li    a0, 0;                      \
  li    a1, 0;                      \
  li    a2, 0;                      \
  li    a5, 0;                      \
  li    s4, 0;                      \
  li    t0, 0

/* Body of a routine that checks the register file's error record: present, severity
 * uncorrected (fail codes 40, 41); then clears all records and checks that nothing is left
 * armed (42). Clobbers t0 to t3, a5. */
#define RF_RECORD_CHECK             \
  li    t0, 0;                      \
  li    a5, 0;                      \
1:                                  \
  csrw  CSR_ERRSEL, t0;             \
  csrr  t1, CSR_ERRINFO;            \
  andi  t2, t1, 1;                  \
  beqz  t2, 2f;                     \
  srli  t2, t1, 8;                  \
  andi  t2, t2, 0xF;                \
  li    t3, SRC_INT_RF;             \
  bne   t2, t3, 2f;                 \
  mv    a5, t1;                     \
  j     3f;                         \
2:                                  \
  addi  t0, t0, 1;                  \
  li    t2, 8;                      \
  bltu  t0, t2, 1b;                 \
  TEST_FAIL(40);                    \
3:                                  \
  srli  t0, a5, 2;                  \
  andi  t0, t0, 3;                  \
  CHECK(t0, 1, 41);                 \
  li    t0, CLEAR_ALL;              \
  csrw  CSR_ERRSTATUS, t0;          \
  csrr  t0, CSR_INJSEL;             \
  srli  t0, t0, 8;                  \
  CHECK(t0, 0, 42);                 \
  ret

/* Load passes of the MSHR-timed coherence programs (cov_mshr_snoop, coh_amo_progress):
 * passes times over lines lines of 64 bytes from base (s0), eight independent loads at a
 * time to lines (i + k) * step mod lines (no stride for the prefetcher), dword k of its line
 * into a<k>. lines is a power of two. Clobbers t0, t1, s1 to s3, a0 to a7. */
#define COH_MSHR_PASSES(base, passes, lines, step) \
  la    s0, base;                   \
  li    s2, passes;                 \
  li    s3, (lines - 1);            \
1:                                  \
  li    s1, 0;                      \
2:                                  \
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7;   \
  addi  t1, s1, \k;                 \
  li    t0, step;                   \
  mul   t1, t1, t0;                 \
  and   t1, t1, s3;                 \
  slli  t1, t1, 6;                  \
  add   t0, s0, t1;                 \
  ld    a\k, (\k * 8)(t0);          \
  .endr;                            \
  addi  s1, s1, 8;                  \
  li    t0, lines;                  \
  bltu  s1, t0, 2b;                 \
  addi  s2, s2, -1;                 \
  bnez  s2, 1b

/* Data of the MSHR-timed coherence programs: the agent region cov_ms_lo to cov_ms_hi of
 * lines lines of 64 bytes in .data, not .bss (the start-up code clears .bss with stores;
 * the agent's lines are only read by the core), and the local buffer cov_ms_local of words
 * dwords in .bss */
#define COH_MSHR_DATA(lines, words) \
  .data;                            \
  .balign 4096;                     \
  .globl cov_ms_lo;                 \
cov_ms_lo:                          \
  .space lines * 64;                \
  .globl cov_ms_hi;                 \
cov_ms_hi:                          \
  .bss;                             \
  .balign 64;                       \
cov_ms_local:                       \
  .skip words * 8

/* End of the coherence programs: clear a0 to a7, which held values of the agent's lines (the
 * end state is compared with Spike), then write 0 to words - 1 into the local buffer buf,
 * sum it into s4 and check the sum (fail code 1). Clobbers t0 to t2. */
#define COH_LOCAL_END(buf, words, sum) \
  li    a0, 0;                      \
  li    a1, 0;                      \
  li    a2, 0;                      \
  li    a3, 0;                      \
  li    a4, 0;                      \
  li    a5, 0;                      \
  li    a6, 0;                      \
  li    a7, 0;                      \
  la    t0, buf;                    \
  li    t1, 0;                      \
  li    t2, words;                  \
3:                                  \
  sd    t1, 0(t0);                  \
  addi  t0, t0, 8;                  \
  addi  t1, t1, 1;                  \
  bltu  t1, t2, 3b;                 \
  la    t0, buf;                    \
  li    s4, 0;                      \
  li    t1, words;                  \
4:                                  \
  ld    t2, 0(t0);                  \
  add   s4, s4, t2;                 \
  addi  t0, t0, 8;                  \
  addi  t1, t1, -1;                 \
  bnez  t1, 4b;                     \
  CHECK(s4, sum, 1)

#endif /* __ASSEMBLER__ */
#endif /* ELM_SEQ_H */
