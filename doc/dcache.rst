L1 data cache
=============

``elm_dcache`` (``rtl/dcache/``) is the L1 data cache: virtually indexed, physically tagged,
4 KB per way (the index, address bits [11:6], is untranslated, so there are no synonyms),
64-byte lines, write-back and write-allocate, line states Invalid, Clean (unique) and Dirty.

Structures
----------

=============================== ======================= =======================
Structure                       Application             Management
=============================== ======================= =======================
Capacity, ways, sets            32 KB, 8, 64            8 KB, 2, 64
Load pipes                      2                       1
Data macros (64 x 144)          4 banks x 8 ways        4 banks x 2 ways
Tag array (flops)               64 x 8 x 47 bits        64 x 2 x 47 bits
MSHRs (line buffer each)        8                       2
Fill line buffer (lines)        1                       1
Write-back buffer (lines)       4                       2
Store merge buffer (rows)       4                       2
=============================== ======================= =======================

* Data: ``elm_dcache_data``, four banks by address bits [5:4], each bank one ``elm_ram_1p`` of
  64 rows x 144 bits per way (16 bytes plus eight SECDED check bits per 8 bytes, Hsiao
  (72,64) from ``elm_secded_72_64_enc``/``_dec``). The macros have no write mask: every write
  writes a whole encoded row.
* Tags: ``elm_dcache_tags``, flops (under 4096 bits per way): physical tag [55:12], two state
  bits (Invalid 00, Clean 01, Dirty 11) and even parity over both. Reset clears the array.
  One read port per load pipe, one for the controller, one write port. Replacement: the first
  invalid way, else a round-robin pointer per set advanced at every fill.
* ``elm_dcache_mshr``: one entry per line being refilled (line address, critical row, request
  sent, beats received, bus error, 64-byte line buffer), and the fill line buffer (FLB: line
  address, the identifier of the MSHR it came from, bus error, fill started, 64 bytes). At its
  last beat a line moves from its MSHR into the FLB (the last beat bypasses the MSHR's
  buffer) and the MSHR is free in the next cycle; while the FLB holds an unfinished fill, an
  MSHR with all its beats keeps them and moves at the edge where the FLB is freed. An MSHR is
  therefore held from allocation to its last beat, and the controller fills from the FLB.
* ``elm_dcache_wbbuf``: dirty victim lines waiting for or in their ``BiuWrLine``.
* ``elm_dcache_merge``: committed stores, one 16-byte row per entry.
* ``elm_dcache_pipe``: the load pipeline and the arrays: ``elm_dcache_ldpipe`` (the M0 and M1
  stages: data-bank arbitration, the multiplexing of load reads into the controller's
  data-array requests, the M2 registers and the write history), ``elm_dcache_data``,
  ``elm_dcache_tags``, ``elm_dcache_inj`` (fault injection, section Fault injection) and
  ``elm_dcache_m2`` (the M2 stage of all pipes: one ``elm_dcache_lookup`` per pipe for the
  hit logic, then the response, the MSHR allocation requests, the error events, the repair
  request and the prefetcher's training).
* ``elm_dcache_ctrl``: the maintenance controller: every array access that is not a load.
  It instantiates ``elm_dcache_opsel`` (the operation choice of the Idle cycle, the set and
  tag of the controller's tag read, and the store L stage's results and MSHR allocation),
  ``elm_dcache_tagport`` (the controller tag lookup, the victim choice, the tag write of
  the cycle, the snoop answer), ``elm_dcache_line`` (the line sequencer: states V0, V1, V2,
  FW, X, W, the line register, the data-array requests and the shared SECDED decoders and
  encoders), ``elm_dcache_rmw`` (the store read-modify-write pipeline, stages R, D1, D2, W;
  it uses the line module's decoder and encoder of bank 0 in D2 and W),
  ``elm_dcache_repair`` (the repair slot) and ``elm_dcache_err`` (the controller's error
  event).
* ``elm_dcache_snoop``: the AC/CR/CD channel and the I-cache invalidation port.
* ``elm_dcache_prefetch``: the stride prefetcher (section Stride prefetcher);
  ``elm_dcache_atomic``: the atomic ports.

Load pipeline
-------------

M0 and M1 are in ``elm_dcache_ldpipe``; M2 is ``elm_dcache_m2`` with one
``elm_dcache_lookup`` per pipe (both inside ``elm_dcache_pipe``).

M0
  The LSU sends ``vidx`` from the address adder and ``oldest`` (below); ``valid`` carries no kill of its cycle (a
  load dropped since is told by ``ld_tag_i.valid`` low in M2, section Kill and flush). Bank
  arbitration per bank: the controller (its requests come from registers) wins and the load
  is nacked; two loads to the bank in the same set share the read; in different sets (bank
  conflict) pipe 0's load wins and pipe 1's is nacked, unless pipe 1's load has ``oldest``
  set: then pipe 1's wins and pipe 0's is nacked. ``oldest`` comes from a register of the LSU
  pipe: the load was injected as the load-queue head, which the load at the ROB head is, so
  that no younger load keeps the head load out (a younger load that waits for the head, such
  as one whose page needs A set, would otherwise meet it in every replay). The bank is read
  in all ways. The macros see few levels after the load index: a bank's row address is pipe
  0's set when pipe 0 has a load to the bank and pipe 1 has no ``oldest`` load to it, else
  pipe 1's, and the controller's registered row when the controller uses the bank (two
  multiplexers, their selects from ``valid``, the bank bits [5:4] and pipe 1's ``oldest``);
  a macro's enable is the OR of its own controller enable flop and the bank's load read
  (``valid``, the bank bits and the controller's registered bank use, no set compare: the
  load that loses the bank leaves the read to the winner's set); the write enable and the
  write data come from the controller alone.
M1
  The macros deliver the rows; the bank's rows are selected per pipe. The tags of the set are
  read from the flops with the registered index. Per way, still in M1: the entry's state and
  parity are checked (live: valid state and good parity; dirty; the first way with a parity
  error, one-hot) and the row is decoded by two SECDED decoders (corrected 16 bytes, the two
  syndromes, a single-error and a double-error flag). The tags, the way flags and the decoded
  rows are registered into M2. The physical address is not needed for any of it (the set
  and bank come from the untranslated index), so the decode is off the M2 path.
M2
  ``elm_dcache_lookup`` compares all ways against ``ld_tag_i.paddr[55:12]`` (a way hits when
  its tag is equal and it is live) and selects the hit way's corrected row, syndromes and
  error flags (one-hot AND-OR): the physical tag drives only the compare and this select.
  In parallel the MSHRs are searched for the line, the merge buffer for the set and bank, and
  the write history for the set and bank. The response is combinational:

  * ``hit``: the line is in the cache (ECC-corrected row), or an MSHR holds the line and the
    beat of this bank is already in its line buffer (row from the line buffer).
  * ``miss_ok`` with ``mshr_id``: an MSHR holds the line and the beat has not arrived (merge),
    or a new MSHR is allocated (cacheable loads only). A second pipe missing on the line pipe 0
    allocates in the same cycle merges into it.
  * ``nack``: bank conflict or bank taken in M0; the row or its tag was written in the previous
    cycle (write history: the data read in M0 may predate that write); the row is held in the
    merge buffer; a tag parity error in the set; a double ECC error in a clean line; the MSHR
    of the line has a bus error or has started its fill (its line buffer lacks merged stores);
    MSHRs full.
  * a non-cacheable miss gets neither ``miss_ok`` nor ``nack``.

  The flags are flat (each the AND of ``ld_tag_i.valid``, the nack causes and one lookup
  result) and the MSHR grant of a new miss is one AND and one multiplexer after the request:
  the MSHRs rank their free entries from registers and a load port takes the entry whose
  rank is the number of lower load ports that request. ``data`` is the hit way's row (zero
  without a hit way) or else the line buffer's row, and ``mshr_id`` the looked-up or granted
  MSHR, neither gated by the flags: the LSU reads ``data`` only with ``hit`` and ``mshr_id``
  only with ``miss_ok``. What remains on the response path, from ``ld_tag_i`` (the LSU's
  translation of M2): the physical tag compare against the eight ways (44 bits), the MSHR
  lookup on the line (50 bits against eight entries and the fill line buffer), the 8-to-1
  one-hot row select (128 bits) and, for a new miss, the grant; ``ld_tag_i.valid`` gates every
  flag in the last level. A registered response would add a cycle to the load-to-use latency
  (3 cycles, M2 being the cycle of the data).

Refill beats arrive from the BIU in cycle t, are written into the line buffer and broadcast on
``refill_o`` in t+1. A load told ``miss_ok`` in cycle t therefore always sees its beat on
``refill_o`` in t+1 or later; a load reaching M2 in t+1 or later is answered from the line
buffer.

Store merge buffer
------------------

Committed stores are taken one per cycle (``st_valid_i``/``st_ready_o``). A store to the row of
a waiting entry merges its bytes into it; a store to a row that is in the RMW pipeline waits
(``st_ready_o`` low); otherwise it takes a free entry. ``st_ready_o`` is also low in the cycle a
fill takes the merge-buffer stores of its line. Entries hold distinct rows, so they may reach
the array in any order (the RISC-V weak memory model allows it; a FENCE waits for
``st_idle_o``). The D-cache does not forward from the merge buffer: a load whose set and bank
equal an entry's is nacked until the row is written (one more cycle through the write
history). ``st_idle_o`` is high when the merge buffer is empty and no fill holds merged stores.

Maintenance controller
----------------------

Data-array requests: the controller's requests to the four banks (bank use, write enable,
one enable per macro of each bank and way, row) are registers loaded with the request of the
next cycle, built from the values the line sequencer and the RMW stages take at the edge
(the sequencer's next state with the way and set of the operation picked in the Idle cycle;
R as it enters, W from D2 with its decode: no write for a clean line's double error nor for
a scrub without a single error). No decode of the RMW stages or of the state lies between a
register and a macro enable, and no RMW write valid reaches the load pipes' bank arbitration
in its cycle. The write data stays combinational from registers (the encoders of the line
register and of the W row). An assertion compares the registered request with the one
computed from the registers of the cycle in every cycle.

One operation at a time, in priority order: snoop, fill, repair, atomic lookup, store
read-modify-write, prefetch lookup (the first lookup of an atomic after the fill of its line
goes before the snoop and the fill: section Atomic forward progress). A non-store operation starts only when the RMW pipeline
is empty, and no store enters the pipeline while a higher operation waits. Every operation
takes a fixed number of cycles (at most five outside the Idle cycle, checked by an
assertion); none waits on an AXI response.

Fill
  The line comes from the FLB. Pick cycle: the FLB's line with the merge-buffer stores of the
  line applied is registered (the merged entries are freed; the line will be Dirty if any
  store merged), the victim way is chosen. A dirty victim waits for a free write-back entry
  and is read (V0 read of all four banks of the victim way, V1 way select, V2 SECDED decode
  into the write-back buffer). FW: the line is encoded and written to the four banks of the
  victim way in one cycle, the tag is written, the FLB is freed and Wait entries of the merge
  buffer on the FLB's MSHR identifier return to Pend. Lookups see the FLB as an MSHR with all
  beats under that identifier; loads are served from it until the pick, nacked after it. The
  identifier may already hold another line by then (the MSHR was freed at the last beat): a
  merge-buffer entry or an atomic woken by the FLB's free for another line looks up again
  and waits again (an atomic takes a bus error only for its own line), and a load waiting on
  an identifier has had all beats of the old line before the identifier could be reused.
  Loads to any bank are nacked in V0 and FW. A refill with a bus error is
  not filled: the FLB is freed at once; merge-buffer entries (committed stores) of that line
  go back to Pend, are marked retried and allocate a new refill at their next L stage
  (``ErrSrcBusRead``, corrected). An entry that is already marked retried when a refill of
  its line fails again is dropped (``ErrSrcBusRead``, uncorrected); a new entry starts
  unmarked. So each entry retries at most once and the buffer cannot hold the line forever.
Store RMW pipeline (one row per cycle; L in ``elm_dcache_ctrl``, R to W in ``elm_dcache_rmw``)
  L: pick a Pend entry (round robin), look up its line in the tags. A hit goes on; a miss
  merges into the MSHR of the line or allocates one (write-allocate; the store port allocates
  only in a cycle without a load allocation) and the entry waits (Wait); MSHRs full: retry.
  R: read the row of the hit way. D1: register it. D2: decode, merge the store bytes. W: encode,
  write the row, write the tag Dirty, free the entry. An R never meets a W in the same bank
  (checked at L). The line state carried from L counts as Dirty when the tag says Dirty or an
  older store in R, D1, D2 or W has the same set and way (the tag flops show its Dirty only
  after its W). A double error in a line that is clean by that rule at W invalidates it instead
  and sends
  every entry in the pipeline back to Pend (they will miss and refill). A double error in a
  dirty line at W writes the merged row with the unmerged word poisoned (two check bits
  inverted) so the error stays visible, and is reported uncorrected.
Repair
  From M2 (pipe 0 first, one slot): a single error scrubs the row (an RMW without store bytes
  that writes back the corrected row); a double error in a clean line, or a tag parity error,
  invalidates the way if it still fails parity, or still holds the reported tag and is clean.
  The repair runs with the RMW pipeline empty, so the tag read is current: a store that made
  the line Dirty since the report keeps it (invalidating would lose the store); for a double
  error the data is then lost and reported (``ErrSrcDcData``, uncorrected). A tag parity
  error found by the store lookup also posts an invalidation.
Snoop
  Probe cycle: a write-back buffer hit is answered with that entry's data (dirty, data follows
  for cleaning ops) and the write is dropped if not yet sent; a tag hit updates the state in
  the same cycle (invalidate: Invalid; clean: Clean; clean-and-invalidate: Invalid) and, for a
  dirty line and a cleaning op, the line is read through V0-V2 and sent on CD.

Atomic operation
  Lookup in an Idle cycle, after a repair and before the stores, once no merge-buffer entry
  holds a store to the operation's set and bank (those are written first) and the RMW
  pipeline is empty. A hit reads the line through V0-V2 (all four banks, SECDED-corrected);
  X: ``elm_dcache_atomic`` computes the new dword (AMO ALU, SC reservation check, CAS compare)
  and it is merged into the line register; W (only when something changed or a single error
  was corrected): the four banks of the way are written and the tag is set Dirty. A miss
  merges into the line's MSHR or allocates one through the store's allocation port and the
  operation looks again after that MSHR is freed (a refill bus error answers ``bus_err``).
  The lookup after a fill of its line comes before any snoop (section Atomic forward
  progress).

Evictions, repair invalidations, invalidating snoops and atomic invalidations pulse
``lsu_snoop_valid_o`` with the line (same-address load ordering in the LSU; the D-cache's
own LR reservation also listens to it).

Atomic ports
------------

``elm_dcache_atomic`` serves two valid/ready ports with ``elm_dca_req_t`` /
``elm_dca_rsp_t``: port 0 (``DcaPortLsu``) from the LSU for LR, SC and AMOs at the ROB head,
port 1 (``DcaPortMmu``) from the MMU walkers for PTE reads (``DcaRead``) and A/D updates
(``DcaCas``). One operation at a time, the two ports taken in turn; one response per accepted
request, registered, in order, always accepted by the client. Requests are naturally aligned
4- or 8-byte accesses (checked by an assertion; the LSU raises the misaligned exception).

=============  ==============================================================================
Op             Effect (``rdata`` is the value before the operation; words sign-extended)
=============  ==============================================================================
``DcaRead``    read; no reservation, no write
``DcaLr``      read; set the reservation on the line
``DcaSc``      write ``wdata`` when the reservation holds (``fail`` = 0), else ``fail`` = 1;
               the reservation is cleared either way; an SC without a reservation is answered
               at once without a lookup
``DcaAmo``     write ``f(mem, wdata)`` for every AMO funct5: swap, add, xor, and, or, min, max,
               minu, maxu; for words the operation is on 32 bits
``DcaCas``     write ``wdata`` when memory equals ``cmp`` (8 or 4 bytes), else ``fail`` = 1
=============  ==============================================================================

The line is present in the cache (hence unique) for the whole read-modify-write: snoops wait
only while the controller runs the operation (lookup, V0, V1, V2, X, W: six cycles), never on
an AXI response. The operation's refill, if it missed, happens before, with snoops free to run
except for the bounded fill hold below.
A dirty line with an uncorrectable error answers ``ecc_err`` (nothing written; cause 19 in the
LSU); a clean one is invalidated and the operation refills it. A trap pulses
``resv_clear_i``.

Reservation: one line address. Lost on an SC, on ``resv_clear_i`` (in the SC's X cycle it
makes the SC fail; an SC whose lookup is in the cycle of the pulse is not answered at once
but reads its line and fails in X: the lookup's early failure uses only registers, so
``resv_clear_i`` reaches no output in its cycle), on a new LR elsewhere, and when the line is invalidated by a snoop
(invalidate or clean-and-invalidate), evicted, or invalidated by a repair. A clean snoop
keeps it. Forward progress: for ``ResvHoldCycles`` = 128 cycles after an LR (a parameter of
``elm_dcache_atomic``) a snoop to the reserved line is held before the controller applies it
(the snoop channel then waits, and the next AC with it), so that a constrained LR/SC loop
of the ISA's kind (at most 16 instructions, the store buffer drained before the SC) reaches
its SC. The bound makes the wait finite whatever the core does; an SC that comes later fails
if the snoop invalidated the line meanwhile.

Atomic forward progress
-----------------------

An atomic (port 0 or 1) that misses waits on its line's MSHR. Without a rule, an invalidating
snoop of that line in every refill window starves it: a snoop that arrives while the refill
read is out drops the refill after its last beat (table of section Snoop channel), and the
atomic allocates again. Nothing bounded the repeats: in ``mgmt.coh_amo_progress`` (below,
before this rule) the first AMO's line took 1,439 invalidating snoops from cycle 87,560 to
the watchdog at 160,000, each dropping the refill after its last beat, with no fill of the
line. A snoop that waited for a fill would likewise be applied in the next Idle cycle,
before the atomic's lookup (priority order), and the lookup would miss again. Two rules in
``elm_dcache_atomic`` and the controller give the atomic its line once per refill:

* Fill hold: an invalidating snoop (invalidate, clean-and-invalidate) of the line whose sent
  refill read the atomic waits on (state AWait) is held back from the controller, as the LR
  hold is, until the fill frees the MSHR; the cycles before the last beat are R responses
  (the R-beat case of the snoop channel), and once all beats are in the hold lasts at most
  ``FillHoldCycles`` = 32 cycles (a parameter of ``elm_dcache_atomic``, checked at
  elaboration to be 8 to ``ResvHoldCycles`` - 1). A fill takes at most five cycles once it
  starts; it waits longer only for the fill line buffer or for a free write-back entry (a
  dirty victim), and an entry is freed by a B response, which the L2 may hold behind this
  snoop: the bound ends that wait, and the snoop then drops the refill as before (progress is
  then left to the next refill). A refill with a bus error is not held. A read not yet sent
  is not held either (the read waits for the snoop: the refill-after-snoop hazard).
* First lookup: when a fill (not a snoop's drop, not a bus error) frees the MSHR an atomic
  waits on, its next lookup goes before a snoop and a fill in the controller (a pending
  repair still goes first; a store to its row in the merge buffer still goes first, and the
  priority is then not taken). The lookup hits the line just filled and the operation runs
  (V0-V2, X, W) before the snoop is applied: the snoop then finds the line present (Dirty
  after an AMO) and answers as for a present line (clean-and-invalidate: with the new data
  on CD; invalidate: the line is dropped, the atomic ordered before the other agent's write).

The held cycles with all beats in count towards the same total as the LR hold (a snoop is
held at most ``ResvHoldCycles`` = 128 cycles in all, even if the atomic was an LR whose
reservation then holds it), so the snoop channel keeps the bound of section Snoop channel.
Assertions in ``elm_dcache_atomic``: the held cycle with all beats in is counted, the fill
hold only with an atomic waiting on that line, the first-lookup flag only in a lookup and
only after a fill of the awaited MSHR, the total hold at most ``ResvHoldCycles``; in the
controller: the first lookup is taken in the next Idle cycle (or a repair first), and a
snoop waits only for R beats or for that lookup.

Test: ``mgmt.coh_amo_progress`` and ``app.coh_amo_progress`` (program ``coh_amo_progress``:
64 AMOADDs to lines of the second agent's region, each missing, each line then evicted and
reloaded, with the snoop BFM aiming snoops at every MSHR state of the line, two of the
three ops per state invalidating (+snoop_mshr_pct=50), the memory stalls of
``app.cov_mshr_snoop``; memory checker and Spike). Before the rule the Management run ended at
the watchdog (no ``tohost`` write after 160,000 cycles).

Snoop channel
-------------

One snoop at a time: an AC is taken when the previous one is fully answered; ``ac_ready`` rises
in the cycle after the handshake of the answer's last part (the CR without data, or the fourth
CD beat), never in the cycle of that handshake. It is high only while no snoop is open and
from the first clock edge after the D-cache's reset (a ready flop that the reset clears: no AC
is taken while the core is in reset, where it would leave no state); ``elm_core`` also holds
it low while it closes the channel for a Debug Module reset (integration chapter, Clocks,
resets and constraints). An invalidating op
is sent to the I-cache at once (``ic_inv_valid_o`` until ``ic_inv_ready_i``); the CR waits for
the controller's result and for the I-cache to take the invalidation. With ``data_follows``
the CR is followed by four CD beats in line order, the last with ``last``.

No snoop answer waits on an AXI response (the coherence contract of the integration chapter:
the L2 may hold a B response behind its snoop). The snoop reaches the controller and is
applied in its next Idle cycle with the RMW pipeline drained, except in three bounded cases:
an LR reservation hold (section Atomic ports, at most 128 cycles), an invalidating op on
a line whose refill read was sent and still owes beats (R responses, which the L2 never holds
behind a snoop; a read presented to the BIU and not yet taken counts as sent, as it cannot
be withdrawn), and the fill hold of an atomic's line (section Atomic forward progress: at
most 32 cycles once the beats are in, counted with the LR hold in one total of 128). By
line state:

================================= ============================================================
Line state                        Answer
================================= ============================================================
Under refill, read not yet sent   the MSHR holds nothing: the snoop applies to the tags and
                                  the write-back buffer; the read is held until the snoop is
                                  fully answered (``busy_o`` of the snoop front end), so the L2
                                  orders it after the snoop
Under refill, read sent           clean: hit, not dirty, at once (the line's stores are still
                                  in the merge buffer). Invalidate or clean-and-invalidate:
                                  after the last beat, hit, not dirty; the MSHR, or the FLB
                                  once the line is there, is freed without a fill (its loads
                                  were served by the beats; the
                                  ``lsu_snoop`` pulse lets the LSU order younger loads that
                                  took a beat; its stores allocate again). With an atomic
                                  waiting on it: held until the fill (at most 32 cycles after
                                  the last beat), then answered after the atomic as a present
                                  line; past that bound dropped as above. A refill with a bus
                                  error answers miss
Filling (fill taken)              after the fill write (at most five cycles): as a present line
In the write-back buffer          dirty, with the buffer's data for cleaning ops; an unsent
                                  write is dropped; a sent one (waiting for its B) stays but
                                  answers no later snoop (the line is the L2's: another agent
                                  may write it before that B)
Present                           tag state updated in the probe cycle; a dirty line read
                                  through V0-V2 for the CD of a cleaning op
LR-reserved                       held for the reservation bound, then as above (the
                                  reservation is lost on an invalidation)
Stores in the merge buffer        as the line's state without them (they are not performed);
                                  after an invalidation they refill the line and apply to the
                                  new data
================================= ============================================================

Assertions: in the controller, a snoop that is not eligible has a sent MSHR owing beats (or
waits for an atomic's first lookup after its fill), an eligible snoop in an idle cycle is applied, no controller operation lasts more than five
cycles and an MSHR is dropped only with all its beats; at the top, a snoop is never kept
waiting more than 144 cycles outside the R-beat case. The top-level test
``app.coh_snoop_hold_b`` (program ``coh_snoop_wb``: 64 KB written and read back three
times, so the write-back buffer stays full) runs with random clean and clean-and-invalidate
snoops (+snoop_no_inv; CD data written to memory by the testbench) and with the AXI model
holding every B response while a snoop is outstanding (+axi_hold_b_on_snoop): 9,579 snoops,
B held behind them for 10,959 cycles, every retired instruction equal to Spike's. Not run:
the same test against the previous design (it would have to hang for the test to prove the
old deadlock).

Bus interface
-------------

* Refill: each MSHR sends one ``BiuRdLine`` (``addr`` = critical row, ``tag`` = MSHR index),
  round robin, once its line is not in the write-back buffer (refill-after-write-back hazard:
  the read waits for the write response) and no snoop of the line is open (refill-after-snoop
  hazard: from the AC to the last CR or CD handshake, so the L2 serializes the read after the
  snoop and its data). The request is held until ready. Prefetch MSHRs send the same read.
* Write-back: each entry is sent once as ``BiuWrLine`` (line address, whole line in ``wdata``,
  ``tag`` = entry); an entry is freed by its write response.

Errors
------

``err_o`` carries one registered event per cycle, the most severe of that cycle;
``err_all_o`` (one entry per load pipe, then the controller) carries every event of the cycle,
for a safety unit that records several per cycle. ``bus_err_irq_o`` pulses when committed
stores are lost (below); the top ORs it with the BIU's write-back error into the bus-error
interrupt (mip bit 16).

========================================= =============================================
Event                                     Action
========================================= =============================================
Data single error (load)                  hit with the corrected row and ``ecc_single``
                                          (the load completes with it), scrub in the
                                          background; ``ErrSrcDcData``, corrected
Data double error, clean line (load)      nack, invalidate (the replay refills);
                                          ``ErrSrcDcData``, corrected
Data double error, dirty line (load)      ``ecc_double`` (cause 19 in the LSU);
                                          ``ErrSrcDcData``, uncorrected
Tag parity error, clean way               nack, invalidate (the replay misses);
                                          ``ErrSrcDcTag``, corrected
Tag parity error, dirty way               nack, invalidate (data lost);
                                          ``ErrSrcDcTag``, uncorrected
Victim or snooped line double error       the write-back, or the CD of a cleaning
                                          snoop, carries the line as read (the bad
                                          word as decoded; the L2 has no poison bit);
                                          ``ErrSrcDcData``, uncorrected, with the
                                          line address
Atomic on a line with a double error      dirty: ``ecc_err`` (cause 19 in the LSU),
                                          nothing written, uncorrected; clean:
                                          invalidated and refilled, the operation
                                          completes on the refilled line, corrected
Atomic on a line with a single error      corrected in the operation and written back
                                          with the line; corrected
Refill bus error with waiting stores      stores back to Pend, new refill;
                                          ``ErrSrcBusRead``, corrected
Repeated refill bus error, same stores    stores dropped; ``ErrSrcBusRead``,
                                          uncorrected, and the bus-error interrupt
Repair finds a reported clean line Dirty  line kept (store not lost, row data lost);
                                          ``ErrSrcDcData``, uncorrected
========================================= =============================================

The unit test ``dcache.ecc_app`` / ``dcache.ecc_mgmt`` injects each case by forcing one or
two bits of the next fill write of a line (any data bank or the tag entry) and checks the load
results, the records and the scrub.

Fault injection
---------------

``elm_dcache_inj`` consumes the safety unit's one-shot registers ``safety_inj[InjDcTag]`` and
``safety_inj[InjDcData]`` (``elm_inj_t``). The write an armed register applies to is the next
line fill write (FW) to its set (``idx`` is the set index) or to any set (``any_idx``):

* data: bit ``bitpos`` of the encoded row of bank 0 (bytes 0 to 15 of the line, two (72,64)
  code words; positions past 143 wrap once by 144) is flipped, and with ``dbl`` the next bit
  of the same code word (bit 71 of a word wraps to its bit 0), so the word holds a double
  error;
* tag: bit ``bitpos`` of the entry {tag, state, parity} (bit 0 parity, bits 1 and 2 state,
  bits 3 to 46 the tag; positions past 46 take ``bitpos[4:0]``); ``dbl`` is ignored, as one
  parity bit cannot see a double flip.

The flips are XORed into the written code words after encoding and parity; ``inj_done_o``
pulses in the cycle of the write and the safety unit disarms the register. The effects are
those of the table above: a single data error is corrected at the next read and scrubbed; a
double error in a clean line invalidates it and the load's replay refills it; in a line that
a store merged into at the fill (Dirty) the load takes cause 19. A flipped state bit of a
Clean line can read as Dirty with a parity error; the line is invalidated (memory still holds
it) and the record is uncorrected, as the state cannot be trusted.

Top-level tests (section "D-cache fault injection" of the suite): ``app.dc_inj_spike``
(``rand_5`` with a single data bit injected every 150 cycles), ``app.dctag_inj_spike`` (tag
field bits) and ``app.dc_dbl_spike`` (double data bits), both on the load-only
``perf_stream`` whose lines are all clean; every retired instruction equal to Spike's, at
least one injection taken, a corrected event of the array's source and no uncorrected one
(safety probe, ``+safety_expect_corr_src``, ``+safety_no_unc``). ``app.dcache_ecc``
(program ``safety_dcache.c``, which arms the injections at chosen sets with the driver in
``sw/``) checks the four cases itself: single data bit and single tag bit (right values,
corrected records with the row's and the line's address), double bits in a clean line
(refilled, corrected record) and in a dirty line (cause 19 at the load, mepc the load,
uncorrected record; the probe measures the uncorrected output's latency). The same four run
in the Management configuration (``mgmt.*``).

Stride prefetcher
-----------------

``elm_dcache_prefetch`` is trained by every cacheable load in M2 that carries its PC
(``elm_dc_ld_tag_t.pc_valid``, ``pc`` = PC bits [12:1]; replays from the load queue carry
none). Table: 16 entries (Management 4), direct-mapped on the PC, each with a PC tag, the last
physical address, a stride within the page and a 2-bit confidence (up on a repeated stride,
down otherwise, the stride replaced at zero). From confidence 2 a load asks for a line:

* Strides up to a line (either sign) run ahead in a stream table of 4 entries, fully
  associative on the 4 KB page and shared by all PCs (an unrolled loop has one PC per load,
  each with a stride of the loop's step): the target is the line after the stream's last
  target, or after the load's line when the loads have caught up, while it is less than
  ``DistLo`` (confidence 2) or ``DistHi`` (confidence 3) lines ahead of the load: 4 and 16
  lines (Management 2 and 4). Every training load of any PC of the stream can push the next
  line, so a stream reaches its distance within a few loads and holds it.
* Longer strides ask for 2 (confidence 2) or 4 (confidence 3) strides ahead, per entry.

Next page. A run-ahead stream whose target reaches the last line of its page (in the
stride's direction) asks for the translation of the next virtual page: the loads bring their
virtual page (``ld_vpage_i``, address bits [55:12] of the M2 access, registered by the LSU
from the DTLB request of M1), and the prefetcher sends that page plus or minus one
(``pf_xlat_valid_o``, ``pf_xlat_vaddr_o``; one request at a time). The LSU looks it up in
the DTLB through the port of a pipe whose M1 holds no lookup in that cycle (chosen from
registers, the highest such pipe), so a demand lookup is never delayed, with the access type
of a load, at the ROB head never (no A/D update), and answers in the next cycle from the
port's registered response: ok only for a hit without page or access fault (the entry's
permissions with the current privilege, SUM and MXR, and the entry's PMP and PMA for a load)
whose PMA is readable, cacheable and not a device, with the physical page. The stream is then
linked to that page and runs on into it: the target after the last line of the page is the
first line of the linked page (a target there counts 64 lines on for the distance), up to
the end of the linked page (one page ahead at most). When the loads reach the linked page,
the stream moves there (the link is used up, and the next page is asked for from there).
A fault, a device or non-cacheable page or a DTLB miss answers not ok.

*Specification decision: a prefetch translation miss is dropped.* The prefetcher never waits
for a walk: the stream stays at the end of its page and may ask again 16 cycles after a
dropped answer (``XlatBackoff``), while its loads still reach that end; otherwise the loads
enter the next page and start a new stream there, as without next-page prefetching. Reason:
a walk for a prefetch would hold the DTLB's miss register and a walker against demand misses
(the requirements' walkers serve demand misses), and a walk may end in a page fault or an
error of a PTE read that a prefetch must not report; a stream whose next page has been used
recently finds it in the DTLB (32 entries of at least 4 KB). Limit of the existing port: the
DTLB's lookup port has no lookup that leaves a miss alone, so a prefetch lookup that misses
also makes the DTLB request the entry from the MMU as a demand miss would (an identity fill in
Bare and M-mode, a walk under Sv39, without A/D update since the lookup is never at the ROB
head), and a demand miss that follows while that request is open waits for it; a repeated ask
then finds the entry. A port on ``elm_tlb`` that makes the drop exact: a per-port input
``probe_i`` that, for a probe lookup, keeps the miss register, the fault record (no
``rec_take``) and the parity invalidation and record untouched and answers ``hit = 0``
instead.

SFENCE.VMA and TLB flushes (``pf_xlat_flush_i``, the DTLB's own flush and SFENCE.VMA inputs)
drop every link, the pending translation and the prefetch queue, so no target comes from a
translation they removed.

A target in another page is asked for only through a link (physical addresses: the next
physical page is known only from a translation). A 4-entry queue takes one target per cycle
(pipe 0 first); a target equal to a queued one or held by an MSHR counts as asked; one that
finds the queue full is not taken and is asked for again by the next training load (so a
stream leaves no holes). The controller takes the head in an Idle cycle with no store
waiting: it drops it when the line is present, in an MSHR or in a set with a tag parity
error; it allocates an MSHR with no load waiting and no refill request waiting for the bus
while an MSHR is free, and while more than ``PfReserve`` = 1 are free when a demand miss
waits for one (a load pipe's or the store port's allocation for a store or an atomic was
refused for lack of an MSHR within the last ``DemandHold`` = 16 cycles and no demand miss
has allocated since; a refused load requests its replay slot at once, LSU chapter, section
Refill, replay and write-back slots); otherwise the head stays (in order).
Each allocation pulses ``pf_issue_o`` (``perf_events.dc_prefetch``). Demand loads to a
prefetching MSHR merge into it as usual and are completed from its beats.

Measured (``app.perf_stream_mem30``: 64 KB of 8-byte loads, unrolled by 8, against the
30-cycle memory model), with the accounting of the testbench's D-cache probe
(``dv/tb/elm_dcache_probe.sv``, lines ``PERF dcache_*`` of the test log):

=============================== ================== ==================
Figure                          Before             After
=============================== ================== ==================
Kernel cycles (mcycle)          9,392              7,103
Bytes per cycle                 6.98               9.23
CPI stack load_miss (cycles)    4,076              1,228
CPI stack base, narrow (cycles) 4,616, 613         4,614, 1,219
=============================== ================== ==================

After, from the probe: 1,025 lines refilled, 980 of them by prefetches (3,095 targets asked,
984 queued), 52 demand misses that allocated, 751 demand loads merged into a refilling MSHR,
1,468 load nacks (replays) of 8,192 loads; 5.36 MSHRs busy on average and never all eight;
a line holds its MSHR 39.4 cycles (1.0 from allocation to the request, 33.4 from the request
to the first beat through the BIU and the memory model, 3.0 for the other beats, 2.0 from the
last beat to the fill write). The probe was written with the change, so these figures have no before column.

Next-page prefetching, the fill line buffer and the demand reservation only while a demand
miss waits (``app.perf_stream_mem30``, same probe): 6,461 cycles (10.14 bytes per cycle,
from 7,100 and 9.23); CPI stack load_miss 889 cycles, base 4,616, narrow 890; 1,033 lines
refilled, 1,036 prefetches issued (251 targets queued in a linked next page, 16 next-page
lookups answered ok and 16 dropped: a first lookup of a page misses and the repeated one, 16
cycles later, hits), 4 demand misses that allocated (52 before), 55 demand loads merged into a
refilling MSHR; 5.58 MSHRs busy on average, all eight for 1,076 cycles. The fill line buffer
alone with the reservation relaxed (a build without next-page prefetching): 7,002 cycles,
9.36 bytes per cycle. Per line, from the probe's stamps (``PERF dcache_path``): allocation to
the BIU grant 1.0 cycle (the M2 or controller result registered into the MSHR), grant to the
AR handshake 1.0 (the BIU's AR register: AXI outputs from flops), AR to the first R beat at
the port 31.2 (the model's 30 plus 1.2 behind other lines' beats on the R channel), R beat to
the MSHR 1.0 (the BIU's R input register), the other three beats 3.0. The 3.4 cycles of the
previous release above the 30-cycle memory were these: 1.0 AR register, 1.0 R register, 1.4
R-channel queueing; none of them was removed (registered AXI outputs and inputs are the BIU's
timing rule, the queueing is bandwidth). What was removed is the hold from the last beat to
the fill write (2.0 cycles and any wait for the controller): an MSHR is now held 37.2 cycles
from allocation to its last beat and can be allocated again in the next cycle (by a load one
cycle later), 38.2 cycles per line against 39.4 before.

Bound now: 8 MSHRs x 64 bytes / 38.2 cycles = 13.4 bytes per cycle, the reservation taking
none in this kernel (no demand miss waits); the kernel itself needs 5,506 cycles of dispatch
without any load-miss stall (CPI stack base plus narrow: 18 instructions per line, four per
cycle, narrower groups around the taken loop branch), 11.9 bytes per cycle. The target of 12
bytes per cycle is not met (10.14 after two attempts: the fill line buffer with the
reservation change, then next-page prefetching); the remaining 889 cycles of load-miss stall
come with all eight MSHRs busy (1,076 cycles), and the kernel's dispatch alone stays below
12 bytes per cycle on this program.

Earlier release, before these changes: with a line holding its MSHR 39.4 cycles, 8 MSHRs
carried at most 8 x 64 / 39.4 = 13.0 bytes per cycle and the 7 a prefetch could use 11.4;
each of the 16 pages of the stream began with a demand miss (the prefetcher stopped at the
page end).
``app.perf_stream`` (random-latency memory): 6,459 cycles (10.15 bytes per cycle; 7,139 in
the previous release, 7,392 before that). Management: see ``mgmt.perf_stream_mem30`` (section What was run).
DAXPY (``app.perf_daxpy``, 1,864 cycles, 1.82 per element; 1,863 before), load-to-use
(``app.perf_load_use``, 6,191 cycles, 3.02 per load) and ``app.perf_sort_hash`` (59,685
cycles) are unchanged by the fill line buffer and next-page prefetching.

Kill and flush
--------------

The D-cache holds no speculative state. The M0 request's ``valid`` carries no kill; a load
whose ``ld_tag_i.valid`` is low in M2 (a dead load) has read its bank (M0) and tags (M1) and
does nothing else: no response, no MSHR allocation or merge, no prefetcher training, no
error event, no repair request. Its only effects are those of a plain read: the bank in M0
(the other pipe's load to that bank in another set may be nacked) and the registers of M1 and M2. An
MSHR allocated for a load killed later still completes its fill. Stores are committed and
never killed. Test: ``dcache.dead_app`` and ``dcache.dead_mgmt`` (section What was run).

Throughput
----------

A load per pipe per cycle on hits (bank conflicts aside). Misses are accepted back to back,
one MSHR per line; beats are broadcast as they arrive and each line takes one fill write.

Assertions
----------

MSHR: no two valid entries with the same line, and none with the line of the fill line
buffer; beats only for sent entries, once per row, ``last`` on the fourth; refill request held
until ready with a stable payload; no refill request for a line whose snoop data is owed; at
most one entry moves into the FLB per cycle; a fill free only with a line in the FLB, a snoop
free only of a line with all beats (never of an FLB whose fill has started), a fill start
only with a line in the FLB; two allocation ports never granted one entry, only free
entries, and no load port an entry whose beat is broadcast in that cycle. Elaboration
checks: ``NumAddrPipes`` 1 or 2 (the bank-clash and new-miss merge logic compare with pipe 0
only), merge buffer of at least two entries. Write-back buffer: no allocation when full;
responses only for sent entries; drop only
of unsent entries; request held until ready; a line held once. Merge buffer: store held until
ready; one entry per row; results only for entries in the pipeline; no store accepted in the
cycle of a fill merge or refill error, never both in one cycle. Snoop: CR count equals AC
count (at most one open); CR, CD and the I-cache invalidation held until ready. Controller:
hit ways and victim one-hot; write-back allocation only with room; no RMW during a fill or
line read. RMW pipeline: R way one-hot; no read and write in one bank; elaboration checks of
four banks, 16-byte rows and a merge buffer of at least two entries. Load pipe front end: a
load granted in M0 uses no bank the controller uses and reads its own set in all ways; two
loads granted one bank read one set; pipe 1's ``oldest`` load is granted unless the controller
uses its bank; the controller enables macros and writes only in the banks it uses; elaboration checks of one or
two pipes, four banks and 64 sets. Line sequencer: the registered data-array request equals
the request computed from the registers of the cycle (bank use, write enable, macro enables,
row, W-row select); a bank is used exactly when one of its macros is enabled. Tags: write way one-hot. M2 (``elm_dcache_m2``): at most one of hit,
``miss_ok``, ``nack``, none for a load not in M2, and an MSHR allocation only for a cacheable
load.
Fault injection: a double data flip within one code word, the number of flipped bits as
asked, at most one tag bit, done only in a fill write. Repair slot: run only when full, its
way one-hot. Line sequencer: no operation longer than five cycles, operations started only
in Idle. Tag port: hit way one-hot, tag write way one-hot. Prefetcher streams: no two on one
page. The way multiplexers
(``elm_onehot_mux``) check their selects. Write-back buffer: a snoop take only of a present
entry. Atomic unit: one port taken per cycle, lookup results only for a lookup, hit and miss
exclusive, X only while running, requests naturally aligned, a reserved line never misses,
no snoop held longer than the reservation bound. Prefetcher: head taken only when present,
targets in the load's page or, through a link, in the linked page, queue valid bits
contiguous, a translation answer only for a request (or around a flush), a request taken
only when presented. Snoop progress: see Snoop channel.

What was run
------------

Verilator ``-Wall`` and slang on both configurations and Yosys (``proc; flatten; check
-assert``) on both. A smoke test of the unit's own (not committed): random loads on all pipes,
random committed stores with byte enables, a BIU model with random latency and back-pressure
and a byte-level reference image, checking every hit and every refill-served load, in both
configurations; a streaming phase with a 30-cycle memory, a BIU that is always ready and at
most as many outstanding loads as the load queue has entries measured 13.8 bytes per cycle in
the Application configuration. Snoops, ECC and parity errors, bus errors and the
I-cache port were not exercised by that test. The committed unit testbench
(``dv/unit/dcache``, run with ``run-dcache-unit``: Application on two seeds and Management,
with snoops, bus errors and write-backs) passes on all three.
After the store RMW pipeline moved into ``elm_dcache_rmw`` and the M0/M1 stages into
``elm_dcache_ldpipe`` (a structural change with the same behavior): Verilator ``-Wall`` and
slang on both configurations, ``run-dcache-unit`` (three of three pass), and the top-level
programs isa_ldst, perf_load_use, perf_sort_hash, perf_stream, rand_1 to rand_3 and bus_err_wb
on both configurations pass; their simulation logs (including the measured mcycle) and commit
logs are identical to those of a build with the previous files. Yosys was not rerun.

After the fault injection, the prefetcher and MSHR changes and the split into
``elm_dcache_pipe``, ``elm_dcache_m2``, ``elm_dcache_tagport``, ``elm_dcache_line``,
``elm_dcache_rmw`` (with the L-stage row choice), ``elm_dcache_repair`` and
``elm_dcache_err``: Verilator ``-Wall`` and slang on both configurations, Yosys
(``make elab``), ``run-dcache-unit`` on the final design, and on a build of the final
Management design the four ``mgmt`` D-cache injection tests, ``mgmt.perf_stream_mem30`` and
the ``mgmt.isa_*``, ``mgmt.rand_*`` and ``mgmt.coh_*`` programs. On a build of the final Application
design: ``app.perf_stream_mem30`` (7,103 cycles, the figure of section Stride prefetcher),
``app.dctag_inj_spike`` (56 tag injections taken, 221 corrected events),
``app.dc_dbl_spike`` and ``app.dcache_ecc`` (the uncorrected output 11 core cycles after
detection) pass; ``app.dc_inj_spike`` (35 injections taken), ``app.perf_stream``,
``app.perf_load_use`` and ``app.perf_daxpy`` passed on a build before the last structural
steps (tag port, repair slot, load-pipeline module, L-stage move; no behavior change, the
same 7,103 cycles). The other ``app.*`` programs of the suite were not run on this change.
Management streaming (``mgmt.perf_stream_mem30``): 52,329 cycles (1.25 bytes per cycle)
before and after: the Management table of 4 entries cannot hold the 8 load PCs of the
unrolled loop (two of its index bits see only even 4-byte PCs), so the prefetcher never
trains on this kernel.

After the entry checks and the row decode moved from M2 into M1 (section Load pipeline):
``make lint`` (Verilator ``-Wall``, slang, Verible) on both configurations, the nine
``dcache.*`` unit tests (each ``run-tb_elm_dcache_*`` target), and on builds of both
configurations the programs ``isa_ldst``, ``perf_load_use`` (6,173 cycles in the Application
configuration, 3.01 cycles per dependent load as before; 6,174 in the Management one),
``dcache_ecc``, ``dc_inj_spike``, ``rand_1`` to ``rand_3``, ``perf_stream_mem30`` (7,103 and
52,329 cycles, the figures above) and ``coh_agent``: all pass. The ``lsu.*`` unit tests were
not run: their testbench models the D-cache and does not compile ``rtl/dcache``.

After the fill line buffer, the demand reservation change and next-page prefetching:
Verilator ``-Wall``, slang and Verible (``make lint-verilator lint-slang lint-format``) on both
configurations; the nine ``dcache.*`` unit tests and the ten ``lsu.*`` ones (all pass); on
builds of both configurations the 121 top-level lines of the suite matching ``app.rand_*``,
``mgmt.rand_*``, ``*coh*``, ``app.kernel_sv39*``, ``*vm_*``, ``*misaligned*``, ``*amo*`` and
``*perf_*``, with the new ``app.coh_pf_snoop_queue``, ``app.coh_pf_snoop_inflight``,
``app.pf_sfence_cross`` and ``mgmt.pf_sfence_cross``: all pass. The Spike-only lines
(``spike.*``) of that selection were not run (they do not run the design). A first build in which an MSHR freed at its last beat
could be allocated by a load in the cycle of that beat's broadcast failed
``pf_sfence_cross`` and ``coh_pf_snoop_inflight`` (a load took the old line's last beat as
its own): load ports no longer take that entry in that cycle (assertion
``a_alloc_no_bcast``).

After the registered data-array requests, the two-level macro row and enable, the early SC
failure from registers, the flat M2 response with the ranked MSHR grant, the dead-load test
and the operation choice moved into ``elm_dcache_opsel``: Verilator ``-Wall`` and slang of
``elm_dcache`` alone (Application) and the unit testbench builds of both configurations
(Verilator warnings stop them); ``run-dcache-unit`` (eleven tests, with ``dcache.dead_app``
and ``dcache.dead_mgmt``) on the state with the dead-load test and again after the split:
all pass; three more seeds each of ``dcache.dead_app``, ``dcache.dead_mgmt``,
``dcache.app``, ``dcache.coh_app`` and ``dcache.atomic_app`` pass. Two planted bugs on copies
(the prefetcher trained by dead loads; the MSHR allocation, error and repair of a load
without the M2 valid) each fail ``dcache.dead_app`` (the first by its prefetch and refill
checks, the second by the M2 assertion on allocations). Management unit synthesis of the
cuts (``make -f syn/syn.mk synth TOP=elm_dcache CFG=mgmt``, before the split): 113,101
cells, 18,301.6 um2, after ``repair_design`` WNS +261.4 ps with no failing end point (+118.9
ps and 114,275 cells on the release's RTL), register to register +425.0 ps (the
prefetcher's training registers to its queue, 40 levels, not changed here), ``ld_tag_i`` to
``ld_rsp_o`` +915.9 ps (16 cells after the input budget), ``resv_clear_i`` into registers
only; the worst path runs from the atomic operation's line register through the
controller's tag read, the tag parity check and the repair invalidation to
``lsu_snoop_valid_o`` (35 levels). The Application synthesis of ``elm_dcache`` (a heavy run)
started at the end of the window for such runs and was stopped within its first minutes,
with no netlist: these changes have no Application figure. ``make lint`` (Verilator
``-Wall``, slang and Verible on the three core configurations and the split-lock tops) passes
on the final state. The top-level programs of the suite were not run on these changes (no
core-build slot in the time left): ``perf_stream``, ``perf_stream_mem30`` and
``perf_load_use`` have no figure after them.

Unit tests of the atomic ports, coherence, errors and prefetcher (``dv/unit/dcache``, all run
by ``run-dcache-unit`` and by the suite as ``dcache.*``):

* ``dcache.atomic_app`` / ``_mgmt``: both ports with random reads, LR, SC, every AMO funct5
  in words and dwords and CAS against a reference of memory and the reservation written from
  the ISA's definitions, with stores, snoops (the agent writes new data after an
  invalidation), ``resv_clear_i`` pulses and a BIU model; directed: the snoop hold after an LR
  (answered after the SC, or after the 128-cycle bound, then the SC fails) and an atomic on
  a line whose refill fails (``bus_err``, then success).
* ``dcache.coh_app`` / ``_mgmt``: the memory scoreboard (sets of legal values per row while
  the order of a pending store and a snoop is open, every load, refill-served load and
  atomic read checked, final image after a clean-and-invalidate of every line); snoops aimed
  at lines in every state with one cover point per state (all hit: absent, clean, dirty,
  refill not sent, refill owing beats, refill with all beats, refill that forwarded a beat to
  a load, victim being read, write-back unsent and sent, LR-reserved, store in the merge
  buffer, B held), B responses held during snoops for half the run, a PC stream that trains
  the prefetcher (prefetches counted).
* ``dcache.ecc_app`` / ``_mgmt``: the error table with injected faults (section Errors) and
  the lost-store interrupt.
* ``dcache.dead_app`` / ``_mgmt``: dead loads (M0 request without a kill, ``ld_tag_i.valid``
  low in M2) mixed with live ones on every pipe: live loads to one set of lines, dead loads
  to a second set of lines in the same sets and banks, to the first set (on refills in flight
  and on present lines) and along a page with one PC and a line stride, with committed
  stores, misses, write-backs and snoops of every op. Checks: no response to a dead load and
  one to each live one, live hits and refill beats against the model's memory, no refill of
  a line that only dead loads name nor of the dead stride page, no prefetch while only dead
  loads carry a PC, snoops of the dead loads' lines find them absent, no error event, final
  image after a clean-and-invalidate of every line; directed, a single-bit error injected
  into a line's fill (``inj_data_i``) is neither reported nor scrubbed nor answered for dead
  loads of its row and is reported with the corrected row for the next live load, and live
  loads along a fresh page with that PC do issue prefetches.

Top-level: ``app.coh_snoop_hold_b`` and ``mgmt.coh_snoop_hold_b`` (section Snoop channel),
``app.rand_3_snoop`` (a random program with snoops and held B responses),
``app.bus_err_store`` and ``mgmt.bus_err_store`` (program ``bus_err_store``: a store to a page
whose reads answer SLVERR is lost and takes the bus-error interrupt).

Not yet built and known limits
------------------------------

* No forwarding from the merge buffer: loads to a row with a pending store are nacked.
* Streaming loads against the 30-cycle memory fall short of the requirement's 12 bytes per
  cycle (section Stride prefetcher: the figure and the bound of the MSHR count and the page
  boundary).
* The prefetcher crosses into the next page only when the next page's translation is in the
  DTLB when the stream asks (a miss is dropped; section Stride prefetcher, with the DTLB port
  that would make the drop exact); a stream runs at most one page ahead.
* A refill blocked by a full write-back buffer also holds off repairs and stores.
* A store miss while the MSHRs are full retries the same merge-buffer entry.
* M2 timing: tag compare and 8-way row multiplexer in series, then the LSU's alignment; the
  response flags also wait for the MSHR lookup (section Load pipeline, M2); M1 has a bank
  multiplexer and the SECDED decode of every way after the macro read (figures in the
  physical chapter, section D-cache load path). The decode in M1 costs two decoders per
  way and pipe (32 in the Application configuration, 4 in the Management one) instead of two
  per pipe.
* ``err_o`` reduces the events of a cycle to the most severe one; ``err_all_o`` has them all.
* The controller's tag write enable is combinational from the operation choice and the
  controller's tag lookup into the tag flops and the load pipes' write history (the data
  requests are registered, the tag write is not); its Application timing is not measured.
* The tag array (24 Kbit in the Application configuration) is in flops, not behind the RAM
  wrappers: it is read by both load pipes (M1) and by the controller in the same cycle, a
  multi-ported structure, which the architecture's RAM rules keep in flops; one-port macros
  would need three copies, or a controller tag read moved a cycle earlier.
* A tag parity error in a dirty line loses the line's data (uncorrected record); a double
  error is flagged per 16-byte row, so a load of the row's good word also takes cause 19.
* A load's double-error severity uses the tag state read in M1, which does not see a store in
  the RMW pipeline making the line Dirty; the repair re-checks the state before invalidating
  and then reports the error uncorrected.
