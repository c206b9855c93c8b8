Bus interface unit
==================

Function
--------

``elm_biu`` (``rtl/biu/elm_biu.sv``) connects four clients to the one AXI4 master (128-bit
data, ``Cfg.AxiIds`` IDs: 16 in Application, 4 in Management): I-cache refill and prefetch,
D-cache refill, D-cache write-back and device accesses from the LSU. The AXI types are the
type parameters ``axi_req_t`` and ``axi_rsp_t`` with the fields of ``elm_axi_req_t`` and
``elm_axi_rsp_t``.

Submodules: ``elm_biu_arb`` (the bounded-priority grant with the age counters),
``elm_biu_req_chan`` (address channel payload, AR and AW skid registers, write-data FIFO and
W beat sequencer: the AR, AW and W channels of the master) and ``elm_biu_timers`` (response
timers and ID quarantine). ``elm_biu`` keeps the client eligibility (a free ID, room in the
channel buffers, not stopped), the ID pool and table, the registered R and B channels, the
routing of responses to the clients, the termination of expired IDs and the error events.

Request path
------------

A request is granted in the cycle it is presented (``*_req_ready_o`` depends on valid) when an
AXI ID is free and its channel has room: the AR skid register for reads, the AW skid register
and the write-data FIFO for writes. Priority: D-cache refill, I-cache, device, write-back. Each
client has a 3-bit age counter of the cycles it has waited (``elm_biu_arb``); a client at the
limit (7) is urgent; urgent clients go first and take turns in round-robin order among
themselves (a fixed order among urgent clients would starve the last one when IDs are scarce and
every client stays urgent), so no client waits more than a bounded time once eligible.

The granted request takes the lowest free ID and writes its ID table entry (flops): client,
client tag, operation, next beat row, beat count, error-recorded flag and address; the
response timers are in ``elm_biu_timers``. The AXI address is built in the same
cycle (``elm_biu_req_chan``) and leaves from a two-entry skid register (``elm_spill_reg``) in
the next cycle.

==============  ======  ======  =====  ==========  ==============
Operation       AxLEN   AxSIZE  Burst  AxCACHE     Address
==============  ======  ======  =====  ==========  ==============
``BiuRdLine``   3       4       WRAP   1111        critical row
``BiuWrLine``   3       4       INCR   1111        line aligned
``BiuRdWord``   0       size    INCR   0000        exact
``BiuWrWord``   0       size    INCR   0000        exact
==============  ======  ======  =====  ==========  ==============

AxPROT is {instr, 0 (secure), priv}; AxLOCK and AxQOS are 0. W beats leave from a two-entry
FIFO of whole writes in AW order: a line write sends ``wdata[511:0]`` row 0 first with WSTRB
all ones, a word write one beat with ``wdata[127:0]`` and ``wstrb``. Every AXI output comes
from a flop or from state: AR and AW from the skid registers, W from the FIFO head and a beat
counter, RREADY is constant high, BREADY is computed from registered state only.

Response path
-------------

R and B are registered on entry. In the next cycle the ID table entry of the registered beat
gives the client, the tag and the row index; the client's response port (``elm_biu_rsp_t``,
always accepted) shows the beat with ``tag``, ``beat`` (WRAP order: first beat at address
bits [5:4], then +1 modulo 4), ``last``, ``data`` and ``err``. R beats of different IDs may
interleave and return in any order. A write returns one response with ``last`` and ``err``.
The ID is freed with the last R beat or the B response. A registered B waits (BREADY low)
when the R beat of the same cycle goes to the same client, or when both carry an error (one
error event per cycle). Latency: the client sees a beat one cycle after it is on the AXI R
channel.

Errors
------

SLVERR becomes ``BusSlvErr`` and DECERR ``BusDecErr`` in ``err``. The first error of a
transaction raises ``err_o`` (``ErrSrcBusRead`` or ``ErrSrcBusWrite``, ``SevUncorrected``,
the request address, syndrome = the AXI response code). A write-back (client ``wb``) error
also pulses ``bus_err_irq_o``.

Response timers and ID quarantine
---------------------------------

``elm_biu_timers`` (``rtl/biu/elm_biu_timers.sv``) keeps one prescaled tick (every
``tick_div + 1`` cycles, ``bustimeout[31:16]``) and an 8-bit count per ID, cleared at the
grant and advanced on each tick while the ID is outstanding. An ID expires when its count
reaches ``timeout`` (``bustimeout[7:0]``; 0 = timers off, the reset value), so a transaction
ends between ``timeout - 1`` and ``timeout`` ticks after its grant. ``abandon`` from the
safe-state sequencer (drain limit reached) expires every outstanding ID at once, with the
timers on or off; ``stop`` grants nothing new.

One expired ID at a time is terminated: its client receives the responses it still expects,
each with ``BusTimeout``, one per cycle when the client has no real response in that cycle:
the missing beats of a line read (row order continued, ``last`` on the fourth), the one beat of
a word read, or the B of a write. So a lost read on a fetch or a load becomes a precise access
fault (the line is not filled), a lost write-back response the imprecise bus-error interrupt
(``bus_err_irq_o``), and a lost walker read (the walker reads through the D-cache refill
path) an access fault of the walk. After the last response ``err_to_o`` records it
(``ErrSrcTimeout``, ``SevUncorrected``, the request address, syndrome {operation, ID}).

From the expiry the ID is quarantined: it stays out of the free pool; its late R beats or B
are consumed (RREADY stays high) and discarded: no client response, no table update, no error
record. The late last beat or B releases the ID (once the termination is also over). A
reused client slot is therefore never touched by a late response, and the ID itself is not
reused while its response may still arrive. ``quiet_o`` is high when no ID is outstanding
except quarantined ones and nothing waits in the AR, AW and W buffers; ``idle_o`` when no ID
is outstanding at all, quarantined ones included, and nothing waits (the condition of a Debug
Module reset, debug chapter; its ``stop`` is ORed into the safety unit's).

Assertions
----------

AXI master (``elm_biu_req_chan``): AR, AW and W valid held and payload stable until ready;
WRAP only with length 3 and a 16-byte aligned address; AxSIZE at most 16 bytes; line writes
INCR and line aligned (no 4 KB crossing); no reserved burst type; WLAST on the fourth beat of
a line write; a request enters only a channel with room. Slave side (``elm_biu``): R and B
only for outstanding IDs of the right direction and within the configured IDs; RLAST on the
last beat of the burst. Arbitration: grant one-hot, only to an eligible client and matching
its index (``elm_biu_arb``), only to a requester; the allocated ID is free; client requests
held and stable until granted (``elm_biu``).

What was run
------------

Verilator ``-Wall`` and slang lint clean for both configurations, Yosys ``check -assert``
clean. A smoke test in the build folder (not committed) against a behavioral AXI slave with random
ready on every channel, random R interleaving and reordering across IDs, delayed and
reordered B responses and SLVERR/DECERR by address, with all four clients issuing random
traffic for 40,000 cycles: data, beat order, tags, errors, interrupt count, no ID reuse while
busy and completion of every transaction were checked in both configurations with assertions
on.

After the split into ``elm_biu_arb`` and ``elm_biu_req_chan``: lint clean (both
configurations), the unit tests ``biu.app``, ``biu.mgmt``, ``biu.app_bp``,
``biu_timers.app`` and ``biu_timers.mgmt`` and the top-level tests of both configurations
listed in the I-cache chapter passed; the mutant ``M19`` (the eligibility without the free-ID
condition, its line moved) is still killed by ``biu.mgmt`` (``dv/mutants/run_mutants.py`` with
``--select '^M19$'``).

Not built
---------

Exclusive accesses.
