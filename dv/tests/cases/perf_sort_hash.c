/*
 * perf_sort_hash.c - L1-resident integer kernel for IPC measurement.
 *
 * Four rounds of: fill a 1 KB array (128 x 64-bit) from a 64-bit LCG, Shell
 * sort it (unsigned ascending), check the order, and fold an FNV-1a style
 * hash of the sorted words into a running total.  The total is compared with
 * a constant computed by an independent host model of the same algorithm.
 * mcycle and minstret are read around the kernel and the raw values stored
 * in the performance mailbox (ELM_PERF_ADDR) for the testbench's IPC
 * report.
 */
#include <stdint.h>

#include "elm_test.h"

#define N_WORDS 128u
#define N_ROUNDS 4u
#define LCG_MUL 6364136223846793005ull
#define LCG_ADD 1442695040888963407ull
#define FNV_PRIME 0x100000001b3ull
#define FNV_BASIS 0xcbf29ce484222325ull
#define EXPECTED_TOTAL 0xe46ea2f2cf91baecull

static uint64_t arr[N_WORDS];

static uint64_t lcg_state;

static uint64_t lcg_next(void)
{
  lcg_state = lcg_state * LCG_MUL + LCG_ADD;
  return lcg_state ^ (lcg_state >> 29);
}

static void shell_sort(uint64_t *a, unsigned n)
{
  static const unsigned gaps[] = {57u, 23u, 10u, 4u, 1u};
  for (unsigned g = 0; g < sizeof(gaps) / sizeof(gaps[0]); g++) {
    unsigned gap = gaps[g];
    for (unsigned i = gap; i < n; i++) {
      uint64_t v = a[i];
      unsigned j = i;
      while (j >= gap && a[j - gap] > v) {
        a[j] = a[j - gap];
        j -= gap;
      }
      a[j] = v;
    }
  }
}

static uint64_t hash_words(const uint64_t *a, unsigned n)
{
  uint64_t h = FNV_BASIS;
  for (unsigned i = 0; i < n; i++) {
    h ^= a[i];
    h *= FNV_PRIME;
    h ^= h >> 32;
  }
  return h;
}

int main(void)
{
  uint64_t total = 0;
  lcg_state = 0x9e3779b97f4a7c15ull;
  uint64_t c0 = ELM_CSR_READ(mcycle);
  uint64_t i0 = ELM_CSR_READ(minstret);
  for (unsigned r = 0; r < N_ROUNDS; r++) {
    for (unsigned i = 0; i < N_WORDS; i++) {
      arr[i] = lcg_next();
    }
    shell_sort(arr, N_WORDS);
    for (unsigned i = 1; i < N_WORDS; i++) {
      if (arr[i - 1] > arr[i]) {
        return 1;
      }
    }
    total = total * 31u + hash_words(arr, N_WORDS);
  }
  uint64_t c1 = ELM_CSR_READ(mcycle);
  uint64_t i1 = ELM_CSR_READ(minstret);
  elm_perf_store(c0, i0, c1, i1);
  return total == EXPECTED_TOTAL ? 0 : 2;
}
