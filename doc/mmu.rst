MMU: Sv39 translation, PMP and PMA
==================================

Function
--------

The MMU translates the virtual addresses of fetches, loads and stores under the Sv39 scheme of
the RISC-V privileged specification ("Supervisor-Level ISA", section "Sv39: Page-Based
39-bit Virtual-Memory System") and checks each access against physical memory protection (PMP,
"Machine-Level ISA", section "Physical Memory Protection") and the physical memory attributes
(PMA) of the configuration. It has two levels, after the R6000 organisation in the reference
document on the MIPS R3000 and R6000:

- ``elm_tlb``: fully associative micro-TLBs, the ITLB inside the I-cache (one lookup port) and
  the DTLB inside the load-store unit (one lookup port per address pipe). Bare and M-mode
  accesses use identity entries in the same micro-TLBs. Its miss slots are ``elm_tlb_miss``,
  its parity events and scrub ``elm_tlb_err``.
- ``elm_mmu``: the second level, shared by both micro-TLBs: the L2 TLB (``elm_l2tlb``), the
  walkers with the walk cache and the D-cache port arbiter (``elm_mmu_walk``: ``elm_ptw``,
  ``elm_walk_cache``), the fill stage (``elm_mmu_fill``) that computes PMP and PMA of a page
  (``elm_phys_check``) before a micro-TLB is filled, and the error queue (``elm_mmu_err``).

=====================  ======================  ======================
Structure              Application             Management
=====================  ======================  ======================
ITLB                   16 entries              4 entries
DTLB                   32 entries, 2 ports,    8 entries, 1 port,
                       2 misses outstanding    1 miss outstanding
L2 TLB, 4 KB pages     1024 entries, 4-way     64 entries, 4-way
L2 TLB, 2 MB pages     128 entries, 4-way      8 entries, 4-way
L2 TLB, 1 GB pages     16 entries, 4-way       8 entries, 4-way
Walk cache             16 entries              16 entries
Walkers                2                       1
PMP entries            16                      16
=====================  ======================  ======================

Micro-TLB (``elm_tlb``)
-----------------------

Entries are flops (a CAM) with one parity bit each. An entry holds: identity flag, page tag
(the VPN zero-extended, or the physical page of an identity entry), ASID, global bit, page
size (4 KB, 2 MB, 1 GB), R/W/X/U/A/D, PPN, the PMA attributes and the PMP permissions
(read, write, execute for an effective privilege of M and for S/U), both computed at fill.

Timing. A request in cycle t (driven from a register: the I-cache F1 address, the LSU M1
address) is compared with every entry in cycle t; the response is registered and valid in t+1,
never back-pressured. ``hit = 0`` asks the caller to replay.

Translation mode. The effective privilege is the current one, or ``mstatus.MPP`` for loads
and stores when ``mstatus.MPRV`` is set. With ``satp.MODE`` Sv39 and an effective privilege
below M the lookup matches translated entries (VPN under the entry's page-size mask, and ASID
equal to ``satp.ASID`` or the entry global); a virtual address whose bits 63:39 are not all
equal to bit 38 is a page fault. Otherwise the lookup matches identity entries; a nonzero bit
above bit 55 is an access fault.

Checks on the hit entry, in order: the permission check of the privileged specification
(X for a fetch; R, or X with MXR, for a load; W for a store; U pages refused to S-mode fetches
and, without SUM, to S-mode loads and stores; non-U pages refused to U-mode) gives a page
fault; then A clear, or D clear for a store, asks for an update (below); then the PMA region
and the PMP permission of the effective privilege give an access fault. ``rsp.pma`` carries
the device, cacheable and AMO attributes. The caller reports tval = the virtual address.

Miss. A lookup that misses sends a miss to the MMU (``miss_valid_o``/``miss_ready_i``, from
registers): page, identity flag, access type, at-head flag. A micro-TLB has one miss slot per
lookup port, so the DTLB of the Application configuration has two misses outstanding, one
per address pipe. Misses are per page: a lookup whose page (and identity flag) is already
outstanding, or is missed by a lower port in the same cycle, replays without a new miss; the
others take the free slots in port order, and a lookup that finds no free slot replays. The
one miss port sends the requested slots one after the other (it stays on a slot until the
slot is accepted). The answer ``fill_i`` carries the page of its miss and answers the slot
of that page (the pages of the slots differ, so never two; SVA). It is one of: an entry
(written over any entry of the same page, else into the first invalid entry, else the
round-robin victim), a page fault or an access fault for the page (kept in the fault record
of the slot, one per slot, so that the faults of two misses answered close together are both
kept; faults are not cached as entries), or a retry (nothing filled; the caller's replay
misses again). A page fault (invalid or reserved PTE, misaligned superpage, no leaf)
answers every lookup of its page and ASID until the slot's next fault answer, a flush or
SFENCE.VMA; the specification lets a TLB keep an invalid translation until SFENCE.VMA (a
spurious page fault after software made an invalid PTE valid without it). An answer that
the first lookup used up would be lost when the caller drops that lookup: the I-cache's
replay of an older packet kills the F1 lookup behind it, the page walks again, and the same
pattern can repeat without end. An access fault (PMP or PMA of a PTE address, a bus or uncorrectable error on
a PTE read) may be transient and is taken by the first lookup of its page.

A/D. A hit with A clear (D clear for a store) answers ``hit = 0``. Only when ``at_head_i`` is
set (the LSU compares the uop's ROB index with the ROB head; the ITLB ties it high because
the specification lets A be set as a result of speculation, which does not hold for D) the
micro-TLB sends a miss with ``ad_update``; the walk sets the bits and the new entry replaces
the old one. The answer carries the entry's PMA (a miss, a parity error and the cycle of a
flush or SFENCE.VMA answer none), which tells the LSU that the access waits for the ROB head:
a load parks in ``LqWaitHead`` and replays as the load-queue head or once an instruction has
retired (Load-store unit chapter, Address pipe); a store replays until it is at the head.

Flushes. ``flush_i`` (the cycle after a PMP CSR write) invalidates every entry and the fault
records. ``sfence_i`` invalidates the matching translated entries: by address (any ASID,
global entries included, page-size mask of a superpage entry; a 4 KB entry matches every
address of its 1 GB region, because it may be the splinter of a 2 MB or 1 GB leaf, which an
SFENCE.VMA of any address in that leaf must remove, and the entry does not record it: a
superset, which the specification allows), by ASID (global entries excluded), both, or
all; the fault records are cleared. A lookup in a flush cycle answers ``hit = 0``
and a fill arriving in a flush cycle is dropped.

Parity. The parity of every matching entry is checked in the lookup cycle (a flipped tag bit
can make a second entry match; its parity then shows it): an error invalidates the matching
entries, answers ``hit = 0`` (the replay misses and re-walks) and raises a corrected record on
``err_o`` (source TLB). A background scrub checks one entry per cycle (below, "Parity, scrub
and error records"), so that an entry whose flipped tag bit no lookup matches is found too;
every bad entry gives one record, also when both address pipes find one in the same cycle.
Injection: the safety unit's one-shot ``InjItlb`` / ``InjDtlb`` (``inj_i``) flips bit
``bitpos`` of the stored word of the next fill (parity bit at 0, the entry above it, 128 bits;
index: entry, or any); ``inj_done_o`` pulses in the next cycle, from a register. The double
setting is ignored (one parity bit).

Second level (``elm_mmu``)
--------------------------

The MMU has one request slot per outstanding miss: slot 0 for the ITLB and one per DTLB
address pipe (``1 + Cfg.NumAddrPipes``: three in the Application configuration, two in the
Management one). A DTLB miss takes the lowest idle DTLB slot; the DTLB never has more misses
outstanding than there are DTLB slots, and a slot is idle again when its result enters the
fill stage, two cycles before the DTLB frees its own slot, so a DTLB miss never waits for a
slot. A slot goes:

- identity miss: straight to the fill stage;
- translated miss: if a walker is walking the same page and ASID (not an A/D update), it
  waits for that walk ("a second miss to a page being walked waits on that walk"); else it
  probes the L2 TLB; on an L2 miss it takes a free walker (or again waits on a walk of its
  page);
- A/D update miss: always a new walk (never merged, never from the L2 TLB).

The slots take the L2 TLB (one lookup a cycle), the walkers (each slot that wants one, in
priority order, takes the lowest free walker) and the fill stage (one result a cycle) in a
round-robin order: the first priority moves on when its slot is granted something or wants
nothing, so a slot that waits keeps it until it is served. With two DTLB slots and two
walkers, both address pipes' misses on different pages walk at once.

Input registers. ``csr_ctrl_i`` (the fields the walks use), ``sfence_i`` and ``flush_i`` come
from the commit unit's logic and are registered at the MMU's input; the slots, the L2 TLB and
the walk cache act on the registered copies, one cycle later, so that no input reaches the
L2 TLB's read address or its valid bits through the slot logic in the cycle it arrives (the
path that missed the clock before). This is exact: a slot in SNew in cycle x holds the miss
of a lookup made in x - 2 or earlier and uses the control of x - 1, and a flush seen one
cycle late still makes every request stale. Two users keep the flush of its own cycle, with
a few loads each: the walkers (a walk that evaluates a PTE after the flush never starts an
A/D compare-and-swap from it; the unit test found this case when the walkers too saw the
flush one cycle late) and the fill stage, which drops a result in the cycle of the flush
itself, so that no translation made before a flush reaches a micro-TLB after it (the
micro-TLBs drop a fill in the flush cycle themselves). A walker's L2 TLB fill offered in the
flush cycle is dropped by the L2 TLB, which sees the flush while the fill is in its
pipeline.

Fill stage (``elm_mmu_fill``). F1 (registered slot result): ``elm_phys_check`` computes PMP
and PMA of the whole page and of the 4 KB page of the miss (the splinter). PMP has a 4 KB
grain, so a 4 KB page is always covered uniformly; a superpage whose deciding PMP entry or
PMA region covers only part of it is filled as the 4 KB splinter (page of the miss, PPN plus
the VPN bits below the page size, PMP and PMA of that 4 KB page). F2: the registered fill to
the micro-TLB of the slot. The L2 TLB keeps the whole superpage.

L2 TLB (``elm_l2tlb``). Pipelined: a new lookup can enter every cycle. One array per page
size, each ``Cfg.L2TlbWays`` ways of one ``elm_ram_1p`` each: 4 KB pages
(``Cfg.L2TlbEntries``, set from VPN[0]), 2 MB pages (``L2TlbEntries / 8``, set from VPN[1])
and 1 GB pages (``L2TlbEntries / 64``, set from VPN[2]), at least two sets each (the table
above). A word holds VPN, ASID, global, page size, R/W/X/U/A/D, PPN and two parity bits
(98 bits; the Application 4 KB array is 256 x 98 per way, mapped to macros by the wrapper, the
others are flops); valid and global bits are flops. The three arrays are read in the same
cycle, so that the three page sizes are probed at once instead of in turn:

- cycle t: the lookup is accepted (``req_valid_i``/``req_ready_o``, VPN, ASID and the slot
  index as tag) into the L1 register;
- L1 (t + 1): every array reads the set of its page size, addressed from the L1 register;
- L2 (t + 2): the macro read takes the stage; the data is registered;
- L3 (t + 3): compare of all ways of the three sets and of the fill register (page size,
  VPN under the size mask, ASID or global, parity); the answer (``rsp_valid_o``, hit, entry,
  tag) goes to the slot named by the tag. First the fill register, then 4 KB, 2 MB, 1 GB.

The answer comes 3 cycles after acceptance for every page size and for a miss (before: 3, 4 or
5 cycles, one lookup at a time). A fill (from a walk, ``fill_valid_i``/``fill_ready_o``) is
taken when no other fill is in flight and goes down the same pipeline: it takes the L1 slot to
read its set in the array of its page size and writes in its L3 the way holding the same page
(an A/D update replaces it), else the first invalid way, else the round-robin way. No lookup is
accepted in the cycle the fill is taken (the fill reads in the next cycle) nor while the fill
is in L2 (it writes in the next cycle), so a fill costs two lookup slots; a fill has priority
over lookups. A parity error in a valid way read by a lookup invalidates the way and is a miss
(the walk re-reads the PTE); one corrected record per lookup on ``err_o`` (the syndrome holds
the bad ways of the three arrays).

Hazard rules of the pipelined L2 TLB:

- A fill to a set being looked up. A lookup reads its set two cycles before its compare, so a
  fill that writes the set in between is not in the data the lookup holds, while the valid
  bit of the written way already describes the new word. Only the lookup in L2 during the
  write can meet this (the cycle before the write takes nothing): when its set is the written
  one, the written way is ignored in its compare. The fill register, which holds the last fill
  from its acceptance until the next fill or a flush, is compared with every lookup like an
  extra way, so that lookup (and every other lookup that read the set before the write) still
  finds the new entry instead of walking the page again.
- Two fills to one set: one fill in flight at a time, so a fill always reads a set that holds
  every earlier fill.
- A flush or SFENCE.VMA while a fill is in flight: the fill writes nothing; the fill register
  stops answering. The valid bits are cleared in the flush cycle, so a lookup compared after it
  misses; a lookup compared in the flush cycle answers a slot that is stale and ends in a
  retry.
- Invalidations after a lookup's read (parity, flush): the compare uses the valid bits of its
  own cycle, so an entry invalidated after the read does not hit.

The two parity bits cover the even and the
odd bit positions of the stored word, so that two adjacent flipped bits are seen as well.
Injection: the safety unit's one-shot ``InjL2Tlb`` flips one or two adjacent bits of the word
of the next fill write (index: set x ways + way in the 4 KB array, followed by the entries of
the 2 MB and then of the 1 GB array; or any), ``inj_done_o`` pulses in the next cycle, from a
register. Scrub: in a cycle that no lookup or fill takes, at most once every 8 cycles, the L2
TLB reads the next set of all three arrays (one set counter over the sets of the 4 KB array;
the smaller arrays use its low bits) down the same pipeline as a lookup that answers nothing;
after 64 cycles without a scrub read, the read takes the slot ahead of a lookup, which waits
in its request slot. The hazard rules of a lookup hold for a scrub read.

Walk cache (``elm_walk_cache``). 16 flop entries of non-leaf PTEs: a level-2 PTE (tag VPN[2],
next table at level 1) or a level-1 PTE (tag VPN[2:1], next table at level 0), with the ASID
of the walk and the global bit of the path. A walk starts at the deepest hit. A PTE already
cached (or global and cached under another ASID) is not written twice. Two interleaved
parity bits per entry, as in the L2 TLB: an error invalidates the entry and is a miss.
Injection: ``InjWalkCache`` on the next fill (index: entry), ``inj_done_o`` one cycle later
from a register. Each lookup port reports its own event (the VPN of that port's walk), unless
a lower port reports the same entries in that cycle; a scrub pointer checks one entry per
cycle and reports on its own event port.

Error events (``elm_mmu_err``). The L2 TLB, each walk-cache lookup port and the walk-cache
scrub can report in the same cycle; each has a fall-through queue of four events, and a
round-robin arbiter sends one event a cycle, registered, to the MMU's ``err_o``. A source
reports at most once per lookup: a walker looks up the walk cache once per walk; the L2 TLB
takes a lookup a cycle, but each request slot has one lookup in flight and looks up again 6
cycles later at the earliest (lookup 3, fill stage, next miss), and each event invalidates
the bad word it reports, so a burst is one event per slot; the scrubs report at most once
every 8 cycles (SVA: no event meets a full queue; a queued event leaves in the next cycle).
An event that meets no other leaves one cycle after its report. The micro-TLBs use the same
queue inside ``elm_tlb_err``: one source per lookup port and one for the scrub.

Parity, scrub and error records
-------------------------------

The rule: every stored entry of the L2 TLB, the walk cache and the micro-TLBs whose parity
fails is invalidated and gives exactly one corrected record (source TLB), whether a lookup
finds it or not. A lookup checks the parity of the entries it reads (the micro-TLB and the
walk cache: every matching entry; the L2 TLB: every valid way of its set); a background scrub
reaches every entry in turn, so that an entry that no lookup matches (a flipped bit in the
page, VPN, ASID or size field) is found as well:

=============  ================================  =============================================
Array          Scrub                             Record within (no other error meanwhile)
=============  ================================  =============================================
micro-TLB      one entry per cycle (flops)       entries + 2 cycles after the fill that wrote
                                                 it (ITLB 16, DTLB 32; Management 4, 8)
walk cache     one entry per cycle (flops)       18 cycles after the write
L2 TLB         one set of each array per scrub   sets x 8 + 5 cycles after the last lookup or
               read: a free L1 slot, at most     fill (256 sets: 2,053; Management 16 sets:
               every 8 cycles, forced after 64   133); under any load sets x 64 + 5 (16,389;
               cycles without one                Management 1,029)
=============  ================================  =============================================

A scrub that finds an error pauses 4 cycles (micro-TLB) or 8 cycles (walk cache) before it
checks the next entry, and the L2 TLB's scrub reads are 8 cycles apart, so a scrub adds at
most one event every 4 or 8 cycles to its queue. The bound grows by that pause for every
other bad entry found first. A lookup and the scrub never report one entry twice: the scrub
skips the entry that a lookup of the same cycle reports, and a lookup port skips the entries
a lower port reports. Records: the lookup's virtual address (micro-TLB, walk cache) or VPN
(L2 TLB); a scrub record of a micro-TLB holds the entry's stored page, of the walk cache its
stored VPN[2:1] (at bit 21), of the L2 TLB the set read (bits of each array's set index at
their VPN level). Syndrome: the L2 TLB's bad ways of the three arrays in bits 11:0 (4 KB
array first), bit 15 set for a scrub read; a walk-cache record 0 from a lookup and 0xC000 from
the scrub; a micro-TLB record 0 from a lookup and 0x8000 from the scrub.

Two address pipes that find two bad DTLB entries in one cycle give two records (one per
entry, each with its lookup's virtual address); the DTLB's queue holds the second for the next
cycle. The records reach the safety unit's DTLB port 2 cycles after the lookup (the first)
and 3 cycles after it (the second).

Walker (``elm_ptw``), per the "Virtual Address Translation Process" of the specification:
walk-cache lookup, then for each level: PMP (an implicit S-mode read) and PMA (cacheable main
memory) check of the PTE address, ``DcaRead`` of the 8-byte PTE through the D-cache atomic
port, evaluation of the registered PTE. Page fault: V clear, W without R, bits 63:54 set (no
Svpbmt or Svnapot), a non-leaf PTE with D, A or U set, no leaf at level 0, a misaligned
superpage. Access fault: the PTE address refused by PMP or PMA, or a bus or uncorrectable data
error on the PTE read. A non-leaf PTE is written to the walk cache. At the leaf, if the access
is permitted and A (or D for a store) is clear and the walk may update (a fetch, or a data
access at the ROB head), a ``DcaCas`` writes the PTE with A (and D for a store) set if it still
holds the value read; a failed compare ends in a retry. The leaf is written into the L2 TLB
and the result goes to the waiting slots. Latency: about 3 cycles per PTE plus the D-cache
response time, 2 more for an update.

D-cache atomic port. The walkers share the MMU's port (``DcaPortMmu`` of ``elm_dcache``): a
walker is chosen when the port is free and keeps it until the response (one request at a
time); requests carry the client tag ``DcaClient``.

SFENCE.VMA and stale walks. ``sfence_i`` (from the commit unit at the ROB head) flushes the
micro-TLBs (above), the L2 TLB by a superset (everything; every non-global entry for
by-ASID; for by-address every way of the set of the address in each of the three arrays,
non-global only when also by ASID) and the whole walk cache, and makes every request in
flight stale: the slots, the walkers (a PTE read or an A/D compare-and-swap already sent
completes; a stale walk writes neither the walk cache nor the L2 TLB) and the fill stage. A
stale request ends in a retry answer: the micro-TLB's replay misses again and walks the new
tables. A PMP CSR write does the same with ``flush_i`` in the next cycle.

A change of the translation control. A walk takes its control (privilege, MPRV/MPP, SUM,
MXR, ``satp`` mode, ASID and root) from the MMU's input register when it starts, not from the lookup
that missed; a miss made under one control and walked under another could set A or D for an
access that the first control refused (or that a trap in between squashed). A change of that
register (compared with its previous value, the result registered: ``ctl_chg_q``) therefore
makes every request slot stale, and every walk that has not yet offered its L2 TLB fill: the
requests end in a retry and replay under the new control; the L2 TLB and the walk cache keep
their entries, which carry their ASID. A walk started in the cycle the register changes is
marked stale in the next one, before it can reach its leaf. The unit test found the case on
seeds outside the suite's (Application seed 7, Management seed 8: D set in a PTE for a store
miss at the ROB head walked after the testbench changed the translation control while the
miss was outstanding; its check failed as "D set in PTE ... without a store at the ROB
head"); the suite's seeds 1 to 3 had not met it. Its cost: every outstanding miss is answered
with a retry and walks again after each privilege or status change (traps, returns, CSR
writes of ``mstatus`` or ``satp``); not measured at the top level.

A killed access. Misses are per page, not per instruction: a walk whose access was squashed
completes, fills the L2 TLB and the micro-TLB (or leaves its fault in the fault record) and
answers nothing else; no uop is woken or faulted by it.

Performance events (one-cycle pulses): ``itlb_miss`` and ``dtlb_miss`` (a miss accepted by
the MMU, identity fills included), ``l2tlb_miss`` (an L2 TLB lookup that missed),
``walk`` (a walker started).

Timing
------

The previous release's unit synthesis of the Application ``elm_mmu`` missed 2500 ps by
1050.4 ps as synthesized (``csr_ctrl_i`` to the L2 TLB read-set register, 14 levels, a cell of
fanout 65 driven by the flush) and met it by 141.0 ps after ``repair_design`` (the physical
chapter). In this release no input reaches the L2 TLB's read address: ``csr_ctrl_i``,
``sfence_i`` and ``flush_i`` end in the input registers (and, for the flush, in the walkers'
stale flags and the fill stage's retry select), the L2 TLB reads from its L1 register, and
the slot arbitration ends in that register. Unit synthesis of this release:
``make -f syn/syn.mk synth TOP=elm_mmu CFG=app NUM_CORES=1 SYN_BUILD=$PWD/build/syn``
(reports in ``build/syn/elm_mmu/app/``) was started on an intermediate version of this change
(the walkers on the registered flush, which the final version gives the flush of its own
cycle, and the walker's L2 TLB fill offer still gated by the flush) and was still in
technology mapping (ABC, more than 90 minutes, on a machine loaded about four times over) when
this release was made. There is no slack figure of this release: the timing of ``elm_mmu``
after this change is not measured, and the path above is fixed in the RTL structure only.

Injection done. The last measured Application stitch (the physical chapter) failed
``elm_mmu`` > ``elm_safety`` by -1,082.3 ps (16 levels): the L2 TLB's done pulse was the
injection hit of the fill write, computed from the fill register through the same-page compare
of every way, the fill-way select and the index compare, and it ran into the safety unit's
injection register. The done pulses of the L2 TLB, the walk cache and the micro-TLBs now leave
from a register of their array (``inj_done_q``), so the path from the MMU ends in the safety
unit's first register through its disarm mux only. The cost: one flop per array, a done pulse
one cycle later (the safety unit's injection register stays armed one cycle longer, and the
array takes no second injection while its done register is set: the L2 TLB writes fills at
least three cycles apart, the walk cache and the micro-TLBs may fill in consecutive cycles),
and no change to what is injected. The fill's own path from the fill register through the way
select into the RAM's write data is unchanged.

Management unit synthesis after this change (``make -f syn/syn.mk synth TOP=elm_mmu CFG=mgmt
SYN_BUILD=<build>/syn``, the RTL of the stale rule of a control change included): 80,328
cells, 13,558 flops, 11,677.8 um2, slack +982.3 ps as synthesized and after
``repair_design`` (worst path ``pmp_i`` to the fill stage's DTLB fill register, 22 levels;
worst path from a register to an output +1,241.5 ps), against 78,386 cells, 13,352 flops,
11,433.7 um2 and +928.5 ps in the physical chapter's Management table: the scrubs, the
registered done pulses, the walk-cache scrub's event queue and the previous copy of the
translation control cost 206 flops and 2.1 % of the area. ``elm_safety`` (Management, same
command) is unchanged: 29,798 cells, 4,087.2 um2, +370.8 ps. The micro-TLBs' scrubs and queues
are in ``elm_lsu`` and ``elm_icache``, which were not synthesized again. The Application unit
synthesis (``CFG=app``) and the Application stitch were not run for this change: the
-1,082.3 ps path is cut in the RTL structure, not measured.

Assertions
----------

Micro-TLB: at most one entry matches a lookup; response valid follows the request; never a
page fault and an access fault together; the miss request is stable until accepted; a fill
answers exactly one outstanding, accepted miss; two outstanding misses never have the same
page; a miss is loaded only into a free slot. L2 TLB: at most one way of each array hits; a
fill offer is held until taken (or a flush); fill and lookup are never accepted together;
nothing reads in the cycle of a fill write; one fill in flight; one operation (lookup, fill,
scrub read) takes the L1 slot; scrub reads at least 8 cycles apart. Walk cache and micro-TLB:
at most one entry of each level matches; the scrub never reports an entry a lookup reports. Walker: the D-cache request is stable until
accepted; a response only in a wait state; a walk starts only when idle; the L2 TLB fill is
held until taken or stale. MMU: miss requests held until accepted; a DTLB miss goes to one
slot; an L2 TLB lookup is accepted only for a new slot, and its answer belongs to a slot in
the lookup state; the D-cache request is stable and every response of its client tag answers
an accepted request; a walk starts only on an idle walker.

Verification
------------

``dv/unit/mmu`` (tests ``mmu.app``, ``mmu.mgmt`` and ``mmu.app_s2`` of the suite): ``elm_mmu``
with an ITLB and a DTLB as in the core, against a reference model written from the
specification (``tb_elm_mmu_ref``: Sv39 walk in a memory image, superpages and misaligned
superpages, permissions with U/SUM/MXR and MPRV/MPP, invalid and reserved PTEs, PMP with 4 KB
grain, the configuration's PMA). Random page tables of three address spaces and a global
subtree; random lookups on every port with replays, at-head flags and abandoned (squashed)
requests; random privilege, MPRV/MPP, SUM, MXR, satp mode and ASID switches; random PMP regions
that split superpages (with the flush); SFENCE.VMA of the four kinds, each with a page-table
change that the kind orders, some issued on purpose while an A/D compare-and-swap is in flight
(some of those also change the PTE under the compare, so that the update fails); parity
injection into each array; a D-cache atomic-port responder with random delay and back-pressure
and a page whose PTE reads take a bus error. Each answered lookup is compared with the model
evaluated in its lookup cycle (fault kind, physical address, device and cacheable); an answer
without fault must find A (and D for a store) set in the leaf PTE; D may be set only in a PTE
that a store at the ROB head asked for; no request may wait longer than 3000 cycles. Cover
points that must be reached: each SFENCE.VMA kind, SFENCE.VMA during an A/D update, a walk
completing for a squashed load, A/D updates and failed A/D updates, parity errors, page and
access faults, L2 TLB hits, superpage answers and at least 300 translated answers, and, for
the concurrency the requirements ask for (two walkers, one DTLB miss per address pipe, an L2
TLB that takes a lookup every cycle) with two pipes and two walkers: cycles with a DTLB miss
outstanding on every pipe, cycles with two walkers walking for data accesses, and L2 TLB
lookups taken in consecutive cycles (with two pipes: also on Management, where the ITLB and
DTLB slots overlap). The testbench also checks the rule that misses are per page: the DTLB
never holds two outstanding misses of one page. Error
events (``tb_elm_mmu_err_check``): every event of the L2 TLB, of each walk-cache port and of
the walk-cache scrub must leave on ``err_o`` once, unchanged, within one cycle per source; a
last phase forces the sources' outputs for one cycle so that they report together (16 rounds).
The error rule of "Parity, scrub and error records" is checked by two directed phases after
the random run, with expected values from ``tb_elm_mmu_err_ref`` (written from that section):
tag-field injection (each of the four arrays, four tag bits each: low, middle and top bit of
the page or VPN field and an ASID bit; the arrays emptied by a PMP flush, one injection armed,
lookups until its done pulse, then no lookup: the array's record must come within the
section's bound) and, with two address pipes, four rounds in which two DTLB entries get a bad
parity bit (the testbench upsets the stored bit) and both pipes look them up in the same
cycle: two records, one per entry with its lookup's address, within 4 cycles, and no other.
The directed phases run in S-mode under Sv39 with a PMP that allows everything (set with the
flush of each round), and the forced phase waits until every miss, slot, walker and D-cache
request has ended: the forced phase drives no D-cache answer, and in the previous release's
testbench a D-cache answer still valid at its start failed the assertion ``a_dca_rsp`` on
some seeds (Management seed 7, Application seed 9; seeds 4 to 12 were run on the previous
release's testbench and RTL for this). Injection into the micro-TLBs is one-shot as in the core (the armed
register flips one stored bit of the next fill). The three tests passed on seeds 1, 2 and 3
(60,000 cycles each) in the previous release. With the miss slots per pipe and the pipelined
L2 TLB, the Management test on seed 2 reached 286 translated answers in 60,000 cycles (a
random trajectory with a restrictive PMP for long stretches: 3380 access faults; seeds 3 to
5 gave 358 to 512), below the required 300, so the random phase now runs 80,000 cycles; the
thresholds are unchanged. Results of this release (``make -f dv/unit/mmu/tests.mk
run-mmu-unit``): all three pass; ``mmu.app`` 13,302 answers checked, 1,099 translated, 7,325
walks, 59,339 cycles with a DTLB miss outstanding on both pipes, 12,973 cycles with two data
walks, 939 L2 TLB lookups in consecutive cycles; ``mmu.app_s2`` 10,889 / 358 / 6,514 /
43,143 / 8,482 / 888; ``mmu.mgmt`` 7,824 answers, 464 translated, 5,193 walks, 314 L2 TLB
lookups in consecutive cycles (the ITLB and DTLB slots); 92, 72 and 89 error events, 16
cycles with two or more reports each, all of them in the forced phase. The test found two
errors during this change: a micro-TLB 4 KB splinter of a 1 GB page that an SFENCE.VMA by
another address of that page left in place (a bug of the previous release, which its timing
did not expose; fixed by the 1 GB match above), and, in an intermediate version, walkers that
saw the flush one cycle late and set D from a PTE read before it (fixed: the walkers take the
flush of its own cycle). The first hazard rule of the L2 TLB (the written way's valid bit
with the old word) was found by reading the pipeline, not by a failing test; no test was
run without it to show that the unit test reaches it.

Results after the scrubs, the DTLB's per-pipe records, the registered injection done and the
stale rule of a control change (``make -f dv/unit/mmu/tests.mk BUILD=<build> run-mmu-unit``):
all three pass. ``mmu.app``: 13,338 answers checked, 1,016 translated, 7,532 walks, 61,546
cycles with a DTLB miss on both pipes, 13,489 cycles with two data walks, 1,161 L2 TLB lookups
in consecutive cycles; ``mmu.app_s2`` 13,459 / 764 / 7,875 / 61,545 / 13,219 / 1,122;
``mmu.mgmt`` 7,029 answers, 490 translated, 5,143 walks, 421 consecutive L2 TLB lookups; 149,
136 and 141 MMU error events. Tag-field injection, worst latency of the 4 rounds of each array
against the bound of "Parity, scrub and error records" (cycles; ``mmu.app``, ``mmu.app_s2``,
``mmu.mgmt``): L2 TLB 1,494 and 1,403 of 2,053, 102 of 133; walk cache 17 and 15 of 18, 15
of 18; ITLB 18 and 18 of 18, 6 of 6; DTLB 34 and 33 of 34, 5 of 10 (the micro-TLB bounds are
reached exactly). Two bad DTLB entries found by both pipes in one cycle: 4 rounds of 4 on each
Application seed, two records each. The same binaries also passed seeds 1 to 10 of both
configurations (``+verilator+seed+N``; before the stale rule of a control change, seeds 7 of
Application and 8 of Management failed, above). A copy with the micro-TLB scrub removed and
only the lowest port reporting (a planted bug, not in the product) failed 7 of the 8
micro-TLB tag rounds and all 4 dual-pipe rounds.
The new phases were not run
against the previous RTL (their hierarchical references name the new modules), so that they
fail there is shown by reasoning only: without a scrub no record comes after the last lookup.

Top level (compared with Spike on every retired instruction): ``vm_basic`` (M-mode builds a
page table and enters S-mode through a 1 GB identity superpage; 4 KB pages, an alias page
with A and D clear that the hardware sets, store, load and instruction page faults with their
stval, U page with and without SUM, misaligned and aligned 2 MB superpages, a remap with
SFENCE.VMA by address and ASID, an ASID switch with SFENCE.VMA by ASID), the S-mode kernel
``kernel_sv39`` and the random Sv39 streams ``rand_vm_1`` to ``rand_vm_3`` (A and D clear,
hardware update), each on both configurations (``app.*`` and ``mgmt.*`` in the suite). All
pass, and ``make test`` passed with only the two misaligned-cross tests failing that were
already listed as known issues.

``rand_vmp_<seed>`` (``dv/scripts/gen_random_vmp.py``): S- and U-mode segments of the
``rand_su`` mix and M-mode segments with ``mstatus.MPRV`` and MPP = S or U, over random test
pages (1 GB, 2 MB, one misaligned 2 MB, 4 KB, and demand-paged 4 KB pages) with random legal
R/W/X combinations, some reserved W-without-R leaves, random U, and A or D clear on some
pages; ``sstatus.SUM`` and MXR toggled between blocks; loads, stores, AMOs, LR/SC and jumps
into the pages. The handlers map a pending demand page (and SFENCE.VMA by address) or count
and skip the fault; page faults are delegated to S on half of the seeds. The generator's own
model of the permission rules fixes the expected trap count, which the program checks, and
Spike compares every retired instruction (``spike.rand_vmp_1`` to ``_4``, ``app.rand_vmp_1``
to ``_4``, ``mgmt.rand_vmp_1`` to ``_4``). ``vm_sfence_ad``: SFENCE.VMA at the ROB head while
a fetch walk's A-bit compare-and-swap is in flight, 64 rounds with the SFENCE.VMA's arrival
delayed by 0 to 63 dependent ADDs; the testbench's ``elm_mmu_probe`` prints
``COVER mmu_sfence_ad`` (cycles with SFENCE.VMA and a CAS in flight), which the suite requires
above zero on both configurations. ``kernel_sv39`` also runs AMOs and LR/SC on a shared and a
private page and FP with lazy FS switching, on AXI seeds 1, 2 and 3 (``*.kernel_sv39_axi2``
and ``_axi3``).

``vm_dual_walk``: two data walks in flight at once. S-mode loads one doubleword of each of 256
4 KB pages (page i mapped onto one of 8 physical pages), 8 independent loads per block, two
pages per pair of loads, in 4 rounds each after SFENCE.VMA, so that both address pipes miss the
DTLB on two new pages in the same cycles; the program checks the sum and Spike compares every
retired instruction. The probe prints ``COVER mmu_dual_data_walk`` (cycles with two walkers
walking for data accesses), which the suite requires above zero on the Application
configuration (``app.vm_dual_walk``; ``mgmt.vm_dual_walk`` runs the same program with one
walker).

``vm_ad_progress``: forward progress of the access at the ROB head while younger loads wait
for it. S-mode (code in a global 2 MB page) runs twelve straight-line rounds of ``ld``,
``lbu`` and two stores of the loaded values, each round on a fresh 4 KB page whose PTE has A
clear (offsets drawn at random once), then six rounds of a device load, an ``amoadd.d`` to a
page with A and D set and three loads to three more pages with A clear; M-mode checks the A
and D bits afterwards and Spike compares every retired instruction
(``*.vm_ad_progress``). ``vm_ad_store_wait``: eight rounds of a device load, a load whose
address depends on it (it waits in the memory issue queue) and sixteen stores to pages with D
clear, which replay until each is at the ROB head; M-mode checks the D bits
(``*.vm_ad_store_wait``).

Runs with the load queue's A/D wait, the D-cache's ``oldest`` bank rule and the store replay
gap (``python3 dv/suite/run_suite.py --no-build --select ...``): the ``app.`` and ``mgmt.``
lines of ``vm_*``, ``kernel_sv39*``, ``isa_ldst``, ``isa_misaligned_*``, ``coh_*``,
``perf_load_use``, ``perf_stream*``, ``rand_vm_1..3``, ``rand_vmp_1..4``, ``rand_1``,
``rand_2``, ``rand_su_1`` and ``rand_amo_1``; the ``app.`` lines of ``rand_3`` to ``rand_6``,
``rand_7_bp50``, ``rand_7_lat40``, ``rand_3_snoop``, ``isa_amo``, ``fp_load_replay``,
``perf_sort_hash``, ``perf_daxpy``, ``perf_mispredict``, ``target_load_use``,
``cov_vm_faults``, ``cov_pf_s``, ``mut_fwd_miss`` and ``hazard_pairs``; the ``app_tage.`` lines
of ``kernel_sv39*``, ``vm_*``, ``rand_vm_1``, ``rand_vmp_1``, ``cov_vm_faults``,
``perf_load_use`` and ``perf_stream``; the ``spike.vm_ad_*`` lines and the ``lsu.*`` unit
lines: all passed (the ``dcache.*`` and ``mmu.*`` unit lines passed without the replay gap,
which they do not contain). PERF cycles equal those of the tree without the change:
``perf_load_use`` 6,180 (Application) and 6,175 (Management), ``perf_stream`` 6,430 and 30,939,
``perf_stream_mem30`` 6,463 and 52,326, ``app.perf_daxpy`` 1,852, ``app.perf_mispredict``
45,110; ``app.perf_sort_hash`` takes 56,165 cycles (56,183 without it). The lockstep lines were
not run.

Runs of this release: the 102 lines of the suite whose names match
``vm|kernel|rand_[0-9]|misaligned|ptw|l2tlb|wc_|utlb`` (the Spike-only lines, 45 Application
and 44 Management lines: the VM, kernel, random, misaligned, coherence-random and safety
injection tests), two at a time, all passed against Spike (``app.vm_dual_walk``: 2,702 cycles
of two data walks; ``mgmt.vm_dual_walk``: none, one walker).

Top-level runs after the scrubs, the per-pipe DTLB records, the registered injection done and
the stale rule of a control change (``python3 dv/suite/run_suite.py --select ...``, both
configurations): ``*.vm_basic``, ``*.vm_sfence_ad``, ``*.vm_sfence_fetch``, ``*.vm_dual_walk``,
``*.vm_misaligned_fault``, ``*.kernel_sv39`` and its AXI seeds 2 and 3, ``*.rand_vm_1``,
``safety.*.l2tlb_inj_spike``, ``safety.*.l2tlb_dbl_spike``, ``safety.*.wc_inj_spike``,
``safety.*.wc_dbl_spike``, ``safety.*.utlb_inj_spike`` and ``spike.safety_vm_walk``: 29 passed,
0 failed. The other lines of the suite were not run for this change.

Measured effect (Application, cycles from ``PERF cpi_stack`` of ``python3
dv/scripts/run_test.py --cfg app --max-cycles <n> <test>``, the previous release against this
one):

==================  ========  ========
Test                Before    After
==================  ========  ========
vm_dual_walk          27,967    15,617
kernel_sv39           44,914    44,931
rand_vm_1              7,859     7,859
rand_vm_2             10,549    10,549
rand_vm_3             11,659    11,723
rand_vmp_1            25,321    25,066
rand_vmp_2            27,450    27,586
rand_vmp_3            28,271    28,267
rand_vmp_4            22,082    22,115
perf_sort_hash        59,685    59,685
==================  ========  ========

``vm_dual_walk`` (two new pages per pair of loads) takes 44 % fewer cycles, with 2,702 cycles
of two data walks at once (``COVER mmu_dual_data_walk``). The other programs have few data
misses that meet: they change by -1.0 % to +0.5 %. Where they grow, the likely costs are the
1 GB match of 4 KB micro-TLB entries on SFENCE.VMA by address and the two lookup slots of an
L2 TLB fill; this was not measured apart.

Not built or not verified
-------------------------

- An access-fault answer (PMP, PMA or a bus error on a PTE read) is still used up by the
  first lookup of its page, so the lost-answer pattern described under Miss could in
  principle repeat for it on a fetch; it was not seen in any run.
- The testbench's L2 model does not send the clean snoop before a fetch read of a line the
  D-cache holds dirty (the coherence contract in the integration chapter), so a program
  cannot store instructions and then execute them; ``rand_vmp`` places its RET words in the
  image for that reason.
- A DTLB port that misses on a third page while both miss slots are taken replays until one
  is answered (one miss per pipe, not per access).
- The L2 TLB over-flushes on SFENCE.VMA (a superset, which the specification allows; by
  address: the address's set in each of the three arrays); the walk cache is flushed by every
  SFENCE.VMA. A micro-TLB 4 KB entry is removed by an SFENCE.VMA of any address in its 1 GB
  region (it may be a splinter; above).
- A fill costs the L2 TLB two lookup slots (its read and its write share the single RAM port);
  a lookup that was refused waits in its slot.
- The L2 TLB, the walk cache and the micro-TLBs take the safety unit's injection registers
  (tests ``safety.*.l2tlb_inj_spike``, ``safety.*.l2tlb_dbl_spike``,
  ``safety.*.wc_inj_spike``, ``safety.*.wc_dbl_spike``, ``safety.*.utlb_inj_spike``).
- The L2 TLB's scrub reads all ways of the three arrays once every 8 idle cycles: read energy
  in an idle MMU, not measured. The scrub bounds assume no other bad entry is found meanwhile;
  a burst of bad entries (many upsets at once) is reported entry by entry, 4 or 8 cycles
  apart, and could fill an event queue of four (the SVA ``a_no_loss`` of ``elm_mmu_err``
  would fire; no test makes such a burst).
- The DTLB's records leave 2 cycles after the lookup that finds the error (one cycle more than
  in the previous release, through its event queue).
- A D-bit update is made for the store at the ROB head before it retires; an interrupt taken
  between that update and the store's retirement leaves D set for a store that has not yet
  been performed (it is performed after the handler returns). The privileged specification
  allows this ("Supervisor-Level ISA", the hardware A/D scheme in the Sv32 section
  "Addressing and Memory Protection", which Sv39 follows): the D update must be exact, not
  speculative, and a store at the ROB head is no longer speculative (no older instruction
  can redirect it); the specification states that the PTE update need not be atomic with
  the explicit access and that the sequence is interruptible, and only asks that the access
  is not performed before the update is visible, which holds because the store retires after
  the walk. The same reasoning covers a later access fault of that store (PMA or PMP are
  checked after the A/D step in the specification's translation process). A misaligned
  store that crosses into a second page updates D of the first page at the head and may
  then fault on the second page; this case was not run.
- The unit test runs with the D-cache atomic port modelled by the testbench; ``elm_dcache``
  serves the walks only in the top-level tests.
- A for fetches is set speculatively, unlike data accesses, which update only at the ROB
  head as the architecture asks; this section differs from the architecture there because a
  fetch has no ROB entry until it is decoded, so a fetch walk can never be at the ROB head
  (waiting for an empty ROB at every ITLB miss with A clear would serialize the front end).
  The privileged specification allows it: "Updates of the A bit may be performed as a result
  of speculation" (same section as above). Fetches never set D.
