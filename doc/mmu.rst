MMU: micro-TLB
==============

Function
--------

``elm_tlb`` (``rtl/mmu/elm_tlb.sv``) is the fully associative micro-TLB used as the ITLB
(``Entries = Cfg.ItlbEntries``, one port, ``IsInstr = 1``) and as the DTLB
(``Entries = Cfg.DtlbEntries``, one port per address pipe). It translates and checks the
physical memory attributes (PMA) of each access. The L2 TLB, the walkers, the walk cache and
PMP are not built yet.

=============  ===========  ==========
Entries        Application  Management
=============  ===========  ==========
ITLB           16           4
DTLB           32, 2 ports  8, 1 port
=============  ===========  ==========

Timing
------

A request ``req_i[p]`` in cycle t is compared with every entry in cycle t (the caller drives
it from a register: the I-cache from its F1 address register, the LSU in M1); the response
``rsp_o[p]`` is registered and valid in cycle t+1. There is no backpressure: ``rsp.hit = 0``
asks the caller to replay.

Translation modes
-----------------

The effective privilege is the current privilege, or ``mstatus.MPP`` for loads and stores
when ``mstatus.MPRV`` is set. With an effective privilege of M, or ``satp.MODE`` Bare, the
translation is the identity: ``paddr = vaddr[55:0]``; an address with a nonzero bit above
bit 55 is an access fault. With ``satp.MODE`` Sv39 and an effective privilege below M, the
walk is not built: the response is a page fault.

Entries and fill
----------------

Each entry holds an identity 4 KB page (PA[55:12]) and its PMA attributes, so that the PMA
region compare is not on the lookup path once the page is present. A lookup miss answers
``hit = 0``; in the next cycle the registered miss page goes through ``elm_pma_lookup`` and is
written into the first invalid entry, else the entry of a round-robin pointer. A lookup of the
page being filled in that cycle is answered from the fill (fill bypass), so a miss costs one
replay cycle and no page enters two entries. With two ports missing in the same cycle, port 0
fills first and port 1 replays.

Access check
------------

An access fault is reported when no PMA region matches or the region forbids the access:
execute for ``AccFetch``, read for ``AccLoad``, write for ``AccStore``. The PMA attributes are
returned in ``rsp.pma`` (device, cacheable, AMO).

Flush
-----

``flush_i`` (SFENCE.VMA, satp, PMP or PMA change) invalidates every entry and the pending
fill; a lookup in the flush cycle answers ``hit = 0``.

Assertions
----------

At most one entry matches a lookup; a fill never writes a page already present; the response
valid follows the request valid; never a page fault and an access fault together.

What was run
------------

Verilator ``-Wall`` and slang lint clean (a wrapper with the Application DTLB, the Management
DTLB and ITLB), Yosys ``check -assert`` clean. Exercised as the ITLB inside the I-cache smoke
test (bare M-mode fetches, access faults outside the PMA regions). No test of its own.

Not built
---------

Sv39 entries (virtual page, ASID, global, permissions, page size), the L2 TLB and walkers,
PMP, SFENCE.VMA by address or ASID, parity on entries.
