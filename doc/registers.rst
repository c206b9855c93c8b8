Control and status registers
============================

This chapter lists every CSR of the core: address, privilege, fields, reset value and the
legal values of WARL fields. The CSR file is in the commit unit (``rtl/commit``).

Access rules
------------

An access raises an illegal-instruction exception when:

* the address is not in the tables below;
* ``addr[9:8]`` is above the current privilege (``0`` U, ``1`` S, ``3`` M);
* it writes a read-only CSR (``addr[11:10] == 3``); CSRRS/CSRRC with ``x0`` (or a zero
  immediate) do not write;
* it accesses ``fflags``, ``frm`` or ``fcsr`` while ``mstatus.FS`` is Off (or the FP unit is
  not present: ``FpuPresent`` of ``elm_pkg``, 1 in this release);
* it reads a user counter ``0xC00 + n`` below M-mode with ``mcounteren[n] = 0``, or in
  U-mode with ``scounteren[n] = 0``;
* it accesses ``satp`` in S-mode with ``mstatus.TVM = 1``.

Writes to WARL fields keep only legal values as described per register. Unless stated,
reset values are zero. Every CSR of the core has a reset value, the scratch, trap-vector, epc,
cause and tval CSRs, ``dpc``, ``dscratch0/1`` and ``tdata2`` included: a read before the first
write gives the reset value (the same in both copies of the split-lock top, lockstep chapter).
``errinfo``, ``erraddr`` and ``errsynd`` of an empty record read 0 (the record's payload flops
have no reset; the read is masked with the record's valid bit). The integer and FP registers
(not CSRs) read 0 until their first write, by a program or by the debugger's abstract
commands (EXU chapter).

Floating-point CSRs
-------------------

=======  ========  ==========================================================================
Addr     Name      Fields
=======  ========  ==========================================================================
0x001    fflags    [4:0] NV DZ OF UF NX, accrued by retiring FP instructions
0x002    frm       [2:0] rounding mode, any value stored
0x003    fcsr      [7:5] frm, [4:0] fflags
=======  ========  ==========================================================================

A write of any of them sets ``mstatus.FS`` to Dirty, and so does the retirement of an
instruction that writes an FP register or accrues a nonzero flag (the flags of each FP
instruction travel in its ROB entry and are ORed into ``fflags`` when it retires). ``mstatus.SD``
reads 1 while FS is Dirty. With FS Off every F and D instruction (FP loads and stores
included) and every access to these CSRs raises an illegal-instruction exception. A write of
``frm`` or ``fcsr`` executes at the ROB head and refetches the younger instructions, so a
DYN rounding mode is resolved with the new value; decode raises illegal instruction for the
static modes 101 and 110 and for DYN while ``frm`` holds 101, 110 or 111. ``misa`` reports F
and D. Without the FP unit (``FpuPresent = 0``) these CSRs do not exist; ``mstatus.FS`` stays
writable (S-mode software may use it to emulate FP state, as the privileged specification
allows when S-mode is implemented).

Supervisor CSRs
---------------

=======  ===========  =======================================================================
Addr     Name         Fields and behavior
=======  ===========  =======================================================================
0x100    sstatus      view of mstatus: SIE, SPIE, SPP, FS, SUM, MXR writable; UBE, VS, XS
                      read zero; UXL = 2 read-only; SD
0x104    sie          view of mie restricted to the bits set in mideleg
0x105    stvec        [63:2] BASE, [0] MODE (0 direct, 1 vectored); bit 1 reads zero
0x106    scounteren   [31:0] writable
0x10A    senvcfg      [0] FIOM writable; other fields read zero (Spike keeps FIOM zero: the
                      value is checked by ``irq_s``, not against Spike)
0x140    sscratch     64 bits
0x141    sepc         [63:1]; bit 0 reads zero
0x142    scause       64 bits: every value written is kept (WLRL)
0x143    stval        64 bits
0x144    sip          view of mip restricted to mideleg; only SSIP writable (when delegated)
0x180    satp         [63:60] MODE, [59:44] ASID, [43:0] PPN. MODE WARL: Bare (0) and
                      Sv39 (8) are accepted; a write with any other MODE has no effect
                      at all
=======  ===========  =======================================================================

Machine CSRs
------------

=========  =================  ===============================================================
Addr       Name               Fields and behavior
=========  =================  ===============================================================
0x300      mstatus            see below
0x301      misa               read-only: MXL = 2 (RV64), extensions A, C, D, F, I, M, S, U
                              (``0x8000_0000_0014_112D``); writes ignored
0x302      medeleg            writable bits 1-9, 12, 13, 15, 18, 19; bit 0 (misaligned
                              fetch: cannot occur with C), 11 (ECALL from M), 10, 14, 16
                              and 17 read zero (as on Spike; 18 is never raised)
0x303      mideleg            writable SSI (1), STI (5), SEI (9); others read zero
0x304      mie                writable SSIE, MSIE, STIE, MTIE, SEIE, MEIE and bit 16 (bus
                              error); others read zero
0x305      mtvec              [63:2] BASE, [0] MODE (0 direct, 1 vectored); bit 1 reads zero
0x306      mcounteren         [31:0] writable
0x30A      menvcfg            [0] FIOM writable; other fields read zero (see senvcfg)
0x320      mcountinhibit      CY (0), IR (2), HPM3-HPM10 (3-10) writable; others zero
0x323-33F  mhpmevent3-31      3-10: [4:0] event selector (table below), WARL: a value
                              that is not a selector stores 0; 11-31 read zero, writes
                              ignored
0x340      mscratch           64 bits
0x341      mepc               [63:1]; bit 0 reads zero (C is implemented)
0x342      mcause             64 bits: every value written is kept (WLRL)
0x343      mtval              64 bits
0x344      mip                see below
0x3A0      pmpcfg0            entries 0-7, one byte each
0x3A2      pmpcfg2            entries 8-15
0x3A4-3AE  pmpcfg4-14         even addresses: read zero, writes ignored; odd pmpcfg addresses
                              do not exist in RV64
0x3B0-3BF  pmpaddr0-15        [53:0] = physical address bits 55:2; grain 4 KiB (see PMP
                              entries)
0x3C0-3EF  pmpaddr16-63       read zero, writes ignored
0x7C0-7CF  safety CSRs        safety unit (see below)
0xB00      mcycle             64-bit cycle counter
0xB02      minstret           64-bit retired-instruction counter
0xB03-B0A  mhpmcounter3-10    64-bit event counters
0xB0B-B1F  mhpmcounter11-31   read zero, writes ignored
0xF11      mvendorid          ``Cfg.MvendorId`` (0)
0xF12      marchid            ``Cfg.MarchId`` (0)
0xF13      mimpid             ``Cfg.MimpId`` (Application 0x10000, Management 0x10001)
0xF14      mhartid            ``hart_id_i``
0xF15      mconfigptr         0
=========  =================  ===============================================================

mstatus
~~~~~~~

=======  ======  ===========================================================================
Bits     Field   Behavior
=======  ======  ===========================================================================
1        SIE     writable
3        MIE     writable; cleared by a trap into M-mode, restored by MRET
5        SPIE    writable
6        UBE     read zero (little endian)
7        MPIE    writable
8        SPP     writable
10:9     VS      read zero
12:11    MPP     WARL: M (3), S (1), U (0); the reserved value 2 is written as U
14:13    FS      writable (Off, Initial, Clean, Dirty); set to Dirty by FP state changes
                 (writable also without the FP unit, since S-mode is implemented)
16:15    XS      read zero
17       MPRV    writable; cleared by MRET to a mode below M and by SRET
18       SUM     writable
19       MXR     writable
20       TVM     writable
21       TW      writable
22       TSR     writable
33:32    UXL     2, read-only
35:34    SXL     2, read-only
63       SD      read-only: FS == Dirty
=======  ======  ===========================================================================

Reset: privilege M, all writable fields zero (MIE = 0, MPRV = 0, MPP = U, FS = Off).

mip
~~~

=====  ======  ==============================================================================
Bit    Name    Behavior
=====  ======  ==============================================================================
1      SSIP    software bit, writable; read value ORed with the S software interrupt line
3      MSIP    read-only, M software interrupt line
5      STIP    software bit, writable; read value ORed with the S timer line
7      MTIP    read-only, M timer line
9      SEIP    software bit, writable; read value ORed with the S external line
11     MEIP    read-only, M external line
16     BUSERR  set by a bus-error interrupt pulse (sticky); cleared by writing 0 to it (a
               pulse in the same cycle wins)
=====  ======  ==============================================================================

CSRRS and CSRRC on mip (and sip) modify only the software bits: the lines do not take part
in the read-modify-write.

Counters and user views
-----------------------

=========  ===============  ===============================================================
Addr       Name             Behavior
=========  ===============  ===============================================================
0xC00      cycle            read-only view of mcycle
0xC01      time             ``time_i``
0xC02      instret          read-only view of minstret
0xC03-C1F  hpmcounter3-31   read-only views (11-31 read zero)
=========  ===============  ===============================================================

A write to minstret or to an mhpmcounter by a CSR instruction is seen by the next
instruction: the writing instruction does not count itself (its retirement, and for an
mhpmcounter every commit event of its retirement cycle, its flush included). A CSR write to a
counter wins over its increment in the same cycle: mcycle and minstret drop that cycle's
increment, an mhpmcounter the events of the write cycle. Both kinds of event reach the
counters one cycle after their cycle: commit events (1 to 10) from the registered retirement
report, the other units' events (11 and up) registered at the counters' input (18, taken
from the registered report, one cycle more). The counters count in every privilege mode.

Event selectors (``mhpmevent3`` to ``mhpmevent10``, bits 4:0; values 23-31 are not
selectors and store 0). Events 11 and up come from ``elm_perf_events_t``; the unit named
drives the field (an event whose unit does not drive it yet counts nothing):

=====  ==========================================================
Value  Event (per cycle)
=====  ==========================================================
0      none
1      cycle without retirement
2      loads retired
3      stores retired
4      checkpointed branches and indirect jumps retired
5      exception taken
6      interrupt taken
7      commit flush of any kind
8      ROB empty
9      ROB head allocated but not complete
10     instructions retired
11     branch resolution with a mispredict (ALU0, including wrong-path branches)
12     I-cache line refill requested: demand miss or next-line prefetch (top level)
13     D-cache line refill requested: load, store or atomic miss, or stride prefetch
       (top level; event 20 counts the prefetches alone)
14     instruction micro-TLB miss (MMU)
15     data micro-TLB miss (MMU)
16     L2 TLB miss (MMU)
17     page-table walk started (MMU)
18     memory-ordering refetch at the ROB head (commit)
19     dispatch stalled by a full issue queue (rename)
20     line prefetch issued (D-cache prefetcher)
21     dispatch stalled by a full ROB (rename)
22     decode found the fetch queue empty (decode)
=====  ==========================================================

Every event is driven in this release; ``hpm_counters`` checks events 11, 19, 21 and 22
against bounds, the others are not checked by a test.

PMP entries
-----------

Each pmpcfg byte: [0] R, [1] W, [2] X, [4:3] A (OFF, TOR, NA4, NAPOT), [6:5] read zero,
[7] L. W is kept only together with R (W without R clears W). A locked entry ignores writes
to its pmpcfg byte and to its pmpaddr; pmpaddr ``i`` also ignores writes when entry ``i+1``
is locked with A = TOR. Locks clear only at reset.

The grain is 4 KiB (G = 10): A = NA4 is not selectable (a write of NA4 gives NAPOT);
pmpaddr bits 8:0 read as ones under NAPOT and bits 9:0 read zero under OFF and TOR (the
written bits are kept and reappear when the mode changes). The 16 entries, as read, go to
the MMU on ``pmp_o`` of ``elm_commit``, which performs the checks. Spike runs with
``--pmpregions=16 --pmpgranularity=4096``.

Custom safety CSRs
------------------

The custom M-mode read/write range 0x7C0-0x7CF is forwarded to the safety unit (see the
safety chapter); 0x7CB-0x7CF read zero and ignore writes. M-mode only (lower modes: illegal
instruction). Reset value 0 unless given.

=======  ============  ==========================================================================
Addr     Name          Fields
=======  ============  ==========================================================================
0x7C0    errsel        [2:0] record select (RW)
0x7C1    errinfo       selected record (RO): [0] valid, [3:2] severity (0 corrected,
                       1 uncorrected, 2 fatal), [11:8] source, [47:32] count (saturating).
                       Write with bit 0 set: clear the selected record
0x7C2    erraddr       selected record (RO): address (physical address; physical register
                       number for a register file)
0x7C3    errsynd       selected record (RO): [15:0] syndrome (ECC syndrome, AXI response code;
                       timeouts: {operation, ID})
0x7C4    errstatus     [7:0] record valid bits (RO); [8] table overflow, [9] queue overflow
                       (write 1 to either clears both); [16] write 1: clear every record and
                       both overflow bits; RO: [24] fatal raised, [25] safe-state stop, [26]
                       drain limit reached (abandon), [27] safe state granted, [28] watchdog
                       expired
0x7C5    errfatalmask  [15:0] sources escalated to fatal (bit = source number); [31] write 1:
                       raise fatal (sticky)
0x7C6    injsel        [3:0] injection array select (RW): 0 I-cache tags, 1 I-cache data,
                       2 D-cache tags, 3 D-cache data, 4 L2 TLB, 5 walk cache, 6 integer
                       register file, 7 FP register file, 8 ITLB, 9 DTLB (10 to 15 select
                       nothing); [17:8] armed bit per array (RO)
0x7C7    bustimeout    [7:0] response timeout in ticks (0 = timers off); [31:16] tick divider:
                       one tick every divider + 1 core cycles
0x7C8    wdoglimit     [31:0] commit watchdog limit in reference cycles (0 = off)
0x7C9    safectrl      [15:0] safe-state drain limit, [31:16] quiescence limit, in reference
                       cycles (reset 256 and 1024)
0x7CA    injctl        injection of the array selected by injsel: [0] arm (one-shot, clears
                       when used), [1] double, [2] any index, [15:8] bit position, [31:16]
                       index
=======  ============  ==========================================================================

Sources: 1 I-cache tag, 2 I-cache data, 3 D-cache tag, 4 D-cache data, 5 TLB, 6 integer
register file, 7 FP register file, 8 bus read error, 9 bus write error, 10 bus timeout,
11 commit watchdog. The header ``sw/elm_safety_regs.h`` gives the same map.

Debug and trigger CSRs
----------------------

See the debug chapter for the fields and their behaviour.

=======  ============  ==============================================================
Address  Name          Access
=======  ============  ==============================================================
0x7A0    tselect       M; index 0 to ``Cfg.DebugTriggers`` - 1
0x7A1    tdata1        M; mcontrol6 (type 6), icount (type 3), 15 off
0x7A2    tdata2        M; the compared address
0x7A3    tdata3        M; reads 0, writes ignored
0x7A4    tinfo         M, read-only; version 1, types 3, 6, 15
0x7A5    tcontrol      M; only with ``Cfg.Tcontrol`` (no shipped configuration; the test
                       configuration ``mgmt_tc``): mte (3), mpte (7), reset 0
0x7B0    dcsr          debug mode only; debugver 4, ebreakm/s/u, stepie, stopcount
                       (reset 1), stoptime 0, cause, mprven, nmip 0, step, prv
0x7B1    dpc           debug mode only; [63:1], the whole address; bit 0 reads zero
0x7B2    dscratch0     debug mode only (used by the Debug Module's sequences)
0x7B3    dscratch1     debug mode only (used by the Debug Module's sequences)
0x7B4    ddata0        debug mode only, custom: the Debug Module's arg0 (data1:data0)
0x7B5    ddata1        debug mode only, custom: the Debug Module's arg1 (data3:data2)
=======  ============  ==============================================================

Not implemented
---------------

Hypervisor CSRs, ``tcontrol`` (``0x7A5``) in the Application and Management configurations
(``Cfg.Tcontrol`` 0), ``mcontext`` and the other trigger context CSRs,
the RV32-only high halves (``0xC80`` to ``0xC9F``), ``stimecmp`` and the Sscofpmf overflow
bits are not implemented and raise illegal-instruction exceptions.
