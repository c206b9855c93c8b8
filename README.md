# Elmwood core

Elmwood is an out-of-order RV64GC application core in hand-written SystemVerilog for the
compute chiplet of an automotive multi-die package: four-wide decode, rename and commit, a
96-entry reorder buffer, non-blocking 32 KB L1 caches, one 128-bit AXI4 master with a snoop
channel from the cluster L2, and end-to-end fault detection and reporting. Reference flow:
ASAP7, core clock 400 MHz, safety reference clock 100 MHz.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
            +-------------------------------------------------------------+
  boot ---->| FRONT END  F0-F3: gshare, BTB, RAS, resume buffer, FQ      |
            |     |  I-CACHE 32K 4-way  + ITLB                          |
            |     v                                                     |
            | D0 realign/RVC/decode -> D1 rename (checkpoints) -> D2    |
            |     | dispatch: ROB, int IQ, mem IQ, LDQ/STQ              |
            |     v                                                     |
            | INT: ALU0/branch/CSR, ALU1/mul/div     MEM: 2 address     |
            |      integer RF with SECDED                 pipes, LSU    |
            |     |                                       |             |
            | ROB -> COMMIT/CSR/traps          D-CACHE 32K 8-way, MSHRs  |
            |                                  write-back buffer, snoop  |
            |                         BIU: ID pool, arbitration         |
            +-------------------------------------------------------------+
                                   | AXI4 128-bit     ^ snoop AC/CR/CD
```

## Configurations

| | Application (`elm_core_app`) | Management (`elm_core_mgmt`) |
|---|---|---|
| decode / commit width | 4 / 4 | 2 / 2 |
| ROB | 96 | 32 |
| physical registers int / FP | 128 / 128 | 48 / 40 |
| checkpoints | 8 | 4 |
| issue queues int / mem / FP | 24 / 24 / 16 | 8 / 8 / 8 |
| ALUs / address pipes | 2 / 2 | 1 / 1 |
| load / store queue | 32 / 24 | 8 / 8 |
| I-cache, D-cache | 32 KB 4-way, 32 KB 8-way | 8 KB 2-way, 8 KB 2-way |
| MSHRs / write-back buffer | 8 / 4 | 2 / 2 |
| AXI IDs | 16 | 4 |

Both are values of the one configuration struct `elm_pkg::elm_cfg_t`
(`ElmCfgApplication`, `ElmCfgManagement`).

## Features

Only what works is listed here; everything else is in the known-issues list.

- Shared definitions (`rtl/pkg`), common cells with SVA (`rtl/common`): FIFO, spill register,
  round-robin and age arbiters, leading-zero count, population count, one-hot mux, credit
  counter, synchronizers, reset synchronizer, clock gate, RAM wrappers with an ASAP7 macro
  tiling view, SECDED (72,64), parity.

## Measured results

No figure has been measured yet.

## Known issues

Each line is a feature not yet built, a failing test or a missed target, with its reason.

- The safety unit is not built: `fault_*_o` and `safe_state_req_o` are tied to 0 and the
  error events, acknowledges and the reference clock are not consumed.

## Build and test

Requirements: Verilator 5.052, slang, Verible, Yosys with `read_slang`, Python 3.11, and the
Debian packages `gcc-riscv64-unknown-elf`, `binutils-riscv64-unknown-elf`,
`picolibc-riscv64-unknown-elf` and the PyPI package `spike` (installed by `.ci/run`).

The test command:

```
make lint elab test
```

- `make lint`: Verilator `-Wall` and slang on both configurations, Verible format check.
- `make elab`: Yosys elaboration of both configurations; fails on a latch (other than the
  clock gate's), a combinational loop, an undriven or a multiply driven net.
- `make test`: every self-checking test listed in `dv/suite/tests.txt`; prints one line per
  test and `N passed, N failed`. A failing test named in the known-issues list as
  `test:<name>` does not fail the run.
