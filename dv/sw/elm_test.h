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
#define ELM_PERF_CYCLES_ADDR   0x60000080
#define ELM_PERF_INSTRET_ADDR  0x60000088
#define ELM_TRAP_FAIL_BASE     1000

#ifdef __ASSEMBLER__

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

static inline void elm_perf_store(uint64_t cycles, uint64_t instret)
{
  *(volatile uint64_t *)ELM_PERF_CYCLES_ADDR = cycles;
  *(volatile uint64_t *)ELM_PERF_INSTRET_ADDR = instret;
}

#endif /* __ASSEMBLER__ */
#endif /* ELM_TEST_H */
