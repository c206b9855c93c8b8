Unit testbenches of the memory system
=====================================

The bus interface unit and the L1 data cache have testbenches of their own. Both are written
from the unit interfaces and integration chapters and the units' own chapters; every expected
value comes from a reference model in the testbench, never from the design. Both build with
``verilator --binary --timing --assert --x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` on fixed seeds; each prints ``PASS <top>`` or ``FAIL <top>:
reason`` and a watchdog fails a hang. Build folders are under ``$(BUILD)/unit/``.

The load-store unit's testbench (``dv/unit/lsu/``: ``lsu.app``, ``lsu.mgmt`` and their runs
with misses, snoops, device accesses and atomics) is described in the load-store unit
chapter, section Unit testbench; it follows the same conventions.

How to run, from the repository root::

  make -f dv/unit/biu/tests.mk BUILD=build/unitv2 VERILATOR=verilator run-biu-unit
  make -f dv/unit/dcache/tests.mk BUILD=build/unitv2 VERILATOR=verilator run-dcache-unit
  make -f dv/unit/dcache/tests.mk BUILD=build/unitv2 VERILATOR=verilator run-tb_elm_dcache_app

Bus interface unit (``dv/unit/biu/``)
-------------------------------------

Files: ``tb_elm_biu.sv`` (top: drivers, reference memory, checks), ``tb_elm_biu_axi_mon.sv``
(AXI protocol monitor) and ``tests.mk``. The AXI slave is ``dv/bfm/elm_axi_mem_bfm.sv``.

================== ======= =========================================================
Test               CfgSel  AXI model settings
================== ======= =========================================================
tb_elm_biu_app     0       latency 1-24, back-pressure 25 %, R/B gaps 20 %, reorder,
                           interleave; seed 1
tb_elm_biu_mgmt    1       as above, 4 IDs; seed 2
tb_elm_biu_app_bp  0       latency 8-40, back-pressure 60 %, gaps 40 %, whole bursts;
                           seed 3
================== ======= =========================================================

Stimulus, 20,000 cycles of traffic and a drain of at most 5,000:

* I-cache and D-cache clients: ``BiuRdLine`` with a random critical row (``instr`` set for the
  I-cache, random ``priv``). Write-back client: ``BiuWrLine`` of random lines with random data.
  Device client: ``BiuRdWord`` and ``BiuWrWord`` of 1, 2, 4 or 8 bytes, naturally aligned, exact
  strobes, data in its byte lanes. Each request takes a random free tag of its client (16 per
  client); a request is held with a stable payload until ready.
* Address map: 128 main-memory lines at 0x8000_0000, 16 lines at 0x1_0000_0000 (DECERR: outside
  the memory model's map), 64 device rows at 0x7FFF_FC00. The memory model's SLVERR and DECERR
  ranges are plusargs (``tests.mk``: SLVERR on [0x7FFF_FF00, 0x8000_0400), DECERR on
  [0x7FFF_FC00, 0x7FFF_FC80)); the testbench reads the same plusargs and fails without them.
* The model and the reference are preloaded with random rows. A line or device row is never
  read and written by overlapping requests, so every read's value is known exactly.

Checks:

* Reference model: each response carries a tag of a granted request of that client; line
  reads get four beats, critical row first, ``beat`` = row index, ``last`` on the fourth, data
  of the reference; word reads the bytes of their size; writes one response with ``last``;
  ``err`` is ``BusSlvErr`` / ``BusDecErr`` / ``BusOkay`` from the address. Writes update the
  reference at their response (okay only). No request may stay without its responses.
* AXI side, from the grants: AR and AW leave in grant order (the skid registers are in order)
  with the address, length, size, burst, AxCACHE and AxPROT of the specification's table; W
  beats in grant order with the line rows (row 0 first, all strobes) or the word's data and
  strobes; every R beat reaches its client, with its tag, data and error, in the cycle after
  the AXI handshake (registered on entry, shown in the next cycle); every B reaches its
  client later, in B order per client.
* Error events: one ``err_o`` per transaction with an error (``ErrSrcBusRead`` or
  ``ErrSrcBusWrite``, ``SevUncorrected``, request address, syndrome = response code);
  ``bus_err_irq_o`` pulses once per write-back error (running count within one pulse, equal
  at the end).
* Arbitration: one grant per cycle, only to a requester. An age model per client (cycles
  waited, saturating at 7) checks the order among clients of the same direction (reads: D-cache,
  I-cache, device reads; writes: device writes, write-back), whose eligibility is the same: an
  urgent client is never passed by a non-urgent one, and within urgent or non-urgent clients
  the specified priority holds. Bound: no request waits more than 200 cycles for its grant.
* IDs: below ``Cfg.AxiIds``; an ID is never allocated while outstanding (AR until the last R
  beat, AW until B); R and B only for outstanding IDs of the right direction; every ID is
  allocated at least twice (reuse after completion).
* Protocol monitor: AR, AW, W valid held until ready with a stable payload; RREADY high; no X
  on valids and readies; no FIXED or reserved burst; WRAP only with length 3 at a 16-byte
  address; line INCR bursts line aligned; RLAST and WLAST on the last beat. The memory model's
  own protocol errors also fail the test.
* Every client must have seen okay, SLVERR and DECERR responses (the error paths ran).

Not checked: reset under traffic; the response timers and timeouts (not built); exclusive
accesses; the exact choice of the lowest free ID; arbitration between a read and a write
client (their eligibility differs by channel room, which is internal); AxPROT/AxCACHE beyond
the table.

L1 data cache (``dv/unit/dcache/``)
-----------------------------------

Files: ``tb_elm_dcache.sv`` (top: drivers, BIU responders, snoop driver, reference model,
checks) and ``tests.mk``.

==================== ======= ========
Test                 CfgSel  Seed
==================== ======= ========
tb_elm_dcache_app    0       1
tb_elm_dcache_mgmt   1       2
tb_elm_dcache_app_s2 0       3
==================== ======= ========

Stimulus, 20,000 cycles in segments of 2,500 cycles, each followed by a quiescent snoop phase:

* Address range: 4 sets (0, 1, 37, 63) x 16 tags of main memory, 64 lines, so evictions and
  write-backs are frequent in both configurations.
* Loads on every pipe with the contract's timing: ``ld_req_i`` in M0 with ``vidx`` =
  address bits [11:0], ``ld_tag_i`` two cycles later with the address, ``cacheable`` = 1 and a
  random ``ldq_idx``; the response is checked in that cycle. 4 % of loads are killed in M2
  (``ld_tag_i.valid`` low). Nacked loads are replayed. 30 % of pipe 1's loads have
  ``oldest`` set.
* Committed stores of 1 to 8 contiguous bytes anywhere in a row (``paddr`` is the row address,
  data in its byte lanes, ``be``), held until ready.
* Refill responder: random ready; first beat 2-30 cycles after the request, then 1-3 cycles
  apart; beats critical row first; one beat per cycle chosen at random among the MSHRs with a
  beat due; 5 % of refills carry SLVERR on every beat, only where no store to the line can be
  waiting (the chapter drops such stores) and with stores to that line held off meanwhile.
* Write-back responder: random ready, response 3-60 cycles after the request, always okay.
* Snoop driver: during traffic, clean and clean-and-invalidate snoops on random lines (2 % of
  idle cycles); in each quiescent phase 24 to 48 snoops of any op, half of them on lines the
  model holds dirty, some repeated on the same line; CR and CD readies random. I-cache
  invalidation port ready random.

Reference model: the memory image (the L2) is updated by each write-back at its response and
by each snoop's CD data when the last beat is taken; the architectural memory is updated by
each accepted store; every value a row has had is kept.

Checks:

* Every load in M2 gets exactly one of ``hit``, ``miss_ok``, ``nack``; none without a load;
  no ECC flag and no ``err_o`` event (no fault is injected).
* A hit returns the architectural row (the chapter nacks loads to rows in the merge buffer, so
  every accepted store is included; a store taken in the load's M2 cycle may or may not be).
* A ``miss_ok`` load is completed by the first later ``refill_o`` beat of its MSHR and bank,
  with the architectural row of its M2 cycle, or with ``err`` when its refill had a bus error;
  it must complete within 3,000 cycles. A load nacked 400 times fails.
* Bank arbitration: a pipe-0 load whose bank pipe 1's ``oldest`` load takes in another set
  (same bits [5:4], other bits [11:6]) is nacked; at least one such clash must occur
  (``dcache.app``: 441).
* ``refill_o`` repeats each BIU beat (MSHR = tag, beat, data, err) within four cycles; the
  ``mshr_id`` of a ``miss_ok`` must be the MSHR of that line.
* Refill requests: ``BiuRdLine`` at a row of the range, tag a free MSHR, one per line at a time
  (MSHR merge), and never while the line's write-back is presented or not yet answered
  (refill after write-back). Write-backs: ``BiuWrLine``, line aligned, tag a free entry, one per
  line at a time, never for a line under refill, every row a value the row has had.
* A line whose refill had a bus error is not filled: no hit on it until a later refill.
* ``st_idle_o`` is low in the cycle after a store is taken and goes high when the cache drains
  (quiescence within 4,000 cycles).
* Snoops: one CR per AC, in order (one snoop at a time), no CR or CD without it; ``hit`` low
  implies ``dirty`` and ``data_follows`` low; ``data_follows`` = ``dirty`` for the cleaning
  ops, low for invalidate; four CD beats with ``last`` on the fourth; one I-cache invalidation
  with the line before the CR of an invalidating op, none for clean. CD rows are values the row
  has had; while the cache is quiescent they equal the model exactly, a CR without ``dirty``
  requires the memory image to equal the model, a line known absent (reset, or invalidated and
  not accessed since) must miss, a line cleaned in the same phase must hit clean, and an
  invalidating snoop that hits pulses ``lsu_snoop_valid_o`` with the line. An invalidate that
  discards dirty data returns the model's line to the memory image.
* Final image: after the last segment the cache is drained, every line is cleaned and
  invalidated by snoops, then invalidated again (every line must miss); the memory image must
  equal the architectural memory.
* Each scenario must have occurred: hits, misses, merges, nacks, write-backs, error refills
  and misses after them, misses on a line whose write-back was not yet answered, CD data,
  absent and clean snoop hits.

Not checked: ECC and tag-parity faults and their repair (no fault injection into the arrays);
write-back bus errors; non-cacheable loads; ``err_o`` for dropped stores (the testbench avoids
dropping them); invalidating snoops while traffic runs (an invalidate during traffic discards
data the model cannot place); the exact bank-conflict and nack reasons; throughput;
``lsu_snoop_valid_o`` on evictions; reset under traffic.
