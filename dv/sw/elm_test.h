/*
 * elm_test.h - pass/fail helpers for Elmwood top-level tests (C and assembly).
 *
 * A test ends by storing (code << 1) | 1 to `tohost` (HTIF convention, so Spike
 * stops on it as well): code 0 is a pass, any other code is a failure whose
 * number identifies the failing check.  Codes 1000 + mcause are reserved for the
 * default trap handler in crt0.S.
 */
#ifndef ELM_TEST_H
#define ELM_TEST_H

#define ELM_TOHOST_ADDR        0x60000000
#define ELM_FROMHOST_ADDR      0x60000040
/* Performance mailbox: raw mcycle and minstret at the start and the end of the measured
 * part (the testbench reports the differences). Raw values only: a counter value is not
 * compared with Spike, so no compared result may depend on one. */
#define ELM_PERF_ADDR          0x60000080
#define ELM_TRAP_FAIL_BASE     1000

#ifdef __ASSEMBLER__

/* End of the measured part: `cyc0` and `ins0` hold mcycle and minstret read at its start.
 * Stores the four raw counter values to the mailbox and clears the registers that held
 * them. Clobbers t1, t2, t3. */
#define PERF_END(cyc0, ins0)       \
  csrr t1, mcycle;                 \
  csrr t2, minstret;               \
  li   t3, ELM_PERF_ADDR;          \
  sd   cyc0, 0(t3);                \
  sd   ins0, 8(t3);                \
  sd   t1, 16(t3);                 \
  sd   t2, 24(t3);                 \
  li   t1, 0;                      \
  li   t2, 0;                      \
  li   cyc0, 0;                    \
  li   ins0, 0

/* End the test with a pass. Clobbers t5, t6. */
#define TEST_PASS        \
  li   t6, 1;            \
  la   t5, tohost;       \
  sd   t6, 0(t5);        \
  8: j 8b

/* End the test with failure code `code` (an immediate). Clobbers t5, t6. */
#define TEST_FAIL(code)            \
  li   t6, (((code) << 1) | 1);    \
  la   t5, tohost;                 \
  sd   t6, 0(t5);                  \
  8: j 8b

/* Fail with `code` unless register `reg` equals `val`. Clobbers t5, t6. */
#define CHECK(reg, val, code)      \
  li   t6, val;                    \
  beq  reg, t6, 9f;                \
  li   t5, code;                   \
  j    elm_fail;                   \
  9:

/* Fail with `code` unless registers `ra_` and `rb_` are equal. Clobbers t5. */
#define CHECK_REG(ra_, rb_, code)  \
  beq  ra_, rb_, 9f;               \
  li   t5, code;                   \
  j    elm_fail;                   \
  9:

#else /* C */

#include <stdint.h>

extern volatile uint64_t tohost;
extern volatile uint64_t fromhost;

static inline void elm_write_tohost(uint64_t code)
{
  tohost = (code << 1) | 1u;
  for (;;) {
  }
}

static inline void elm_pass(void) { elm_write_tohost(0); }
static inline void elm_fail(uint64_t code) { elm_write_tohost(code); }

#define ELM_CSR_READ(csr)                                        \
  ({                                                             \
    uint64_t v_;                                                 \
    __asm__ volatile("csrr %0, " #csr : "=r"(v_) : : "memory");  \
    v_;                                                          \
  })

/* Raw counter values at the start and the end of the measured part. */
static inline void elm_perf_store(uint64_t cyc0, uint64_t ins0, uint64_t cyc1, uint64_t ins1)
{
  volatile uint64_t *mbox = (volatile uint64_t *)ELM_PERF_ADDR;
  mbox[0] = cyc0;
  mbox[1] = ins0;
  mbox[2] = cyc1;
  mbox[3] = ins1;
}

#endif /* __ASSEMBLER__ */
#endif /* ELM_TEST_H */
