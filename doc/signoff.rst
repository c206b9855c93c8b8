Formal proofs and mutation testing
==================================

Two sign-off targets complement the simulation suite: ``make formal`` proves the common
control cells with SymbiYosys, and ``make mutants`` measures whether the suite catches
one-line faults drawn at random from the units' RTL.

Formal proofs (``make formal``)
-------------------------------

``dv/formal/`` holds, per block, a property checker (``<block>_props.sv``), a harness
(``<block>_fv.sv``: the block, its checker, free inputs, reset asserted in the first cycle
and free afterwards), a ``read_slang`` command file (``<block>.f``) and a SymbiYosys file
(``<block>.sby``) whose tasks are the parameter sets. Yosys reads the sources with ``read_slang`` and ``FORMAL`` and ``SYNTHESIS`` defined:
the checkers' immediate assertions over registered history are proved, the blocks' own
concurrent assertions (which Yosys does not read) are left out. Every proof uses ``abc pdr``
(property-directed reachability), a complete method: a pass is a proof for every reachable
state, not a bounded check. ``dv/formal/run_formal.py`` runs the proofs two at a time and
prints a table of block and parameter set, assertion count, engine, last frame, result and
seconds; any result other than PASS (FAIL, ERROR, UNKNOWN, a time-out, a missing status, a
proof without assertions) fails the target.

========================= ============================ ==========================================
Block                     Parameter sets               Properties
========================= ============================ ==========================================
``elm_fifo``              Depth 3 stored, Depth 3 and  ready and valid match the entries held;
                          4 fall-through, 2-bit data   the output is the oldest entry (against a
                                                       shift-register queue model); count; valid
                                                       held and data stable until popped
``elm_spill_reg``         2-bit data                   the same against a two-entry queue model
``elm_rr_arb``            N = 3, 4, 5                  grant one-hot, to a requester, valid iff
                                                       a request, index matches; a held request
                                                       waits fewer than N consumed grants
``elm_age_arb``           N = 3, 4, 8; 4-bit ages      grant one-hot, to a requester, valid,
                                                       index; within an age window no requester
                                                       is older than the grant, ties to the
                                                       lower index
``elm_credit_cnt``        3 credits taking and giving  credits plus outstanding equal
                          2; 8 credits, 1 at a time    MaxCredits; avail; range
``elm_onehot_mux``        N = 5, 8; 4-bit data         output is the selected input (select
                                                       assumed one-hot or zero)
SECDED encoder + decoder  (72,64)                      any word and any change of at most two
                                                       of the 72 bits: clean word returned,
                                                       single error corrected, double error
                                                       detected
``elm_iq_age_matrix``     4 entries, 2 allocation      with any request the oldest pick is the
(issue queue)             slots; 6 entries, 3 slots    requester with no older requester, the
                                                       second pick the one with exactly one
                                                       (against an allocation order kept from
                                                       the ports); allocation one-hot per slot
                                                       to free entries, requests from occupied
                                                       entries (assumed)
========================= ============================ ==========================================

Each property also runs in Verilator: every checker has a second form of its properties,
selected when ``FORMAL`` is not defined, as concurrent assertions (``assert property`` with
``|=>`` and ``$stable`` for the two-cycle properties); the two combinational cells without a
clock (``elm_age_arb``, the SECDED pair) use deferred immediate assertions (``assert final``).
``dv/formal/elm_common_props_bind.sv`` binds the checkers into every instance of these cells in
the common-cell unit tests (``common.*``; ``common.onehot_mux`` is a unit test added for the
multiplexer), ``elm_secded_props_bind.sv`` binds the SECDED check into ``common.secded``, and
``elm_iq_age_matrix_props_bind.sv`` binds the age-matrix checker into ``issue.age_matrix``, a
random unit test of the age matrix (8 entries with 2 slots and 2 request vectors, 24 entries
with 4 slots).
Environment assumptions of the proofs (the credit protocol, a one-hot select, at most two
changed bits) are not asserted by the checkers in simulation; the cells' own assertions check
the protocol there.

Measured: ``make formal`` proves all 17 parameter sets in 105 to 145 s with two jobs on a
shared, heavily loaded 8-core development machine (the SECDED pair and the 8-requester age
arbiter take 50 to 90 s each); the budget is 5 minutes on 2 cores.

Mutation testing (``make mutants``)
-----------------------------------

``dv/mutants/mutants.tsv`` is one table of 30 deliberate one-line faults: id, file, line,
kind (15 control, 15 datapath), configuration, the test that catches it, old text, new text and
a note. Its header records the draw: ``dv/mutants/line_pool.awk`` lists every line of the unit
folders that can carry a one-line fault (assignments, conditions, case selectors and
conditional operators, outside comments, declarations and assertion blocks), ``shuf`` with a
fixed random source shuffles the list once, and the drawn lines were taken in order, each
classed as control or datapath, until 15 of each were held; every skipped drawn line is listed
with its reason. Each mutant was written by hand for its line.

``dv/mutants/run_mutants.py`` copies ``rtl/``, ``dv/``, ``syn/``, ``sw/`` and the Makefile into
``build/mutants/<id>/src``, applies the one change (the old text must occur exactly once on the
recorded line, else the mutant is an error), builds the test's model there once (its unit
testbench, or the core of its configuration) and runs the named test of ``dv/suite/tests.txt``.
A mutant is killed only when the test fails through its own checks: a ``FAIL`` line, an
assertion, or the testbench's cycle watchdog. A build error or a wall-clock time-out is an
error, never a kill; a test that passes is a survivor. The summary line gives killed, survived,
waived and error counts, and the target fails when any mutant survives unwaived or ends in
error. Mutants run ``MUTANT_JOBS`` at a time (default 4); core builds, which use every core,
run one at a time beside the unit-testbench builds and the test runs. The models of mutant
builds are compiled with ``-O0`` (``--cxx-opt``): a whole-core build is dominated by the C++
compile, and the mutants' tests are short.

A surviving mutant gets a new or stronger test in the suite, or a proof of equivalence with
``eqy``; at most two may be waived, each with its reason in the table.

Results so far
~~~~~~~~~~~~~~

Run one by one on a shared, heavily loaded machine (a Management-core mutant took 4 to 20
minutes there, almost all of it the model build), not yet as one ``make mutants`` run:

* killed (9): M05 (``frontend.app``, loop branch mispredicted), M19 (``biu.mgmt``,
  assertion: allocated ID not free), M08 and M16 (``mgmt.counters_write``, a test added for
  them: minstret and mhpmcounter writes read back), M17 (``mgmt.isa_fp``), M18
  (``mgmt.rand_1``, I-cache assertion), M23 (``mgmt.priv_su``), M28 (``mgmt.csr_sstatus``,
  a test added for it: every sstatus field read through both views and compared with Spike),
  and M07 (``mgmt.rand_1``: the model stopped without a verdict; the log was not kept, so the
  cause, an assertion or a crash, is not confirmed);
* waived (1): M13, no effect (see its note);
* changed after a first run: M02 survived ``mgmt.isa_alu`` (the line is in the JALR decode;
  its test is now ``mgmt.isa_branch``); M22 survived ``mgmt.isa_fp`` because the Management
  core has one ALU port, where ``[0]`` and ``[k]`` are the same (it now runs on the
  Application core, ``app.isa_fp``); M11 and M14 were moved to the Application core for the
  same reason before they ran;
* not yet run: the other 20 (M01 to M04, M06, M09 to M12, M14, M15, M20 to M22, M24 to M27,
  M29, M30, with M02, M11, M14 and M22 in their new configuration).

``make mutants`` therefore fails until every mutant has run and the survivors have their
tests. Its duration on an idle 4-core machine has not been measured; with one core build at a
time it is dominated by the 27 core builds.
