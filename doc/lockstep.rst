Split-lock dual-core lockstep
=============================

Function
--------

``elm_lockstep`` (``rtl/lockstep``) is a top level with two ``elm_core`` instances of one
configuration (``u_core_a``, the main core, and ``u_core_b``, the second core) and the
comparators. The single-core tops ``elm_core_app`` and ``elm_core_mgmt`` stay as they are;
``elm_lockstep_app`` and ``elm_lockstep_mgmt`` bind the two configurations to the default
structs (file lists ``rtl/elm_lockstep_app.f`` and ``rtl/elm_lockstep_mgmt.f``). The cores are
unchanged inside: everything of this chapter is in the new top.

* Split mode: two independent cores. Port set A drives core A, port set B core B (each an AXI4
  master, a snoop channel, interrupt lines, time, hart ID, boot address, fault interface and
  safe-state handshake). Nothing is shared but the clocks and the reset.
* Lock mode: one logical core. Core A runs on port set A and drives its outputs; core B, the
  checker, runs the same inputs delayed by ``Delay`` core cycles (parameter, 2 by default) and
  its outputs are compared with core A's outputs delayed by the same amount. The checker's
  outputs never reach a port; the outputs of port set B are held at zero and its inputs are
  ignored.

Parameters: ``Cfg`` (``elm_pkg::elm_cfg_t``), ``axi_req_t``, ``axi_rsp_t``, ``snoop_req_t``,
``snoop_rsp_t`` (those of ``elm_core``), ``Delay`` (1 to 8, checked at elaboration) and
``FaultTol`` (reference cycles a fault output of the two copies may differ, 2 to 15).

Mode sampling
-------------

``lock_mode_i`` is a static strap, high for lock mode. It must be stable from before the reset
is asserted until after it is released (as ``hart_id_i`` and ``boot_addr_i`` are static).
The mode register ``lock_q`` loads the strap on every ``clk_i`` edge while the top's
synchronized reset (``elm_rst_sync`` on ``clk_i``) is low and on the first edge after it, and
holds it afterwards: the clock must run during reset, as the reset synchronizers of
``elm_core`` already require. The load enable is a flop of its own (``lock_ld_q``, set by the
reset, cleared at the first edge after it), not the reset net, whose fanout is every reset flop
of the top (physical chapter).

A change outside reset is fatal: ``lock_mode_i`` XOR ``lock_q`` crosses an ``elm_sync`` (reset
value 0, so the two cycles after the release read "no change") and sets the sticky
``mode_chg`` bit of the record and the lockstep error. The mode register keeps its value: the
cores go on in the mode of the reset until the next one.

Reset and the delay
-------------------

``rst_ni`` is synchronized once in the top (``u_rst_sync``, deasserted on ``clk_i``). Core A
takes the synchronized reset; core B takes it through a shift register of ``Delay`` flops
(asserted at once, released ``Delay`` cycles later), so that in lock mode core B starts
``Delay`` cycles after core A and every later event of B is the event of A ``Delay`` cycles
later. Both cores' reference-domain resets are derived inside ``elm_core`` from these.

Inputs of the checker (lock mode), each through registers of its own:

=================================== ===========================================================
Input of core B                     Source in lock mode
=================================== ===========================================================
``axi_rsp_i``, ``snoop_req_i``,     port set A, through ``Delay`` registers on ``clk_i``
``time_i``
interrupt lines                     port set A, synchronized once in the top (``elm_sync``),
                                    then ``Delay`` registers; core A takes the same
                                    synchronized lines without the delay
``hart_id_i``, ``boot_addr_i``      port set A (static)
fault acknowledges, safe-state      port set A, one register on ``clk_ref_i`` (the reference
grant                               domain has no ``Delay``-cycle step of its own)
=================================== ===========================================================

The interrupt lines are synchronized once, outside both cores, because two synchronizers of one
asynchronous line may resolve in different cycles: the two copies would take the interrupt at
different instructions and diverge without a fault. Core A's lines therefore pass two more
flops than in the single-core top (two core cycles of interrupt latency, in both modes). The
delay registers are reset (they carry valids).

What is compared
----------------

Every output of ``elm_core``, as whole packed structs, in output groups
(``elm_ls_pkg::elm_ls_grp_e``):

=============== ================================================= =============================
Group           Compared word                                     Domain
=============== ================================================= =============================
``LsGrpAxiAw``  ``aw_valid``, ``aw`` when ``aw_valid``             ``clk_i``
``LsGrpAxiW``   ``w_valid``, ``w`` when ``w_valid``                ``clk_i``
``LsGrpAxiAr``  ``ar_valid``, ``ar`` when ``ar_valid``             ``clk_i``
``LsGrpAxiRdy`` ``b_ready``, ``r_ready``                          ``clk_i``
``LsGrpSnpCr``  ``cr_valid``, ``cr`` when ``cr_valid``             ``clk_i``
``LsGrpSnpCd``  ``cd_valid``, ``cd`` when ``cd_valid``             ``clk_i``
``LsGrpSnpRdy`` ``ac_ready``                                      ``clk_i``
``LsGrpDmiRsp`` ``rsp_valid``, ``data`` and ``resp`` when         ``clk_i``
                ``rsp_valid``
``LsGrpDmiRdy`` ``req_ready`` of the DMI request channel          ``clk_i``
``LsGrpFltCls`` ``fault_cls_o``: the counts of the uncorrected    ``clk_i``
                and the fatal class (the corrected class is not
                compared: below)
``LsGrpFault``  ``safe_state_req_o`` (the fault outputs           ``clk_ref_i``
                ``fault_uncorrected_o`` and ``fault_fatal_o`` are
                compared as their classes' counts,
                ``fault_corrected_o`` is combined: below)
=============== ================================================= =============================

Don't-care rule: a channel's payload is compared only while its valid is high (the valid itself
always). The AXI4 specification (AMBA AXI and ACE Protocol Specification, section A3.2) gives
the payload a meaning only with its valid; an upset of a payload flop while the valid is low
cannot reach the system, and comparing it would turn a harmless upset into a fatal stop.
Moreover the datapath registers of ``elm_core`` behind a valid have no reset (the coding rules:
control state reset, datapath registers with enables), so a payload held while its valid is low
is the left-over of a register's random power-up value and differs between the two copies
without any fault (the testbench sees this on the retire slots, whose invalid slots differ).
Both copies reset every flop that drives a valid; the payloads are compared from the first
valid. Nothing else is masked. Architectural state that software or the debugger can read
before its first write reads the same value in both copies: the CSRs, the trigger and debug
registers, the counters and the Debug Module's registers are reset (commit and debug
chapters); the integer and FP register files and the safety records' payload have flops without
a reset whose reads are masked: a register not written since reset reads 0 (EXU chapter), an
empty record reads 0 (safety chapter). Tests: ``lockstep.*.csr_reset`` (the program reads the
CSRs first), ``lockstep.*.dbg_reset`` (the debugger halts the hart before its first
instruction and reads every GPR, FPR, ``fcsr``, the CSRs without a write and every record:
reset values, no lockstep error) and ``lockstep.mgmt.dbg_halt``.

The compare starts in the cycle core B leaves reset (``cmp_en`` = lock mode and core B's reset
released): from then on the delay line holds core A's outputs of its cycles out of reset. Before
it, core B's outputs in reset (constant readies) would be compared with the delay line's reset
value.

A new output port of ``elm_core`` is one more group (as the DMI response and ready were): a value in
``elm_ls_grp_e`` (``LsNumGroups`` follows), one more ``elm_ls_cmp_group`` instance in
``elm_ls_compare`` with its valid and payload, and the port's connection and delay in
``elm_lockstep``.

Compare pipeline (core domain)
------------------------------

``elm_ls_compare`` holds one ``elm_ls_cmp_group`` per group. Core A's outputs pass ``Delay``
registers in ``elm_lockstep``; then, in every group:

======= ====================================================================================
Stage   Work
======= ====================================================================================
C0      both copies' qualified words registered at the comparator's boundary (the cores and
        the comparator are separate blocks placed apart: the wires between them get a cycle)
C1      XOR and OR of every 64-bit chunk of the word, one flop per chunk
C2      OR of the chunk flops: the group's mismatch flop
C3      (``elm_ls_record``) OR of the groups: the sticky lockstep error and the record
======= ====================================================================================

A stage holds at most one 64-bit XOR-OR (seven gate levels) or an OR of at most eight flops,
within 2.5 ns at the slow corner with a wide margin (figure below). The widest group is the W
channel (146 bits, three chunks).

Bound from a differing output to the fatal output
-------------------------------------------------

Let core A drive a value at its port in core cycle t that core B does not drive in cycle
t + ``Delay``. The lockstep error flag and the record are set at the end of cycle
t + ``Delay`` + 3 (stages C0 to C3), visible in cycle t + ``Delay`` + 4: 6 core cycles with
the default delay. The flag crosses to ``clk_ref_i`` through an ``elm_sync`` (two flops) and
sets the lockstep fatal register and the safe-state request register: three reference edges,
four when the first synchronizer flop resolves late, the first within one reference period.

Bound: ``fault_fatal_o`` and ``safe_state_req_o`` rise at most ``Delay`` + 4 + 4 x R core cycles
after the first differing output, with R the ratio of the reference period to the core period
(4 at 400 MHz and 100 MHz): **22 core cycles** for the default delay. Exception: if the fatal
output was raised and acknowledged before (a fatal of the core's own) and the acknowledge is
still high, the fatal output rises again when the acknowledge falls (the four-phase rule of the
safety chapter); the safe-state request does not wait.

Fault classes (core domain) and the safe-state request (reference domain)
-------------------------------------------------------------------------

The fault outputs of ``elm_core`` are reference-domain flops with a four-phase acknowledge,
fed from the core domain through synchronizers: the safety unit keeps, per fault class
(corrected, uncorrected, fatal), a Gray count of the core cycles with an event of that class
and carries it bit by bit into its reference domain, which raises the output on every change
(safety chapter). Core B's events reach its synchronizers ``Delay`` core cycles later and may
be taken one reference edge later; its acknowledges are core A's, one reference cycle later.
An event that reaches core A's reference domain in the reference cycle in which the
acknowledge rises may then be covered by the raised output in one copy and signalled as a new
episode in the other (core B sees the event 0 or 1 reference edges after core A, its
acknowledge always one edge later; no fixed delay of the acknowledge aligns both cases): the
two copies' output levels may differ for a whole episode without any fault.

The levels are therefore not compared. ``elm_core`` presents the safety unit's core-domain
counts on ``fault_cls_o`` (``elm_fault_cls_t``: registers of the safety unit, the ones that
drive its synchronizers), and the lockstep top compares the counts of the uncorrected and the
fatal class of core A, delayed, with core B's in the core-domain group ``LsGrpFltCls``, every
cycle and without a tolerance: the two copies' counts advance exactly ``Delay`` cycles apart,
whatever the acknowledges do. A class event of one copy alone is a mismatch within the
core-domain bound (22 core cycles). The corrected class is not compared (below).

The safe-state request stays compared in the reference domain (``LsGrpFault``): it is set
once by the safety unit's sequencer and held until reset, with no acknowledge to coalesce
with, and it is the one carrier of the commit watchdog, a reference-domain source without a
count. Its two copies may differ for one or two reference cycles around an edge (the
sequencer's steps cross domains); ``elm_ls_ref`` registers both copies' requests on
``clk_ref_i`` and counts the consecutive reference cycles in which they differ; a count that
reaches ``FaultTol`` (4 by default) sets the sticky fault-group mismatch. Bound: ``FaultTol``
+ 3 reference cycles from the first differing level to the fatal output (28 core cycles at
4:1). The mismatch crosses back to ``clk_i`` through an ``elm_sync`` into the record.

Corrected output (lock mode). A corrected fault leaves the copy's results right, so the
corrected output of one copy alone is no mismatch (error containment, below). ``elm_ls_ref``
combines the two copies' corrected outputs into the port's ``fault_corrected_o``: a rise of
either copy's output is a corrected event; a rise of the other copy within ``FaultTol``
reference cycles is the same event (a fault corrected in both copies, ``Delay`` core cycles
apart). The port's output is a register of ``elm_ls_ref`` with the four-phase rule of the
safety chapter on ``fault_corrected_ack_i`` (raised at an event with the acknowledge low,
covered while raised, pending while the acknowledge is high), one reference cycle later than a
core's own output. The record says which copy corrected: ``corr_a`` (a rise of core A left alone
for ``FaultTol`` cycles), ``corr_b`` (the same for core B), ``corr_both``. In split mode the port
takes core A's output as it is.

For the corrected output the coalescing above is a second episode at the port or a one-copy
bit in the record, no error. A ``safe_state`` sequence of a core's own fatal also crosses from
the reference domain back to the core domain (stop, abandon); after a core's own fatal the two
copies may step apart and the compare may add a lockstep error to the fatal already raised.

Fault interface and clock domain of the lockstep fatal
------------------------------------------------------

The lockstep error is a core-domain flop; the ports ``fault_*_o`` and ``safe_state_req_o`` are
in the ``clk_ref_i`` domain (safety chapter). In ``elm_ls_ref`` (on ``clk_ref_i``, reset by its
own ``elm_rst_sync``):

* ``fault_corrected_o`` of port set A: the combined corrected register of lock mode (above),
  core A's output in split mode.
* ``ls_fatal_q`` rises on the synchronized lockstep error or the fault-group mismatch, only
  while ``fault_fatal_ack_i`` is low, falls when the acknowledge is high, and rises once per
  reset (the error is sticky). ``fault_fatal_o`` of port set A is core A's ``fault_fatal_o`` OR
  ``ls_fatal_q``: two reference-domain flops, so the output stays in the reference domain and
  follows the four-phase handshake (each source falls only on the acknowledge and rises only
  with it low).
* ``ls_req_q`` is set by the same events and held until reset; ``safe_state_req_o`` of port set
  A is core A's request OR ``ls_req_q``.
* The grant (``safe_state_gnt_i``) goes to core A as it comes; in lock mode it also crosses to
  ``clk_i`` (``elm_sync``), and after a lockstep error the top starts no new AXI (AW, W, AR) or
  snoop response (CR, CD) handshake on port set A: the system has granted the safe state, and
  the cores, which do not know of the lockstep error, could otherwise go on issuing. A valid
  already shown without its ready stays up until its handshake (neither AXI, AMBA AXI and ACE
  Protocol Specification section A3.2, nor the snoop channel lets a master withdraw a valid),
  as in the single-core safe-state block (safety chapter): a register per channel marks a port
  valid that was high without its ready at the last edge, and only such a valid passes; core A
  holds valid and payload until ready. A W burst whose AW was taken is not completed after the
  grant (no new W handshake starts), like the single-core block.

Error record (status port)
--------------------------

The specification's decision: the record is a status port of the top, ``ls_status_o``
(``elm_ls_status_t``, ``clk_i`` domain, registered), which the integration maps into a register
of the system's safety manager. It is not a CSR of core A, because the cores are unchanged and
a record inside one copy would be a state the other copy does not have.

================== ==========================================================================
Field              Meaning
================== ==========================================================================
``lock``           the mode sampled at reset
``err``            lockstep error: set with the first mismatch, the mode change or the
                   self-test, cleared only by reset
``selftest``       the self-test injection was applied (the error is the test's)
``mode_chg``       ``lock_mode_i`` changed outside reset
``first``          one bit per group: the groups that differed in the cycle the error was set
``seen``           one bit per group: every group that differed since reset
``corr_a``         a corrected fault of core A alone (no rise of core B's corrected output
                   within ``FaultTol`` reference cycles); no error
``corr_b``         a corrected fault of core B alone; no error
``corr_both``      a corrected fault of both copies; no error
================== ==========================================================================

The three corrected bits are sticky reference-domain flops, synchronized into ``clk_i``
(``elm_sync``) for the port; the cores' own error records (the safety chapter) keep the
source, address and count of each correction.

Comparator self-test
--------------------

``ls_selftest_i`` (``clk_i``, level): its first rising edge after reset (one-shot) inverts bit 0 of
core B's qualified word of every core-domain group in stage C0 for one cycle, and, through an
``elm_sync`` into the reference domain, forces a difference on the fault group's compared
signal (the safe-state request) until the fault-group mismatch is set. Every group's tree, the error
flag, the record (all groups in ``first``, ``selftest`` set), both crossings, the fatal output and
the safe-state request are exercised at run time. The error is sticky like any other: the self-test
is run after reset, before the application starts, and followed by a reset (the test of the
comparator, not of the cores).

Protection of the comparator's own state
----------------------------------------

* The lockstep error is held in two flops (``err_q``), OR-ed: an upset of one copy sets the
  error (a false stop), a stuck-at-0 of one copy is masked by the other.
* The compare pipeline flops are not duplicated: an upset gives at most a one-cycle false
  difference (a fatal stop) or hides one cycle of a difference; a copy that diverges keeps
  differing in the following cycles. Latent faults of the trees are found by the self-test.
* The record bits are single flops, set-only until reset.

Error containment
-----------------

* The error records, the injection and the correction of the two copies stay consistent in
  lock mode: both copies execute the same CSR writes, so an injection armed by software flips
  the same bit of the same write in both; the corrections, records and fault outputs follow in
  both copies, ``Delay`` core cycles apart. A corrected array error in both copies is no
  mismatch (test ``lockstep.mgmt.ecc_both``).
* A fault in only one copy that changes an output is a mismatch.
* A fault corrected by ECC in one copy only is no mismatch as long as the correction leaves
  that copy's compared outputs as they would have been: the copy's results are right, and its
  corrected output is combined, not compared (fault group, above). The correction gives a record
  in that copy's safety unit (source, address, count) and ``corr_a`` or ``corr_b`` in the
  lockstep record, and raises the port's corrected output.
* A correction that changes the copy's timing (a refetch, a refill, a walk again) moves that
  copy's later bus requests against the other copy's. The lockstep compares cycle by cycle and
  cannot tell a correction's delay from a fault's: such a correction is a mismatch at the first
  output it moves, and the stop is the design's answer (the record names that group). Making
  every correction timing-neutral would need in-line correction in the arrays' read paths
  (for the integer register file: the SECDED correction of ``elm_secded_72_64_dec`` in the I1
  read path, whose unit ``elm_exu`` has 55 to 71 ps of slack at 2.5 ns, physical chapter), or
  the same recovery forced on the other copy, which the main core cannot take: it is
  ``Delay`` cycles ahead and has already retired the instruction when the checker finds its
  error.
* Which arrays (from the recovery rules of the safety, D-cache and MMU chapters):

  ============================== =========================================== ============
  Array, error                   Recovery, lockstep result                   Test
  ============================== =========================================== ============
  integer register file,         reported and scrubbed, no refetch (the data ``flip_chk``
  single-bit error in a check    bits as read were right): masked, no
  bit                            mismatch
  integer register file,         refetch of the reader: the copy's timing    ``flip_rf1``
  single-bit error in a data bit moves: mismatch; read only by a wrong-path
                                 uop: the completion dies with the uop, the
                                 scrub repairs the register, no mismatch
                                 (``lockstep.app.flip_rf1``)
  integer register file,         uncorrected output (and cause 19 when the   ``flip_rf2``
  double-bit error               reader retires) in that copy alone:
                                 mismatch
  FP register file, single-bit   refetch (``elm_fp_exu`` keeps the refetch   none
  error (data or check bit)      for check bits too): mismatch
  D-cache data, single-bit error the load completes with the corrected row   none
  at a load hit                  (no replay); the background scrub takes an
                                 RMW slot and may delay that copy's stores:
                                 not analysed to the cycle, so not claimed
                                 masked
  D-cache tag parity, data       invalidate and refill (a bus read in one    none
  double error of a clean line   copy): mismatch (AR group)
  I-cache tag or data parity     refill: mismatch (AR group)                 none
  TLB and walk-cache parity      invalidate, walk again (page-table reads):  none
                                 mismatch
  ============================== =========================================== ============

  A program that reads its safety records (``errstatus``, ``errinfo``) after a correction of
  one copy reads different values in the two copies, and diverges at the first output that
  depends on them: in lock mode the safety manager reads the lockstep record and the port's
  fault outputs, not the cores' CSRs.
* Core A's outputs reach the port in the cycle they are made: the compare is ``Delay`` + 4
  cycles behind and cannot stop a wrong value from leaving. Containment is the fatal output and
  the safe-state request within the bound, and the isolation of the port at the grant.

Physical
--------

``u_core_a``, ``u_core_b`` and ``u_compare`` are separate hierarchical blocks, for placement
apart (common-cause faults: a local upset or a supply droop hits one core). Every compare input
is registered at the comparator (stage C0) so that the wires between the blocks have a cycle.

Timing of the top with its cores as register stubs (``make -f syn/syn.mk synth-lockstep
CFG=<mgmt|app>``, physical chapter, section Split-lock top; slow corner, 2.5 ns, before
placement, as synthesized and after ``repair_design``): 7,063 cells (2,726 flip-flops) without
the cores, worst slack +186.0 ps (``lock_q`` to ``fault_corrected_b_o``: the mode gating of port
set B's reference-domain outputs, a crossing with a bound of one core period less the output
delay), no failing end point, in both configurations. Every path from a core output through
the delay lines and compare trees to the record and the fatal output is timed: worst between
the top's own core-domain registers +2106.9 ps (the CD group's C2 mismatch flop to
``u_record.first_q``, 6 levels); to the record port +1831.6 ps; from a core output +368.7 ps
(a fault level of core B to the gating of port set B, a crossing in the stub); from the top's
own reference-domain flops to the fault outputs +7801.8 ps.
The comparator alone (``make -f syn/syn.mk synth TOP=elm_ls_compare CFG=mgmt``, previous
release): 2,665 cells, worst slack +1786.7 ps, register to register +2133.6 ps.

Limits and hazards
------------------

* The DMI request of port set A reaches core B through the input delay line like the other
  inputs; the DMI port of port set A stays open after a lockstep error (for diagnosis), while no
  new AXI or snoop handshake starts after the grant (``lockstep.mgmt.dbg_halt`` drives it in lock
  mode; port set B's DMI port is idle in the bench).
* After the grant a W burst whose AW handshake was done is left incomplete (no new W handshake);
  the system has granted the safe state and is expected to reset or fence the bus.
* Interrupt latency is two core cycles longer on port set A than in the single-core top.
* After a core's own fatal the two copies may step apart in the safe-state sequence (not tested).
* The two-core top is timed with its cores as register stubs; the two cores flat were not
  synthesized (a single flat Application core does not finish on the machine, physical
  chapter), and no floorplan was made.

Tests
-----

``dv/tb/tb_elm_lockstep.sv`` instantiates ``elm_lockstep`` with the BFMs of the single-core
bench once per port set (AXI model, snoop BFM, safety BFM; the interrupt BFM on port set A) and
two commit logs (``elm_ls_commit_log``, one plusarg each: the commit monitor bound into every
``elm_core`` would open one file twice). ``run_test.py --tb lockstep`` compares both cores'
logs with Spike (the same program in lock mode, ``--prog-b`` in split mode). Independent of the
design's comparator, the bench compares core B's outputs with core A's of ``Delay`` cycles
before (valid-qualified, as above, with the uncorrected and fatal class counts), the two
copies' safe-state requests with the tolerance, and the valid retire slots (which must be
equal in lock mode), and measures the latency of the fatal output and the safe-state request
from the first difference against the bound above (22 core cycles for a core-domain group, 28
for the fault group). The debug transport model takes the top's reset input: its first
request reaches the Debug Modules while they are still in reset and waits for their
``req_ready``. Suite lines ``lockstep.*``:

==================================== ===========================================================
Test                                 Checks
==================================== ===========================================================
``lockstep.mgmt.isa_alu``,           lock mode, both logs equal to Spike's, no lockstep error,
``isa_fp``, ``kernel_sv39``,         retire slots of B equal to A's; ``coh_snoop``: a random
``coh_snoop``,                       program with clean snoops (the checker takes them delayed)
``lockstep.app.isa_alu``,
``isa_fp``, ``kernel_sv39``,
``coh_snoop``
``lockstep.mgmt.flip_rf1``,          one (two) data bits of the checker's register of the next
``flip_rf2``,                        retired integer write flipped at cycle 3000: the correction's
``lockstep.app.flip_rf2``            refetch (the uncorrected error) is the checker's alone; fatal
                                     and request within the bound of the first differing group,
                                     record names the group
``lockstep.app.flip_rf1``            one data bit of that register (Application, cycle 3000):
                                     only a wrong-path read of the checker sees it; its ECC
                                     completion is killed with the uop and the scrub repairs the
                                     register, so the checker's timing does not move: a record,
                                     ``corr_b``, no lockstep error, both logs equal to Spike's
``lockstep.app.flip_rob``            as ``lockstep.mgmt.flip_rob`` on the Application top
``lockstep.mgmt.flip_chk``,          check bit 66 of that register flipped at cycle 3000: the
``lockstep.app.flip_chk``            checker corrects it alone (record, scrub, no refetch); no
                                     lockstep error, the checker's corrected output and not the
                                     main core's, the port's corrected output raised, ``corr_b``
                                     and not ``corr_a`` in the record; both logs equal to Spike's
``lockstep.mgmt.flip_rob``           the exception flag of the checker's oldest ROB entry of
                                     bank 0 flipped: the checker traps alone
``lockstep.mgmt.ecc_both``           program ``safety_rf`` (software injections, corrected and
                                     uncorrected register-file errors, cause 19): records and
                                     fault outputs in both copies, ``corr_both`` in the record, no
                                     lockstep error
``lockstep.mgmt.selftest``,          self-test input at cycle 3000: every core-domain group in
``lockstep.app.selftest``            ``first``, ``selftest`` set, fatal and request
``lockstep.mgmt.iso``                the self-test's fatal, then the grant, with every read's AR
                                     ready held back 64 cycles (``+axi_ar_stall_*``): a valid of
                                     port set A waiting for its ready when the isolation starts
                                     (required), no new AW, W, AR, CR or CD valid for 4,000
                                     cycles from 4 cycles after the grant (a valid is high only
                                     if it was high without ready the cycle before), core A's own
                                     valids high in some of them, and the memory and snoop
                                     models' protocol checks on throughout (a valid dropped
                                     before its ready fails)
``lockstep.mgmt.dbg_halt``           lock mode with the debug transport model on port set A
                                     from the top's reset input (program ``ls_dbg_csrs``, which
                                     writes nothing first; three halts with register and CSR
                                     reads, ``stvec`` never written): the DMI groups compared
                                     every cycle, no lockstep error, both logs (fed instructions
                                     dropped) and the halt records equal to Spike's
``lockstep.mgmt.csr_reset``,         program ``ls_csr_reset``: ``mscratch``, ``sscratch``,
``lockstep.app.csr_reset``           ``stvec``, ``sepc``, ``scause``, ``stval``, ``mepc``,
                                     ``mcause``, ``mtval``, ``tselect`` and ``tdata2`` read
                                     before any write, with the random initial state of the
                                     flip-flops: both logs equal to Spike's (reset values 0), no
                                     lockstep error
``lockstep.mgmt.unc_b2b_1`` to       program ``safety_unc_b2b`` (uncorrected bus-error and
``_4``, ``_ack1``, ``_ack2``,        register-file events close together, sweeping their
``lockstep.app.unc_b2b_1``, ``_2``,  distance, also while the previous episode is being
``_ack1``                            acknowledged; seeds 1 to 4 of the random acknowledge
                                     delays, or the acknowledge 1 or 2 reference cycles after the
                                     output): the fault-class counts compared, no lockstep error,
                                     the program passes
``lockstep.mgmt.mode_change``        strap inverted at cycle 3000: ``mode_chg``, fatal, request
``lockstep.mgmt.reset``              reset under traffic at cycle 6000: the program re-runs in
                                     both copies, both logs equal to Spike's after the reset
``lockstep.mgmt.split``,             split mode: ``isa_alu`` on core A, ``isa_muldiv`` on core B,
``lockstep.app.split``               each on its own AXI model and compared with its own Spike run
==================================== ===========================================================

The flips are applied by the testbench to core B's state only (a hierarchical write into the
register-file array or the ROB status), never through a switch in the design.

What was run
------------

After the changes of the fault-class compare, the isolation, the reset values and the Debug
Module's ready, with the suite's runner on the model of ``dv-build-lockstep-mgmt``
(``run_suite.py --select`` on the ``lockstep.mgmt.*`` lines): every ``lockstep.mgmt.*`` line
passed but ``unc_b2b_2``, ``unc_b2b_3`` and ``unc_b2b_4``, which then stopped at the first
clock edge on a D-cache assertion tripped by the random initial state of their seeds; they
pass since the bench keeps the assertions off until its reset input rises (Tests). Measured:
``flip_rf2`` now ends in the ``LsGrpFltCls`` group, fatal and request 15 core cycles after the
first difference (bound 22; 25 cycles through the fault group before), ``flip_rf1`` and
``flip_rob`` 14 (AR group), ``selftest`` 13 with all 10 core groups in ``first``; ``iso``: one
valid of port set A waiting for its ready when the isolation started, held to its handshake, no
new valid in 4,000 cycles, core A's own valids held back in 38 of them, the memory and snoop
models' protocol checks on; ``dbg_halt``
(``ls_dbg_csrs`` writing nothing first, the transport model on the top's reset input): 3
halts, 2,956 DMI requests, halt latency 6 cycles, no lockstep error; ``csr_reset``: both logs
equal to Spike's; ``unc_b2b_1``, ``unc_b2b_ack1``, ``unc_b2b_ack2``: 5, 9 and 10 uncorrected
events of core A reached its reference domain in the cycle of the acknowledge's rise
(``COVER ls_flt_ack_race``), no lockstep error, retire slots equal in all 20,050 compared
cycles. The Application lockstep lines were not run after these changes (no core-build slot
in the time). The same bench and programs on the RTL before these changes (its fault-class
compare tied off in the bench): ``csr_reset`` failed (the program read a non-zero CSR),
``iso`` failed (the memory model's "AR valid dropped or payload changed before ready" at the
isolation), ``unc_b2b_1`` and ``unc_b2b_ack2`` failed with a lockstep error in the fault group
(the coalesced level), ``unc_b2b_ack1`` passed, and ``dbg_halt`` failed (the first DMI request
was lost in the Debug Module's reset: no instruction was fed).

Before these changes, with the suite's runner (``run_suite.py --select 'lockstep\.mgmt\.'``) on the
Verilator model of ``dv-build-lockstep-mgmt``: every ``lockstep.mgmt.*`` line passed (the
``dbg_halt`` line after the bench's fix of the transport model's reset and with its own
program, see below).
Measured (fatal and request after the first difference): ``flip_rf1`` 14 core cycles (first
differing output in the AR group 143 cycles after the flip: the checker's refetch; bound 22),
``flip_rf2`` 25 (the fault group, bound 28), ``flip_rob`` 14 (AR group 23 cycles after the
flip, bound 22), ``selftest`` and ``mode_change`` 13 from the injection. ``flip_chk``: the
checker's corrected output alone, the port's corrected output raised, ``corr_b`` set, no
lockstep error, both logs equal to Spike's (3,000 instructions). ``iso``: port set A's valids
low for 4,000 cycles after the grant, core A's own valids high in 2 of them (core A takes the
grant too and stops). ``ecc_both``: ``corr_both`` set, no error. ``kernel_sv39``: 58,525
compared cycles. In the fault tests the checker's own protocol assertions would stop the
simulation after its divergence (it then receives the responses to core A's requests): the
bench turns the assertions off at the first differing output of a fault test (Verilator
applies ``$assertoff`` to the whole model). From time 0 until its reset input rises the bench
keeps the assertions off: with random initial values a reset synchronizer may see no falling
edge of its input, and the flops behind it keep their random state until the first clock edge
applies the reset.

The debug transport model starts two cycles after its reset rises; on the lockstep top the
top's reset synchronizer adds a stage in front of core A's, and its first request reached the
Debug Module in reset (whose ``req_ready`` is high there) and was lost: the first run of
``dbg_halt`` saw no halt. The bench gives the model the top's synchronized reset. The
test runs ``ls_dbg_csrs``: 3 halts, 2,961 DMI requests, 201 register values equal to Spike's,
no lockstep error.

On the model of ``dv-build-lockstep-app`` (built before the bench's last changes: the
transport model's reset, the DMI handshake count and the wording of two messages, none of which
an Application line uses), every ``lockstep.app.*`` line passed: ``kernel_sv39`` (44,958
compared cycles), ``isa_alu``, ``isa_fp``, ``coh_snoop`` (476 snoops), ``flip_chk`` (the
checker's correction alone, no error, Spike equal), ``flip_rf1`` (see the table: the first run
expected a fatal and failed with "the program ended without the expected fatal"; the checker's
corrected output, its retire slots equal to the main core's in all 9,058 compared cycles and
both logs equal to Spike's showed a correction without a refetch, so the line now checks the
masked case), ``flip_rf2`` (fault group, 25 core cycles, bound 28), ``flip_rob`` (AR group 38
cycles after the flip, fatal 15 core cycles later, bound 22), ``selftest`` (13 core cycles) and
``split``.

``make -f syn/syn.mk synth-lockstep`` ran for both configurations (figures above and in the physical
chapter). ``make lint`` and ``make elab`` passed before the last register-file fix (after it:
Verilator ``-Wall`` of ``elm_core_mgmt`` and the format check of the changed file). The Yosys
elaboration of ``elm_lockstep_mgmt`` (``syn/elab.tcl`` with ``ELAB_TOP``) passed in 66 s of user CPU
time (6.8 minutes of wall time on the loaded machine, 1.5 GB) and is part of ``make elab``
(``ELAB_LS_CONFIGS``); ``elm_lockstep_app`` is not part of it: its elaboration was stopped after 26
minutes of wall time on the loaded machine, 8.3 minutes of CPU time and 3.0 GB, still in its check
pass (not a few minutes). The single-core Management tests of the register-file change:
``safety.mgmt.rf_ecc`` and ``safety.mgmt.rf_inj_spike`` passed; ``safety.mgmt.ecc_race`` failed with
the first version of the change (program failure code 2: a CSR write whose operand had a check-bit
error was still held back for a refetch that no longer came, so an ``mepc`` update was lost). The
fix (the flags that hold back the CSR write are those that ask for a completion) came after the
lockstep models above were built: the ``lockstep.app.*`` results are those of the RTL before it,
whose only difference is that CSR write; the Management lockstep model was rebuilt on the final RTL
and bench and every ``lockstep.mgmt.*`` line passed again (the figures above unchanged). On the
fixed RTL (single-core model rebuilt) ``safety.mgmt.rf_ecc``, ``rf_inj_spike``, ``ecc_race`` (248
injections, 6 ECC completions in a mispredict cycle) and ``fprf_ecc`` passed. The Application
single-core safety tests were not run.
