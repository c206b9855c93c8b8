Test plan
=========

Verification is a module-based Verilator testbench (no UVM), written from this specification
and not from the RTL. Expected values come from Spike (the instruction-set reference, run on
the same ELF with the same memory map), from the transaction-level memory model of the
testbench, or from reference models written in the testbenches; never from the design.
``testbench.rst`` describes the environment; this chapter lists what is checked and how.
The README's known-issues list says which items are not yet built or not yet passing.

Method
------

* Top-level programs are built at test time with ``riscv64-unknown-elf-gcc`` from sources in
  ``dv/tests/cases/`` and run on both configurations. The commit monitor, bound to the commit
  unit, logs every retired instruction (privilege, PC, instruction, destination and value);
  the comparator checks it against Spike's ``--log-commits`` stream and fails on the first
  difference.
* Random programs come from a constrained-random generator on fixed, named seeds.
* The AXI slave BFM randomizes latency, reorders across IDs, interleaves R beats and
  back-pressures every channel; it injects SLVERR and DECERR by address range and can drop a
  response.
* Every run starts from random initial state of every flop (Verilator random reset) with the
  assertions on; a cycle watchdog fails a hung test. Reset under traffic re-runs a program
  after a reset asserted mid-run.

Features and tests
------------------

================================== ==========================================================
Feature                            Tests
================================== ==========================================================
Common cells                       ``common.*`` unit tests: FIFO (all depths, fall-through),
                                   spill register, round-robin fairness bound, age arbiter
                                   against a brute-force search, credit counter, SECDED (every
                                   single-bit position, random double errors), RAM wrapper
                                   and its ASAP7 macro view
Integer ISA                        ``isa_alu``, ``isa_branch``, ``isa_ldst``, ``isa_muldiv``,
                                   ``isa_rvc`` against Spike, both configurations
M-mode CSRs and traps              ``csr_trap``: mscratch, mtvec direct and vectored, ECALL,
                                   EBREAK, illegal instruction, mepc/mcause/mtval, MRET
Random integer streams             ``rand_<seed>``: ALU, RVC, branches, aliasing loads and
                                   stores, multiply/divide corners, CSR, traps
Front end                          prediction, redirect from every source, resume-buffer hit,
                                   RAS repair after a mispredict, RVC straddling a packet,
                                   I-cache miss and prefetch (front-end unit testbench)
Rename and checkpoints             checkpoint take and restore against a reference map model,
                                   free-list conservation, kill by mask under random traffic
                                   (rename unit testbench)
D-cache and MSHRs                  random loads and stores against a reference memory,
                                   merging, eviction with write-back, refill after write-back,
                                   random AXI latency and back-pressure (D-cache testbench)
BIU                                ID reuse, reordering, interleaving, error responses (BIU
                                   testbench)
Bus errors                         ``bus_err_fetch``, ``bus_err_load``,
                                   ``bus_err_load_dev_slv`` (precise access faults, compared
                                   with Spike), ``bus_err_wb`` (interrupt 16, self-checking)
Interrupts                         ``irq_timer``, ``irq_ext`` (testbench lines), and
                                   ``device_ld_irq`` (no interrupt while a device load is
                                   outstanding), self-checking
Misaligned accesses                ``isa_misaligned_row`` (inside a 16-byte row),
                                   ``isa_misaligned_cross`` (across a row, line or page),
                                   self-checking: Spike traps on misaligned accesses
Reset and back-pressure            ``reset_traffic``, ``reset_traffic_early`` (reset under
                                   traffic, then a full re-run); ``rand_7`` to ``rand_12``
                                   with 50 % back-pressure and with latency up to 40 cycles
F and D, FP side                   ``isa_fp`` (every F and D instruction, both formats,
                                   rounding modes, flags, NaN boxing), ``isa_fp_state`` (FS,
                                   SD, FS Off, reserved rounding modes, misa), ``rand_fp_1``
                                   to ``rand_fp_4`` (random F and D streams with corner
                                   operands, FP loads and stores, crossings to the integer
                                   file; two also under back-pressure and latency), compared
                                   with Spike including FP register writes
Sv39 MMU, PMP and PMA              ``mmu.app``, ``mmu.mgmt``: MMU with ITLB and DTLB against
                                   a reference translation model (random tables, superpages,
                                   permissions, A/D, PMP, the four SFENCE.VMA kinds, squashed
                                   accesses, parity); ``vm_basic``, ``kernel_sv39`` (also
                                   AMOs, LR/SC and lazy FP state; three AXI seeds),
                                   ``rand_vm_<seed>``, ``rand_vmp_<seed>`` (random
                                   permissions, SUM/MXR, MPRV/MPP, demand paging),
                                   ``vm_sfence_ad`` compared with Spike
Performance                        ``perf_sort_hash`` (IPC), ``perf_load_use``,
                                   ``perf_mispredict`` (with the branch-to-rename probe),
                                   ``perf_stream`` and ``perf_stream_mem30`` (bytes per cycle,
                                   30-cycle memory), ``perf_daxpy`` (cycles per element)
Array faults (safety)              ``safety.*.rf_ecc`` (register file: single-bit data and
                                   check-bit errors corrected by refetch, double-bit error
                                   as precise cause 19, records, uncorrected output latency
                                   measured, limit 16 cycles), ``safety.*.icache_par`` (I-cache
                                   tag and data parity, one and two bits, at a chosen set or
                                   any set), self-checking; ``safety.*.rf_inj_spike``,
                                   ``ic_inj_spike``, ``ic_dbl_spike`` (random programs with
                                   injections armed by the testbench, compared with Spike,
                                   corrected output required)
Lost responses (safety)            ``safety.*.timeout`` (lost load refill, instruction refill
                                   and write response: access faults and the bus-error
                                   interrupt within the programmed timeout, records),
                                   ``safety.*.timeout_late`` (the same responses arriving late
                                   while traffic continues), ``safety.*.wdog_safe`` (timers
                                   off: the watchdog raises fatal, safe state granted with no
                                   AXI transaction open, core clock gated)
================================== ==========================================================

Performance targets (Application configuration)
------------------------------------------------

=============================================== ==========
Measure                                         Target
=============================================== ==========
IPC, L1-resident integer sort-and-hash kernel   >= 1.6
Load-to-use                                     3 cycles
Branch resolution to correct-path rename        <= 8 cycles
Streaming loads, 30-cycle memory                >= 12 B/cycle
DAXPY, L1-resident, unrolled four times         <= 2.0 cycles per element
=============================================== ==========

Covergroups
-----------

* Queue occupancy: ROB, integer and memory issue queues, load and store queues, fetch queue
  (empty, low, high, full bins).
* Hazard pairs: producer class x consumer class (ALU, multiply, divide, load) at distances
  0 to 3; store-to-load forwarding (full, partial, two stores, unknown address).
* Trap causes: every exception cause and interrupt, per privilege.
* MSHR states: allocation, merge, full, refill beat order, refill after write-back.

Verification races
------------------

Each is a directed or targeted-random test once the features it needs are built:

* a snoop on a line whose refill has already forwarded to a younger load;
* a mispredict flush in the cycle of an ECC replay (``safety.*.ecc_race``: frequent
  register-file injections in a random program; the testbench counts the cycles of an ECC
  completion with a mispredict kill, cover ``c_ecc_mispredict``), and a walk completing for a
  squashed load;
* SFENCE.VMA during an A/D update (cover point of ``mmu.app`` and ``mmu.mgmt``, which also
  count walks completing for squashed loads; at the top level ``vm_sfence_ad``, whose MMU
  probe counts the cycles of an SFENCE.VMA with a walker's A-bit compare-and-swap in flight,
  ``COVER mmu_sfence_ad``, required above zero);
* a misaligned load forwarding from two stores and faulting on its second page;
* an interrupt while a device load is outstanding.
