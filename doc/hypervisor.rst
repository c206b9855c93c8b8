Hypervisor extension (next release)
===================================

Status
------

This chapter is the specification that the RTL of the next release follows; nothing of it is
built in this release (``misa.H`` reads 0, every CSR and instruction below is illegal, and the
MMU has no V, VMID or G-stage state). It follows the RISC-V privileged architecture, "The
RISC-V Instruction Set Manual, Volume II: Privileged Architecture", chapter "Hypervisor
Extension" (its ratified version), cited below by its section titles ("Privilege Modes",
"Hypervisor and Virtual Supervisor CSRs", "Hypervisor Instructions", "Machine-Level CSRs",
"Two-Stage Address Translation", "Traps"), and the debug specification, "RISC-V External
Debug Support", section "Core Debug Registers", for ``dcsr.v``. Where the specification
leaves a choice, the table "Choices" below says what the core does.

The architecture's decisions for this extension: the virtualization mode V is kept beside the
privilege mode in the commit unit; no guest external interrupt files (GEILEN = 0), VS
interrupts are injected through ``hvip``; the VMID width is a configuration field of at most
14 bits; micro-TLB and L2 TLB entries hold final guest-virtual to host-physical translations
tagged with V, VMID and ASID; both walkers can walk nested at once; A and D of both stages are
updated by the hardware as for Sv39; fences mark in-flight walks stale.

Configuration
-------------

``elm_cfg_t`` gets two fields: ``Hyp`` (bit: the extension is built) and ``VmidW`` (VMID bits,
1 to 14 with ``Hyp``, 0 without; checked at elaboration). Application and Application TAGE:
``Hyp`` = 1, ``VmidW`` = 8 (VMIDLEN 8: 256 guests at once, 8 tag bits in every TLB entry;
software recycles VMIDs with HFENCE.GVMA as the specification expects). Management:
``Hyp`` = 0. With ``Hyp`` = 0 no logic is generated: every register, compare and CSR of this
chapter sits in an ``if (Cfg.Hyp)`` generate branch; the stored words of the micro-TLBs, the
L2 TLB and the walk cache are packed by functions of the configuration, so their RAM and flop
widths are those of this release; shared struct fields (``V``, ``vmid``) are tied to zero
outside the generate branches. The test plan checks this by a Management unit synthesis of
``elm_mmu``, ``elm_commit`` and ``elm_lsu``: cells and flops within 0.5 % of this release.

Modes and state
---------------

The commit unit holds ``priv`` and ``v``: the modes are M (V = 0), HS (S, V = 0), U (V = 0),
VS (S, V = 1) and VU (U, V = 1) ("Privilege Modes"). V travels with the privilege everywhere
the privilege goes today: the translation control to the MMU (``elm_csr_ctrl_t`` gets ``v``,
``vsatp`` mode/ASID/PPN, ``hgatp`` mode/VMID/PPN, ``vsstatus.SUM`` and ``MXR``,
``hstatus.SPVP`` and ``HU``, ``mstatus.MPV``), the interrupt logic, the counters' enables, the
trigger match and the trap and return logic. A change of V (trap, MRET, SRET, DRET) is a
serializing event at the ROB head, as a privilege change is today: the fetch after it starts
with the new V, so no micro-TLB lookup runs under a stale V.

CSRs
----

Numbers and fields as in "Hypervisor and Virtual Supervisor CSRs" and "Machine-Level CSRs".
An H or VS CSR is accessible in HS-mode and M-mode; in VS-mode and VU-mode an access is a
virtual-instruction exception (below); in U-mode an illegal-instruction exception.

==========  ============  =================================================================
Number      Name          Implementation
==========  ============  =================================================================
0x600       hstatus       VSXL (33:32) read-only 2 (64-bit guests); VTSR (22), VTW (21),
                          VTVM (20) writable; VGEIN (17:12) read-only 0 (GEILEN 0); HU (9),
                          SPVP (8), SPV (7), GVA (6) writable; VSBE (5) read-only 0
0x602       hedeleg       writable bits 1-8, 12, 13, 15 (as ``medeleg``); bits 9-11, 20-23
                          read-only 0 (the specification's); 18 and 19 read-only 0 (a
                          software check or a hardware error of a guest goes to HS); 0,
                          14, 16, 17 read 0 as in ``medeleg``
0x603       hideleg       writable bits 2, 6, 10 (VSSI, VSTI, VSEI); others read-only 0
0x604       hie           writable VSSIE (2), VSTIE (6), VSEIE (10); SGEIE (12) read-only 0
0x644       hip           VSSIP (2) writable, an alias of ``hvip.VSSIP``; VSTIP (6) and
                          VSEIP (10) read-only, equal to ``hvip`` (no ``hgeip`` term, no
                          Sstc); SGEIP (12) read-only 0
0x645       hvip          writable VSSIP (2), VSTIP (6), VSEIP (10): the hypervisor's
                          injection of VS interrupts
0x607       hgeie         read-only 0 (GEILEN 0)
0xE12       hgeip         read-only 0 (GEILEN 0)
0x606       hcounteren    CY, TM, IR, HPM3-HPM31 writable as ``scounteren``
0x605       htimedelta    writable; ``time`` read with V = 1 returns ``time_i`` + htimedelta
0x643       htval         written by a trap into HS (below)
0x64A       htinst        written by a trap into HS (below)
0x680       hgatp         MODE (63:60) Bare (0) or Sv39x4 (8); VMID (57:44), the low
                          ``VmidW`` bits writable, the others read 0; PPN (43:0) with PPN[1:0]
                          read 0 (16 KiB root). A write with another MODE has no effect.
                          HS-mode access with ``mstatus.TVM`` = 1: illegal instruction
0x60A       henvcfg       FIOM (0) writable (as ``menvcfg``); CBIE, CBCFE, CBZE, PBMTE, STCE,
                          ADUE read-only 0 (Zicbo*, Svpbmt, Sstc, Svadu not implemented)
0x200       vsstatus      SIE, SPIE, SPP, FS, SUM, MXR writable, SD computed; UXL read-only 2;
                          UBE 0
0x204       vsie          the VS view: bits 1, 5, 9 map to ``hie`` bits 2, 6, 10 where
                          ``hideleg`` delegates them, else read 0
0x244       vsip          the same view of ``hip``; bit 1 writable (``hvip.VSSIP``)
0x205       vstvec        as ``stvec`` (direct and vectored)
0x240       vsscratch     as ``sscratch``
0x241       vsepc         as ``sepc``
0x242       vscause       as ``scause``
0x243       vstval        as ``stval``
0x280       vsatp         MODE Bare or Sv39, ASID (16 bits), PPN (a guest physical page); a
                          write with another MODE has no effect
0x300       mstatus       MPV (39) and GVA (38) added; ``mstatus.TVM``, ``TW`` and ``TSR``
                          act in HS-mode as today
0x302       medeleg       bits 10 (ECALL from VS), 20, 21, 22, 23 also writable
0x303       mideleg       bits 2, 6, 10 read-only 1; 12 read-only 0 (GEILEN 0)
0x344       mip / mie     bits 2, 6, 10 the aliases of ``hip`` / ``hie``; 12 read-only 0
0x34B       mtval2        written by a trap into M (below)
0x34A       mtinst        written by a trap into M (below)
0x301       misa          H (bit 7) set (``0x8000_0000_0014_1184``)
==========  ============  =================================================================

With V = 1 the supervisor CSR numbers reach the VS copies: ``sstatus`` (0x100) reads and
writes ``vsstatus``, ``sie`` (0x104) ``vsie``, ``stvec`` (0x105) ``vstvec``, ``sscratch``
(0x140) ``vsscratch``, ``sepc`` (0x141) ``vsepc``, ``scause`` (0x142) ``vscause``, ``stval``
(0x143) ``vstval``, ``sip`` (0x144) ``vsip``, ``satp`` (0x180) ``vsatp``. ``scounteren``
(0x106) and ``senvcfg`` (0x10A) have no VS copy: the guest reaches the one register, which the
hypervisor saves and restores on a guest switch. The mapping is a rename of the CSR address
in the commit unit's decode of the CSR number (one compare of V and the number's top bits,
before the existing CSR select), so it adds no stage. With V = 1 the floating-point state is
off when either ``mstatus.FS`` or ``vsstatus.FS`` is Off, and an FP write sets both to Dirty
("Hypervisor and Virtual Supervisor CSRs", ``vsstatus``).

Instructions
------------

HLV.B/BU/H/HU/W/WU/D, HLVX.HU/WU, HSV.B/H/W/D and HFENCE.VVMA/GVMA ("Hypervisor
Instructions"). Decode classes them as loads, stores and fences; HLV, HLVX and HSV run in the
address pipes as loads and stores with a ``virt`` flag (and ``hlvx`` for HLVX): their DTLB
lookup uses V = 1 at the privilege ``hstatus.SPVP`` (VS when 1, VU when 0), with the guest's
SUM and MXR (``vsstatus``) and the HS-level MXR; HLVX needs execute permission in both stages
instead of read permission. They are allowed in M-mode and HS-mode, and in U-mode when
``hstatus.HU`` = 1 (else illegal in U-mode); in VS-mode and VU-mode they raise a
virtual-instruction exception. Like every access that may fault, they take their fault at the
ROB head; the trap goes to HS or M with V = 0 and ``hstatus.GVA`` (or ``mstatus.GVA``) set.
``mstatus.MPRV`` = 1 with ``MPV`` = 1 and ``MPP`` below M translates M-mode loads and stores
the same way, at privilege ``MPP``.

HFENCE.VVMA (rs1: guest virtual address, rs2: ASID) and HFENCE.GVMA (rs1: guest physical
address shifted right by 2, rs2: VMID) execute at the ROB head as SFENCE.VMA does: serializing,
in HS-mode or M-mode (HFENCE.GVMA in HS-mode with ``mstatus.TVM`` = 1 is illegal); SFENCE.VMA
with V = 1 acts as HFENCE.VVMA of the current VMID. What each fence removes is under "Fences".

Traps
-----

Delegation ("Traps"): a trap taken with V = 0 goes to M, or to HS when ``medeleg`` /
``mideleg`` delegates it; a trap taken with V = 1 goes to M when not delegated by ``medeleg``
/ ``mideleg``, to HS when delegated there but not by ``hedeleg`` / ``hideleg``, and to VS when
delegated by both. A trap never lowers the privilege and never enters VS from V = 0.

=====================  ======================================================================
Trap into              State written
=====================  ======================================================================
M                      ``mepc``, ``mcause``, ``mtval``, ``mstatus.MPP``, ``MPIE``, ``MIE``;
                       ``MPV`` = V, ``mstatus.GVA`` = 1 when ``mtval`` holds a guest virtual
                       address; ``mtval2``, ``mtinst`` (below); V = 0
HS                     ``sepc``, ``scause``, ``stval``, ``sstatus.SPP``, ``SPIE``, ``SIE``;
                       ``hstatus.SPV`` = V, ``hstatus.SPVP`` = the privilege when V was 1
                       (unchanged when V was 0), ``hstatus.GVA`` as above; ``htval``,
                       ``htinst``; V = 0
VS                     ``vsepc``, ``vscause``, ``vstval``, ``vsstatus.SPP``, ``SPIE``, ``SIE``;
                       V stays 1; a VS-level interrupt's cause is written as the supervisor
                       code (2, 6, 10 become 1, 5, 9); the PC is ``vstvec``
=====================  ======================================================================

New causes: instruction, load and store/AMO guest-page fault (20, 21, 23), virtual
instruction (22), environment call from VS-mode (10); interrupts VSSI (2), VSTI (6), VSEI (10)
(SGEI, 12, never pending). Priority of the interrupts as in "Traps": MEI, MSI, MTI, SEI, SSI,
STI, VSEI, VSSI, VSTI. A guest-page fault has the priority of the page fault of the same
access; of two faults of one walk, the first stage that fails decides (a VS-stage page fault,
or a guest-page fault of the G-stage translation of a VS-stage PTE address or of the final
guest physical address).

Trap values of a guest-page fault: ``stval`` / ``mtval`` the guest virtual address (GVA = 1),
``htval`` / ``mtval2`` the guest physical address that failed, shifted right by 2 bits (the
specification's encoding): of the access for a fault of the final translation, of the VS-stage
PTE for a fault of an implicit PTE access. Other traps write 0 to ``htval`` / ``mtval2``.
``htinst`` / ``mtinst``: 0x00003000 for a guest-page fault of an implicit read of a VS-stage
PTE (the specification's pseudoinstruction of a 64-bit read), 0x00003020 for one of the
implicit write that sets A or D in a VS-stage PTE, 0 for every other trap (no transformed
instructions: a hypervisor that emulates an access reads the instruction with HLVX.WU). The
ROB's exception record of the oldest faulting uop gets the guest physical address (39 bits,
shifted) and a two-bit instruction kind beside ``tval``, written by the LSU and the front end
from the micro-TLB's fault answer.

Virtual-instruction exceptions, in every case that "Traps" lists for this configuration
(illegal-instruction exceptions keep their precedence where the access is illegal in HS-mode
too):

- V = 1: a counter CSR whose ``hcounteren`` bit is 0 while its ``mcounteren`` bit is 1;
- V = 1: HLV, HLVX, HSV, HFENCE.VVMA, HFENCE.GVMA;
- V = 1: an access to an H or VS CSR (``hstatus`` ... ``hgatp``, ``vs*``) that HS-mode would be
  allowed (with ``mstatus.TVM`` taken as 0);
- VU-mode: WFI with ``mstatus.TW`` = 0, SRET, SFENCE.VMA, and an access to a supervisor CSR
  that HS-mode would be allowed;
- VS-mode: WFI with ``hstatus.VTW`` = 1 and ``mstatus.TW`` = 0 (the core raises it at once: the
  specification's bounded time is zero);
- VS-mode: SRET with ``hstatus.VTSR`` = 1;
- VS-mode: SFENCE.VMA, or an access to ``satp`` (``vsatp``), with ``hstatus.VTVM`` = 1.

The RV32-only high-half CSRs, Zicbo*, Sstc, Zkr and Svinval cases of the list do not exist in
this core. ``stval`` / ``mtval`` of a virtual-instruction exception are written as for an
illegal-instruction exception of this core.

Returns: MRET sets the privilege to ``MPP`` and V to ``MPV`` (V = 0 when ``MPP`` is M), then
``MPV`` = 0. SRET with V = 0 (HS) sets the privilege to ``sstatus.SPP`` and V to
``hstatus.SPV``, then ``SPV`` = 0; SRET with V = 1 (VS, ``VTSR`` = 0) uses ``vsstatus`` and
keeps V = 1. SRET leaves ``hstatus.SPVP`` unchanged (it is written by traps into HS and read
by HLV, HLVX and HSV). ``mstatus.TSR`` = 1 makes SRET in HS-mode illegal as today; ``VTSR``
acts in VS-mode only. WFI: ``mstatus.TW`` = 1 makes it illegal below M in every mode.

VS interrupts: a VS-level interrupt is pending when its ``hvip`` bit is set (``hip`` = ``hvip``
with GEILEN 0 and no Sstc), enabled by ``hie``; delegated by ``hideleg`` it is taken only with
V = 1, when ``vsstatus.SIE`` is set or in VU-mode; not delegated it is an HS interrupt. The
commit unit's interrupt select gets the three lines beside the existing six, in the priority
above; ``hvip`` is written by CSR instructions only, so the select's inputs stay registers.

Address translation
-------------------

"Two-Stage Address Translation": with V = 1 every access is translated twice, VS stage
(``vsatp``: Bare or Sv39) from guest virtual to guest physical address, G stage (``hgatp``: Bare
or Sv39x4) from guest physical to host physical address. Sv39x4: a 41-bit guest physical
address (bits 63:41 non-zero: guest-page fault), a 16 KiB root table indexed by GPA[40:30];
G-stage leaves must have U = 1 (every G-stage access counts as a U-mode access), their G bit
is ignored. ``vsstatus.MXR`` applies to the VS stage, the HS-level ``mstatus.MXR`` to both.
Every VS-stage PTE address is a guest physical address and is translated by the G stage
(implicit reads count as loads, A/D writes as stores, the guest-page fault's cause is that of
the original access).

Walk (``elm_ptw``, both walkers, nested at once). The walker keeps its state machine and gets a
nested mode:

1. VS stage, level by level from the walk cache's deepest VS hit: the VS-stage PTE's guest
   physical address is translated by a G-stage lookup (next item), then PMP and PMA are
   checked on its host physical address and the PTE is read through the D-cache port;
2. G-stage lookup of a guest physical page: first the L2 TLB's G-stage leaf entries (the walker
   sends a lookup into the L2 TLB's pipeline, arbitrated with the request slots, answer 3 cycles
   later, tagged with the walker), then the walk cache's G-stage non-leaf entries, then G-stage
   PTE reads (PMP and PMA on each; an A bit to set in a G-stage leaf is set by a compare-and-
   swap as for Sv39); a G-stage leaf found is written into the L2 TLB;
3. the VS leaf gives the guest physical address of the access, which takes the G-stage lookup
   once more; the final entry combines the two leaves.

Latency, with the D-cache response time R: about 3 + R cycles per PTE read (today's walker),
plus 4 cycles per G-stage L2 TLB lookup; a walk whose G-stage lookups all hit the L2 TLB and
whose VS non-leaf levels hit the walk cache takes one VS leaf read and two L2 TLB lookups,
about 11 + R cycles; the longest walk (every level missed: 3 VS PTEs each with 3 G-stage PTEs,
and 3 G-stage PTEs of the final address) reads 15 PTEs, about 45 + 15 R + 16 cycles. The
D-cache port stays one request at a time for both walkers, so two nested walks share it; that
is the throughput limit of nested walks (measured by the test plan's nested-walk cover, not
changed by this specification).

A and D of both stages are set by the hardware as for Sv39: a VS-stage leaf's A (and D for a
store) by a compare-and-swap of its PTE at its host physical address, which is a store of the
guest: its G-stage translation must allow a write, and the G-stage leaf of that page gets A
and D; the G-stage leaf of every translated guest physical page gets A, and D for a store.
The ROB-head rule of this release holds for both stages: a data access updates A/D only at the
ROB head, a fetch may set A speculatively.

TLB and walk-cache entries:

- micro-TLB and L2 TLB final entries: a guest virtual page to a host physical page, tagged with
  V = 1, the VMID (``hgatp.VMID`` of the walk), the guest ASID (``vsatp.ASID``, or the global bit
  of the VS leaf); the page size is the smaller of the two leaves' sizes (a 2 MB guest page on
  4 KB host pages is filled as the 4 KB page of the miss); the permissions are kept per stage
  where MXR can change the answer without a fence (VS R/W/X/U/A/D and G R/W/X; a lookup computes
  the load permission as (VS R, or VS X with ``vsstatus.MXR`` or ``mstatus.MXR``) and (G R, or
  G X with ``mstatus.MXR``), store and fetch permission from the AND of both stages); PMP and
  PMA of the host physical page as today. V = 0 entries are those of this release with V = 0
  and no VMID compare.
- L2 TLB G-stage leaf entries: a guest physical page (29 bits) to a host physical page, kind G,
  the VMID, G R/W/X/D; looked up by the walkers only, never by a micro-TLB miss.
- walk cache: VS-stage non-leaf entries (tag VPN[2] or VPN[2:1], V = 1, VMID, ASID or global)
  holding the host physical page of the next VS table (its G-stage translation made at fill,
  the table being one 4 KB page), and G-stage non-leaf entries (tag GPA[40:30] or GPA[40:21],
  kind G, VMID) holding the next G-stage table.

A lookup matches an entry when its V, its VMID (V = 1) and its ASID or global bit equal the
current ones. The L2 TLB word grows by the kind and V bits, the VMID, two VPN bits (the 29-bit
guest physical page of a G-stage leaf) and the G-stage permissions: 114 bits instead of 98 on
Application; the walk-cache word by kind, V and VMID: 92 bits instead of 82; the micro-TLB word
by V, the VMID and the G-stage R/W/X: 140 bits instead of 128.

Fences and stale walks. SFENCE.VMA with V = 0 removes V = 0 entries as in this release.
HFENCE.VVMA (and SFENCE.VMA with V = 1) removes final V = 1 entries of the VMID in ``hgatp`` by
guest virtual address and ASID, with the supersets of this release (a 4 KB micro-TLB entry
matches every address of its 1 GB region; the L2 TLB's set by address). HFENCE.GVMA removes
the G-stage entries of its VMID (every VMID with rs2 = x0) and, because a final entry does not
record its guest physical address, every final V = 1 entry of that VMID (a superset). Every
fence flushes the whole walk cache and marks every walk in flight stale, of both stages (a
stale walk ends in a retry and fills nothing, as today); a ``hgatp`` or ``vsatp`` write does
not flush (the specification orders them with the fences).

PMP and PMA: on the host physical address of every final access (the fill stage, as today) and
of every PTE read of both stages (the walker, as an S-mode implicit read of cacheable memory).
A PMP or PMA refusal of a PTE read is an access fault of the original access (not a guest-page
fault), as are a bus or uncorrectable error on a PTE read.

Errors and safety
-----------------

The new fields (V, VMID, kind, the G-stage permissions and page bits) are part of the stored
words and of their parity groups: the micro-TLB's one parity bit, the L2 TLB's and the walk
cache's two interleaved bits; a parity error invalidates the entry and re-walks, one corrected
record each (source TLB), and the scrubs of the MMU chapter reach every entry, so a flipped V
or VMID bit that no lookup matches is found within the same bounds. Injection: the same
injection registers and indexes; the bit positions reach the longer words (``bitpos`` up to
139 in a micro-TLB word, 115 in the L2 TLB, 93 in the walk cache: all below 256). A record of a
final V = 1 entry carries the guest virtual address (the guest physical page for a G-stage
leaf). The nested walker's extra state (stage, the guest physical address being translated,
the walker tag of its L2 TLB lookup) is control state with reset, unprotected like the walker
of this release; a lost PTE read of either stage ends in the walker's timeout as today.

Debug
-----

``dcsr.v`` (bit 5, "Core Debug Registers"): entering debug mode writes V into ``dcsr.v`` and
the privilege into ``dcsr.prv``, and runs with V = 0 (M); DRET returns to ``dcsr.prv`` with V =
``dcsr.v`` (V = 0 when ``prv`` is M). ``dcsr.ebreakvs`` (17) and ``ebreakvu`` (16) become
writable: EBREAK in VS-mode or VU-mode enters debug mode when set. The triggers' ``mcontrol6.vs``
and ``vu`` bits (and ``icount.vs``, ``vu``) become writable and select the virtual modes, so a
trigger matches in VS or VU only where they are set. With ``dcsr.mprven`` and MPRV, MPV applies
in debug mode as in M-mode.

Choices
-------

=======================================  ==================================================
Where the specification leaves a choice  The core
=======================================  ==================================================
GEILEN                                   0: VGEIN, ``hgeie``, ``hgeip``, SGEI read 0
VMIDLEN                                  ``Cfg.VmidW``: 8 on Application
``hgatp`` / ``vsatp`` modes              Bare and Sv39x4 / Bare and Sv39; other writes have
                                         no effect
``htval`` / ``mtval2`` of a guest-page   always the guest physical address shifted right
fault                                    by 2 (never 0)
``htinst`` / ``mtinst``                  0, except the two pseudoinstructions of implicit
                                         VS-stage PTE accesses
WFI in VS-mode with ``VTW`` = 1          virtual-instruction exception at once
A/D update                               by hardware in both stages; no Svadu
                                         (``henvcfg.ADUE`` reads 0)
G bit of G-stage PTEs                    ignored
``hedeleg`` bits 18 and 19               read-only 0 (guest hardware errors go to HS)
VSXL, UXL, VSBE                          read-only: 64-bit, little-endian
Caching of G-stage translations          L2 TLB leaves (kind G) and walk-cache non-leaves;
                                         final entries combine both stages
=======================================  ==================================================

Test plan
---------

Expected values come from Spike (``--isa`` with H) or from a reference model written from this
chapter and the specification, never from the RTL.

- ``hyp_two_guests`` (C, built with the project's gcc): an HS-mode hypervisor with two guests,
  each an S-mode kernel with Sv39 VS page tables (4 KB, 2 MB and 1 GB pages) over an Sv39x4
  G stage of its own VMID; guest switches through ``hstatus.SPV``/``SPVP`` and SRET; guest-page
  faults served by mapping the page on demand (``htval`` and ``htinst`` checked by the handler);
  virtual-instruction exceptions for WFI, SRET and ``satp`` under ``VTW``, ``VTSR``, ``VTVM``
  and for an H CSR access from VS; VS timer and software interrupts injected through ``hvip``
  and delegated through ``hideleg``; HLV, HLVX and HSV into guest memory from HS-mode and from
  U-mode with ``HU``; HFENCE.VVMA and HFENCE.GVMA after remaps of each stage; MRET into a guest
  with ``MPV``; traps into M from V = 1 with ``mtval2`` and ``mtinst``. Compared with Spike on
  every retired instruction, both Application configurations; the Management run checks that
  the same instructions are illegal.
- ``rand_vs_<seed>``: random VS/VU streams (the ``rand_vmp`` generator with a G stage under
  each guest, random G-stage permissions, U clear on some G leaves, A/D clear in both stages,
  random ``vsstatus.SUM``/``MXR`` and ``mstatus.MXR``), four seeds, compared with Spike.
- Races (each with a cover point the suite requires above zero): HFENCE.GVMA and HFENCE.VVMA
  while a nested walk's compare-and-swap is in flight (``mmu_hfence_ad``); a guest-page fault
  at the ROB head in the cycle of a mispredict; a VS interrupt raised through ``hvip`` in the
  cycle of an SRET into the guest; a debug halt that meets a nested walk (``dbg_halt_walk``
  with V = 1); both walkers walking nested at once (``mmu_dual_nested_walk``).
- MMU unit testbench: the reference model gains the two-stage walk written from this chapter
  and the specification (VS and G stages, Sv39x4 root, U of G leaves, MXR of both levels,
  guest-page fault values); random guest page tables for two VMIDs; the fences of each kind with
  the page-table change each orders; parity injection into the new fields, checked against the
  scrub bounds; cover points: nested walks on both walkers at once, G-stage L2 TLB hits,
  walk-cache hits of both stages, final entries of the smaller page size, guest-page faults of
  each access type from each stage, A/D updates of both stages (some failing).
- Safety: ``safety_vm_walk`` run in a guest (``safety.*.l2tlb_inj_guest``, ``wc_inj_guest``,
  ``utlb_inj_guest``): injections with V = 1, traces identical to Spike, corrected records.
- Configuration: ``make lint`` and ``make elab`` of all three tops; the Management unit
  synthesis check under "Configuration".
