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
  accesses use identity entries in the same micro-TLBs.
- ``elm_mmu``: the second level, shared by both micro-TLBs: the L2 TLB (``elm_l2tlb``), the
  walk cache (``elm_walk_cache``), the page-table walkers (``elm_ptw``) and the fill stage
  (``elm_mmu_fill``) that computes PMP and PMA of a page (``elm_phys_check``) before a
  micro-TLB is filled.

=====================  ====================  ====================
Structure              Application           Management
=====================  ====================  ====================
ITLB                   16 entries            4 entries
DTLB                   32 entries, 2 ports   8 entries, 1 port
L2 TLB                 1024 entries, 4-way   64 entries, 4-way
Walk cache             16 entries            16 entries
Walkers                2                     1
PMP entries            16                    16
=====================  ====================  ====================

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

Miss. A lookup that misses sends one miss to the MMU (``miss_valid_o``/``miss_ready_i``,
registered): page, identity flag, access type, at-head flag. A micro-TLB has one miss
outstanding; other ports and pages replay until the fill. The answer ``fill_i`` is one of:
an entry (written over any entry of the same page, else into the first invalid entry, else
the round-robin victim), a page fault or an access fault for the page (kept in a one-entry
fault record; faults are not cached as entries), or a retry (nothing filled; the caller's
replay misses again). A page fault (invalid or reserved PTE, misaligned superpage, no leaf)
answers every lookup of its page and ASID until the next fault answer, a flush or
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
the old one. A data access that is not at the ROB head replays until it is.

Flushes. ``flush_i`` (the cycle after a PMP CSR write) invalidates every entry and the fault
record. ``sfence_i`` invalidates the matching translated entries: by address (any ASID,
global entries included, page-size mask of the entry), by ASID (global entries excluded),
both, or all; the fault record is cleared. A lookup in a flush cycle answers ``hit = 0``
and a fill arriving in a flush cycle is dropped.

Parity. The parity of every matching entry is checked in the lookup cycle (a flipped tag bit
can make a second entry match; its parity then shows it): an error invalidates the matching
entries, answers ``hit = 0`` (the replay misses and re-walks) and raises a corrected record on
``err_o`` (source TLB). Injection: the safety unit's one-shot ``InjItlb`` / ``InjDtlb``
(``inj_i``) flips bit ``bitpos`` of the stored word of the next fill (parity bit at 0, the
entry above it, 128 bits; index: entry, or any); ``inj_done_o`` pulses then. The double
setting is ignored (one parity bit).

Second level (``elm_mmu``)
--------------------------

Each micro-TLB owns a request slot (one outstanding miss each). A slot goes:

- identity miss: straight to the fill stage;
- translated miss: if a walker is walking the same page and ASID (not an A/D update), it
  waits for that walk ("a second miss to a page being walked waits on that walk"); else it
  probes the L2 TLB; on an L2 miss it takes a free walker (or again waits on a walk of its
  page);
- A/D update miss: always a new walk (never merged, never from the L2 TLB).

The two slots take the L2 TLB, the walkers and the fill stage with an alternating priority.

Fill stage (``elm_mmu_fill``). F1 (registered slot result): ``elm_phys_check`` computes PMP
and PMA of the whole page and of the 4 KB page of the miss (the splinter). PMP has a 4 KB
grain, so a 4 KB page is always covered uniformly; a superpage whose deciding PMP entry or
PMA region covers only part of it is filled as the 4 KB splinter (page of the miss, PPN plus
the VPN bits below the page size, PMP and PMA of that 4 KB page). F2: the registered fill to
the micro-TLB of the slot. The L2 TLB keeps the whole superpage.

L2 TLB (``elm_l2tlb``). Cfg.L2TlbEntries / Cfg.L2TlbWays sets; one ``elm_ram_1p`` per way
(VPN, ASID, global, page size, R/W/X/U/A/D, PPN, two parity bits: 98 bits; 256 x 98 per way
in the Application configuration, mapped to macros by the wrapper; 16 x 98 flops in
Management);
valid and global bits in flops. Probe order: 4 KB (set from VPN[0]), 2 MB (set from VPN[1]),
1 GB (set from VPN[2]). The three reads are issued in consecutive cycles; a macro read takes
its whole stage, so each read's data is registered and compared one cycle later (all ways:
page size, VPN under the size mask, ASID or global, parity). The answer comes 3, 4 or 5 cycles
after the request (first hit at 4 KB, 2 MB, 1 GB, or a miss); one lookup at a time (5
cycles). A fill (from a walk) reads its set and two cycles later writes the way holding the
same page (an A/D update replaces it), else the first invalid way, else the round-robin way.
A parity error in a valid way read by a probe invalidates the way and is a miss (the walk
re-reads the PTE); corrected record on ``err_o``. The two parity bits cover the even and the
odd bit positions of the stored word, so that two adjacent flipped bits are seen as well.
Injection: the safety unit's one-shot ``InjL2Tlb`` flips one or two adjacent bits of the word
of the next fill write (index set x ways + way, or any), ``inj_done_o`` pulses then.

Walk cache (``elm_walk_cache``). 16 flop entries of non-leaf PTEs: a level-2 PTE (tag VPN[2],
next table at level 1) or a level-1 PTE (tag VPN[2:1], next table at level 0), with the ASID
of the walk and the global bit of the path. A walk starts at the deepest hit. A PTE already
cached (or global and cached under another ASID) is not written twice. Two interleaved
parity bits per entry, as in the L2 TLB: an error invalidates the entry and is a miss.
Injection: ``InjWalkCache`` on the next fill (index: entry). Each lookup port reports its own
event (the VPN of that port's walk).

Error events (``elm_mmu_err``). The L2 TLB and each walk-cache lookup port can report in the
same cycle; each has a fall-through queue of two events, and a round-robin arbiter sends one
event a cycle, registered, to the MMU's ``err_o``. A source reports at most once per lookup:
an L2 TLB lookup takes three cycles or more, a walker looks up the walk cache once per walk,
so with at most three sources every queue is served before its next event (SVA: no event
meets a full queue; a queued event leaves in the next cycle). An event that meets no other
leaves one cycle after its report.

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
micro-TLBs exactly (above), the L2 TLB by a superset (everything; every non-global entry for
by-ASID; every way of the three candidate sets of the address for by-address, non-global only
when also by ASID) and the whole walk cache, and makes every request in flight stale: the
slots, the walkers (a PTE read or an A/D compare-and-swap already sent completes; a stale walk
writes neither the walk cache nor the L2 TLB) and the fill stage. A stale request ends in a
retry answer: the micro-TLB's replay misses again and walks the new tables. A PMP CSR write
does the same with ``flush_i`` in the next cycle.

A killed access. Misses are per page, not per instruction: a walk whose access was squashed
completes, fills the L2 TLB and the micro-TLB (or leaves its fault in the fault record) and
answers nothing else; no uop is woken or faulted by it.

Performance events (one-cycle pulses): ``itlb_miss`` and ``dtlb_miss`` (a miss accepted by
the MMU, identity fills included), ``l2tlb_miss`` (an L2 TLB probe sequence that missed),
``walk`` (a walker started).

Assertions
----------

Micro-TLB: at most one entry matches a lookup; response valid follows the request; never a
page fault and an access fault together; the miss request is stable until accepted; a fill
only answers an outstanding, accepted miss. L2 TLB: at most one way hits; a fill offer is
held until taken (or a flush); fill and lookup never take the RAM port together. Walk cache:
at most one entry of each level matches. Walker: the D-cache request is stable until
accepted; a response only in a wait state; a walk starts only when idle; the L2 TLB fill is
held until taken or stale. MMU: miss requests held until accepted; an L2 TLB answer belongs to
a slot in the lookup state; the D-cache request is stable and every response of its client
tag answers an accepted request; a walk starts only on an idle walker.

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
access faults, L2 TLB hits, superpage answers and at least 300 translated answers. Error
events (``tb_elm_mmu_err_check``): every event of the L2 TLB and of each walk-cache port must
leave on ``err_o`` once, unchanged, within one cycle per source; a last phase forces the
sources' outputs for one cycle so that they report together (16 rounds: every combination of
two or three sources). Injection into the micro-TLBs is one-shot as in the core (the armed
register flips one stored bit of the next fill). The three tests passed on seeds 1, 2 and 3
(60,000 cycles each) before this release and again in this release (81, 82 and 81 error
events, 16 cycles with two or more reports each, all of them in the forced phase: the random
part had none).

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

Not built or not verified
-------------------------

- An access-fault answer (PMP, PMA or a bus error on a PTE read) is still used up by the
  first lookup of its page, so the lost-answer pattern described under Miss could in
  principle repeat for it on a fetch; it was not seen in any run.
- The testbench's L2 model does not send the clean snoop before a fetch read of a line the
  D-cache holds dirty (the coherence contract in the integration chapter), so a program
  cannot store instructions and then execute them; ``rand_vmp`` places its RET words in the
  image for that reason.
- A micro-TLB has one miss outstanding: a second DTLB port that misses on another page
  replays until the first miss is answered.
- The L2 TLB serves one lookup at a time (2 to 4 cycles each) and over-flushes on SFENCE.VMA
  (a superset, which the specification allows); the walk cache is flushed by every
  SFENCE.VMA.
- The L2 TLB, the walk cache and the micro-TLBs take the safety unit's injection registers
  (tests ``safety.*.l2tlb_inj_spike``, ``safety.*.l2tlb_dbl_spike``,
  ``safety.*.wc_inj_spike``, ``safety.*.wc_dbl_spike``, ``safety.*.utlb_inj_spike``). A bit
  injected into a tag field may leave an entry that no lookup matches, which is never
  reported.
- The DTLB reports one parity event per cycle: when both address pipes find a bad entry in
  the same cycle, the second pipe's entry is invalidated and walked again without its own
  record.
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
