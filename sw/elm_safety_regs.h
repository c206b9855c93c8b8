/*
 * elm_safety_regs.h - custom M-mode CSRs of the Elmwood safety unit (0x7C0-0x7CA).
 *
 * Register map and fields as given in the register chapter of the specification (custom
 * safety CSRs). Every register is accessed with the CSR instructions in M-mode; the
 * unused addresses 0x7CB-0x7CF read zero and ignore writes.
 */
#ifndef ELM_SAFETY_REGS_H
#define ELM_SAFETY_REGS_H

/* CSR addresses */
#define ELM_CSR_ERRSEL        0x7C0 /* record select */
#define ELM_CSR_ERRINFO       0x7C1 /* selected record: valid, severity, source, count */
#define ELM_CSR_ERRADDR       0x7C2 /* selected record: address (array index or bus address) */
#define ELM_CSR_ERRSYND       0x7C3 /* selected record: syndrome */
#define ELM_CSR_ERRSTATUS     0x7C4 /* record valid bits, overflow, sequencer state */
#define ELM_CSR_ERRFATALMASK  0x7C5 /* sources escalated to fatal; software fatal */
#define ELM_CSR_INJSEL        0x7C6 /* injection array select, armed bits */
#define ELM_CSR_BUSTIMEOUT    0x7C7 /* response timers: timeout, tick divider */
#define ELM_CSR_WDOGLIMIT     0x7C8 /* commit watchdog limit (reference cycles) */
#define ELM_CSR_SAFECTRL      0x7C9 /* safe-state drain and quiescence limits */
#define ELM_CSR_INJCTL        0x7CA /* injection control of the selected array */

/* errinfo */
#define ELM_ERRINFO_VALID         (1ull << 0)
#define ELM_ERRINFO_SEV_SHIFT     2
#define ELM_ERRINFO_SEV_MASK      0x3ull
#define ELM_ERRINFO_SRC_SHIFT     8
#define ELM_ERRINFO_SRC_MASK      0xFull
#define ELM_ERRINFO_COUNT_SHIFT   32
#define ELM_ERRINFO_COUNT_MASK    0xFFFFull
#define ELM_ERRINFO_CLEAR         (1ull << 0) /* write: clear the selected record */

/* Severities */
#define ELM_SEV_CORRECTED   0
#define ELM_SEV_UNCORRECTED 1
#define ELM_SEV_FATAL       2

/* Sources (errinfo.src, one bit each in errfatalmask) */
#define ELM_SRC_IC_TAG      1
#define ELM_SRC_IC_DATA     2
#define ELM_SRC_DC_TAG      3
#define ELM_SRC_DC_DATA     4
#define ELM_SRC_TLB         5
#define ELM_SRC_INT_RF      6
#define ELM_SRC_FP_RF       7
#define ELM_SRC_BUS_READ    8
#define ELM_SRC_BUS_WRITE   9
#define ELM_SRC_TIMEOUT     10
#define ELM_SRC_WATCHDOG    11

/* errstatus */
#define ELM_ERRSTATUS_VALID_MASK  0xFFull
#define ELM_ERRSTATUS_TABLE_OVF   (1ull << 8)  /* W1C: an event found no free record */
#define ELM_ERRSTATUS_QUEUE_OVF   (1ull << 9)  /* W1C: an event found its queue full */
#define ELM_ERRSTATUS_CLEAR_ALL   (1ull << 16) /* write 1: clear every record and overflow */
#define ELM_ERRSTATUS_FATAL       (1ull << 24) /* a fatal fault was raised */
#define ELM_ERRSTATUS_STOP        (1ull << 25) /* safe-state sequence: fetch and bus stopped */
#define ELM_ERRSTATUS_ABANDON     (1ull << 26) /* drain limit reached */
#define ELM_ERRSTATUS_GATE        (1ull << 27) /* safe state granted */
#define ELM_ERRSTATUS_WDOG        (1ull << 28) /* commit watchdog expired */

/* errfatalmask */
#define ELM_FATALMASK_SW_FATAL    (1ull << 31) /* write 1: raise fatal (sticky) */

/* injsel / injctl */
#define ELM_INJ_IC_TAG      0
#define ELM_INJ_IC_DATA     1
#define ELM_INJ_DC_TAG      2
#define ELM_INJ_DC_DATA     3
#define ELM_INJ_L2TLB       4
#define ELM_INJ_WALK_CACHE  5
#define ELM_INJ_INT_RF      6
#define ELM_INJ_FP_RF       7
#define ELM_INJ_ITLB        8
#define ELM_INJ_DTLB        9
#define ELM_INJSEL_ARMED_SHIFT    8
#define ELM_INJCTL_ARM            (1ull << 0)
#define ELM_INJCTL_DOUBLE         (1ull << 1)
#define ELM_INJCTL_ANY_INDEX      (1ull << 2)
#define ELM_INJCTL_BIT_SHIFT      8
#define ELM_INJCTL_INDEX_SHIFT    16
/* Injected word of each array, in bits (bit positions at or past it wrap or are clamped as
 * the safety chapter says). Register files: the (72,64) code word, index = physical
 * register. L2 TLB: entry and two interleaved parity bits, index = set * ways + way. Walk
 * cache: entry and two interleaved parity bits, index = entry. Micro-TLBs: parity bit (bit 0)
 * and entry, index = entry; one parity bit, so a double is ignored. A double flips two
 * adjacent bits (the register files, the L2 TLB and the walk cache). */
#define ELM_INJ_RF_WORD_BITS      72
#define ELM_INJ_L2TLB_WORD_BITS   98
#define ELM_INJ_WC_WORD_BITS      82
#define ELM_INJ_UTLB_WORD_BITS    128

/* bustimeout */
#define ELM_BUSTIMEOUT_TICKS_MASK 0xFFull  /* 0: timers off */
#define ELM_BUSTIMEOUT_DIV_SHIFT  16       /* one tick every DIV + 1 core cycles */

/* safectrl */
#define ELM_SAFECTRL_DRAIN_SHIFT   0
#define ELM_SAFECTRL_QUIESCE_SHIFT 16

#endif
