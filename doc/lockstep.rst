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
The mode register ``mode_q`` loads the strap on every ``clk_i`` edge while the top's
synchronized reset (``elm_rst_sync`` on ``clk_i``) is low and holds it afterwards: the clock must
run during reset, as the reset synchronizers of ``elm_core`` already require.

A change outside reset is fatal: ``lock_mode_i`` XOR ``mode_q`` crosses an ``elm_sync`` (reset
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
``LsGrpFault``  ``fault_corrected_o``, ``fault_uncorrected_o``,   ``clk_ref_i``
                ``fault_fatal_o``, ``safe_state_req_o``
=============== ================================================= =============================

Don't-care rule: a channel's payload is compared only while its valid is high (the valid itself
always). The AXI4 specification (AMBA AXI and ACE Protocol Specification, section A3.2) gives
the payload a meaning only with its valid; an upset of a payload flop while the valid is low
cannot reach the system, and comparing it would turn a harmless upset into a fatal stop.
Moreover the datapath registers of ``elm_core`` have no reset (the coding rules: control state
reset, datapath registers with enables), so a payload held while its valid is low is the
left-over of a register's random power-up value and differs between the two copies without any
fault (the testbench sees this on the retire slots, whose invalid slots differ). Both copies
reset every flop that drives a valid; the payloads are compared from the first valid. Nothing
else is masked.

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

Fault group (reference domain)
------------------------------

The fault outputs of ``elm_core`` are reference-domain flops, fed from the core domain through
synchronizers. Core B's events reach its synchronizers ``Delay`` core cycles later and may be
taken one reference edge later; its acknowledges are core A's, one reference cycle later. The
two copies' levels may therefore differ for one or two reference cycles around an edge without
any fault. ``elm_ls_ref`` registers both copies' four signals on ``clk_ref_i`` and counts, per
signal, the consecutive reference cycles in which they differ; a count that reaches
``FaultTol`` (4 by default) sets the sticky fault-group mismatch. Bound: ``FaultTol`` + 3
reference cycles from the first differing level to the fatal output (28 core cycles at 4:1).
The mismatch crosses back to ``clk_i`` through an ``elm_sync`` into the record.

Limit: an error event that reaches the reference domain of core A in the reference cycle in
which the acknowledge rises may be covered by the raised output in one copy and signalled as a
new episode in the other; the copies then differ for longer than the tolerance. The result is a
lockstep fatal without a fault in either copy (a false stop, never a missed fault). A
``safe_state`` sequence of a core's own fatal also crosses from the reference domain back to the
core domain (stop, abandon); after a core's own fatal the two copies may step apart and the
compare may add a lockstep error to the fatal already raised.

Fault interface and clock domain of the lockstep fatal
------------------------------------------------------

The lockstep error is a core-domain flop; the ports ``fault_*_o`` and ``safe_state_req_o`` are
in the ``clk_ref_i`` domain (safety chapter). In ``elm_ls_ref`` (on ``clk_ref_i``, reset by its
own ``elm_rst_sync``):

* ``ls_fatal_q`` rises on the synchronized lockstep error or the fault-group mismatch, only
  while ``fault_fatal_ack_i`` is low, falls when the acknowledge is high, and rises once per
  reset (the error is sticky). ``fault_fatal_o`` of port set A is core A's ``fault_fatal_o`` OR
  ``ls_fatal_q``: two reference-domain flops, so the output stays in the reference domain and
  follows the four-phase handshake (each source falls only on the acknowledge and rises only
  with it low).
* ``ls_req_q`` is set by the same events and held until reset; ``safe_state_req_o`` of port set
  A is core A's request OR ``ls_req_q``.
* The grant (``safe_state_gnt_i``) goes to core A as it comes; in lock mode it also crosses to
  ``clk_i`` (``elm_sync``), and after a lockstep error the top holds the AXI valids (AW, W, AR)
  and the snoop response valids (CR, CD) of port set A low: the system has granted the safe
  state, and the cores, which do not know of the lockstep error, could otherwise go on issuing.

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
================== ==========================================================================

Comparator self-test
--------------------

``ls_selftest_i`` (``clk_i``, level): its first rising edge after reset (one-shot) inverts bit 0
of core B's qualified word of every core-domain group in stage C0 for one cycle, and, through an
``elm_sync`` into the reference domain, forces a difference on the fault group's first signal
until the fault-group mismatch is set. Every group's tree, the error flag, the record (all
groups in ``first``, ``selftest`` set), both crossings, the fatal output and the safe-state
request are exercised at run time. The error is sticky like any other: the self-test is run
after reset, before the application starts, and followed by a reset (the test of the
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
* A fault in only one copy that changes an output is a mismatch. A fault corrected by ECC in one
  copy only is a mismatch as well: the correction raises ``fault_corrected_o`` in that copy
  alone (compared in the fault group), and its refetch moves that copy's later bus requests.
  The lockstep cannot tell which copy is right; a record in one copy without a mismatch cannot
  be built without making the compare of the fault outputs weaker, which this design does not.
* Core A's outputs reach the port in the cycle they are made: the compare is ``Delay`` + 4
  cycles behind and cannot stop a wrong value from leaving. Containment is the fatal output and
  the safe-state request within the bound, and the isolation of the port at the grant.

Physical
--------

``u_core_a``, ``u_core_b`` and ``u_compare`` are separate hierarchical blocks, for placement
apart (common-cause faults: a local upset or a supply droop hits one core). Every compare input
is registered at the comparator (stage C0) so that the wires between the blocks have a cycle.

Timing of the comparator (``make -f syn/syn.mk synth TOP=elm_ls_compare CFG=mgmt``, slow
corner, 2.5 ns, after ``repair_design``, before placement): 2,665 cells, 537.0 um2, worst slack
+1786.7 ps (input ``en_i`` to the C0 flops, 4 levels: the lock-mode enable fans out to every C0
flop), worst register-to-register slack +2133.6 ps (C0 to C1 of the W group, 5 levels), no
failing end point. The whole two-core top was not synthesized (see the limits below); the
physical chapter does not yet list the lockstep blocks.

Limits and hazards
------------------

* The DMI request of port set A reaches core B through the input delay line like the other
  inputs; the DMI port of port set A stays open after a lockstep error (for diagnosis), while
  its AXI and snoop valids are held low after the grant. No test drives the DMI port of the
  lockstep top (its bench keeps it idle).
* Interrupt latency is two core cycles longer on port set A than in the single-core top.
* False stops of the fault group (above), never missed faults.
* The whole two-core top was not synthesized in this release (too large for the synthesis slot
  of the release); the comparator was synthesized alone.

Tests
-----

``dv/tb/tb_elm_lockstep.sv`` instantiates ``elm_lockstep`` with the BFMs of the single-core
bench once per port set (AXI model, snoop BFM, safety BFM; the interrupt BFM on port set A) and
two commit logs (``elm_ls_commit_log``, one plusarg each: the commit monitor bound into every
``elm_core`` would open one file twice). ``run_test.py --tb lockstep`` compares both cores'
logs with Spike (the same program in lock mode, ``--prog-b`` in split mode). Independent of the
design's comparator, the bench compares core B's outputs with core A's of ``Delay`` cycles
before (valid-qualified, as above), the two copies' fault levels, and the valid retire slots
(which must be equal in lock mode), and measures the latency of the fatal output and the
safe-state request from the first difference against the bound above (22 core cycles for a
core-domain group, 28 for the fault group). Suite lines ``lockstep.*``:

==================================== ===========================================================
Test                                 Checks
==================================== ===========================================================
``lockstep.mgmt.isa_alu``,           lock mode, both logs equal to Spike's, no lockstep error,
``isa_fp``, ``kernel_sv39``,         retire slots of B equal to A's; ``coh_snoop``: a random
``coh_snoop``,                       program with clean snoops (the checker takes them delayed)
``lockstep.app.kernel_sv39``
``lockstep.mgmt.flip_rf1``,          one (two) bits of the checker's register of the next retired
``flip_rf2``                         integer write flipped at cycle 3000: its correction (its
                                     uncorrected error) is the checker's alone; fatal and request
                                     within the fault-group bound, record names the group
``lockstep.mgmt.flip_rob``           the exception flag of the checker's oldest ROB entry of
                                     bank 0 flipped: the checker traps alone
``lockstep.mgmt.ecc_both``           program ``safety_rf`` (software injections, corrected and
                                     uncorrected register-file errors, cause 19): records and
                                     fault outputs in both copies, no lockstep error
``lockstep.mgmt.selftest``           self-test input at cycle 3000: every core-domain group in
                                     ``first``, ``selftest`` set, fatal and request
``lockstep.mgmt.mode_change``        strap inverted at cycle 3000: ``mode_chg``, fatal, request
``lockstep.mgmt.reset``              reset under traffic at cycle 6000: the program re-runs in
                                     both copies, both logs equal to Spike's after the reset
``lockstep.mgmt.split``              split mode: ``isa_alu`` on core A, ``isa_muldiv`` on core B,
                                     each on its own AXI model and compared with its own Spike run
==================================== ===========================================================

The flips are applied by the testbench to core B's state only (a hierarchical write into the
register-file array or the ROB status), never through a switch in the design.

What was run
------------

The tests above in this release, each alone (run_test.py with the suite line's arguments), on
the Verilator models of ``dv-build-lockstep-mgmt`` and ``dv-build-lockstep-app``. Measured
(fatal and request after the first difference): 25 core cycles for the register-file flips
(fault group, bound 28), 13 for the self-test and the mode change (counted from the injection).
``lockstep.mgmt.flip_rob``: the checker diverges (first differing output in the AR group
23 cycles after the flip); after the divergence core B receives the responses to core A's
requests, so its own protocol assertions (an I-cache refill beat for a slot that is not
waiting) would stop the simulation: the bench turns the assertions off at the first
differing output of a fault test (Verilator applies ``$assertoff`` to the whole model), and
the fatal and the safe-state request follow 14 core cycles after the first difference (bound
22). ``make lint`` with the lockstep tops passed; ``make test`` runs every ``lockstep.*``
line and passes. Not run: ``make elab`` of the lockstep tops (not part of the target), the
synthesis of the two-core top.
