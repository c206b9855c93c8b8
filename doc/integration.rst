Integration
===========

Top level and configurations
----------------------------

``elm_core`` (``rtl/top/elm_core.sv``) is the block. Its parameters:

* ``Cfg`` - the configuration struct ``elm_pkg::elm_cfg_t``; ``ElmCfgApplication`` and
  ``ElmCfgManagement`` are the two shipped values. Every unit checks at elaboration that the
  configuration fits the shared struct widths (``elm_cfg_fits``).
* ``axi_req_t``, ``axi_rsp_t`` - AXI4 request and response structs with the field names of
  ``elm_pkg::elm_axi_req_t`` and ``elm_axi_rsp_t`` (PULP-style channel bundles: ``aw``,
  ``aw_valid``, ``w``, ``w_valid``, ``b_ready``, ``ar``, ``ar_valid``, ``r_ready`` out;
  ``aw_ready``, ``w_ready``, ``b``, ``b_valid``, ``ar_ready``, ``r``, ``r_valid`` in).
* ``snoop_req_t``, ``snoop_rsp_t`` - snoop channel structs with the field names of
  ``elm_snoop_req_t`` and ``elm_snoop_rsp_t``.

``elm_core_app`` and ``elm_core_mgmt`` (``rtl/top/``) bind the two configurations to the
default structs; ``rtl/elm_core_app.f`` and ``rtl/elm_core_mgmt.f`` list their files in
compile order, relative to the repository root.

Ports
-----

=================================== === ============================================================
Port                                Dir Meaning
=================================== === ============================================================
``clk_i``                           in  core clock (400 MHz target)
``rst_ni``                          in  asynchronous reset, active low; synchronized per domain
``clk_ref_i``                       in  safety reference clock (100 MHz target)
``hart_id_i[63:0]``                 in  value of ``mhartid``; static after reset
``boot_addr_i[63:0]``               in  first fetch address after reset; static after reset
``axi_req_o`` / ``axi_rsp_i``       out AXI4 master, 128-bit data, 56-bit address, 16 IDs (4 in
                                        Management); INCR and WRAP bursts
``snoop_req_i`` / ``snoop_rsp_o``   in  snoop channel from the cluster L2 (AC request, CR response,
                                        CD data)
``irq_{m,s}_{ext,timer,soft}_i``    in  interrupt levels, asynchronous (synchronized inside)
``time_i[63:0]``                    in  platform time, synchronous to ``clk_i``
``fault_corrected_o``               out sticky; cleared by ``fault_corrected_ack_i`` (clk_ref_i)
``fault_uncorrected_o``             out sticky; cleared by ``fault_uncorrected_ack_i``
``fault_fatal_o``                   out sticky; cleared by ``fault_fatal_ack_i``
``safe_state_req_o``                out safe-state request; ``safe_state_gnt_i`` grants it
``fault_cls_o``                     out fault-class event counts (``elm_fault_cls_t``, clk_i,
                                        registered Gray counts of the safety unit), compared by
                                        the split-lock top; unconnected in a single-core system
=================================== === ============================================================

AXI4 use
--------

* Line refills: 4-beat WRAP reads of 16 bytes (``ARLEN`` 3, ``ARSIZE`` 4), critical row first.
  Write-backs: 4-beat INCR writes of a whole line. Device accesses: single beat, exact size
  and strobes.
* Every outstanding transaction holds its own ID: responses may come in any order and R beats
  of different IDs may interleave.
* ``AxPROT[2]`` marks instruction fetches, ``AxPROT[0]`` privileged accesses; ``AxCACHE`` is
  ``0000`` for device accesses and ``1111`` for cacheable ones.
* SLVERR or DECERR on a refill or device read is a precise access fault on the fetch or load
  that uses the data; on a write-back it raises the imprecise bus-error interrupt (local
  interrupt 16, ``mip``/``mie`` bit 16) and an error record.

Snoop channel and coherence contract
------------------------------------

* AC (L2 to core): ``op`` (invalidate, clean, clean-and-invalidate) and the physical line
  address. ``ac_ready`` is low while the core is in reset (the block reset or a Debug Module
  reset) and in the first ``clk_i`` cycle after it, so an AC raised from the first edge after
  the L2's reset waits and is taken, never lost. CR (core to L2): one response per request,
  in request order, with ``hit``, ``dirty`` and ``data_follows``. CD (core to L2): four
  16-byte beats of the line, in line order, with ``last``, after a CR with ``data_follows``.
* Invalidate drops the line; dirty data is discarded and reported with ``dirty``. Clean writes
  dirty data back through CD and keeps the line clean. Clean-and-invalidate does both.
* Every data read (D-cache refill) grants the core a unique copy; every fetch read grants a
  shared copy; a fetch read of a line the core's D-cache holds dirty is preceded by a clean
  snoop from the L2.
* The L2 never makes an R or B response wait on a snoop response of this core, and the core
  never makes a snoop response wait on an AXI response: a snoop on a line under refill is
  answered after the refill beats have arrived and been used; a snoop on a line in the
  write-back buffer is answered with that buffer's data (its write, if not yet sent, is
  dropped). Snoops also probe the I-cache (both candidate sets) and the LR reservation.

Memory map (PMA)
----------------

The PMA regions are fields of ``elm_cfg_t`` (``Pma``). Both shipped configurations use:

====================================== ===========================================================
Region                                 Attributes
====================================== ===========================================================
``0x0000_0000`` - ``0x7FFF_FFFF``      device: non-cacheable, read and write, no fetch, no AMO;
                                       accessed only at the ROB head, single beat
``0x8000_0000`` - ``0xFFFF_FFFF``      main memory: cacheable, fetch, read, write, AMO
anything else                          access fault
====================================== ===========================================================

Clocks, resets and constraints
------------------------------

* The core clock may stop (clock gate in safe state and WFI); the reference domain keeps
  running.
* A Debug Module reset (``ndmreset``, ``hartreset``) leaves the ports as an idle master: the
  core is reset only when every AXI transaction it opened has had its last response, no AR,
  AW or W is waiting and no snoop is owed its CR or CD, with ``ac_ready`` low from then to
  the first cycle after the reset (debug chapter, Clocks and resets).
* ``syn/`` holds the SDC and the OpenROAD flow settings (ASAP7, ``clk_i`` 2.5 ns,
  ``clk_ref_i`` 10 ns, the two clocks asynchronous to each other).

Netlist simulation
------------------

* The Management core's synthesized netlist (the unit netlists and the glue of the stitched
  timing, physical design chapter, Netlist checks) simulates with the platform's ASAP7
  standard-cell models in Icarus. Its RAM macros (``fakeram7_64x21`` in the D-cache,
  ``fakeram7_64x28`` in the I-cache, ``fakeregfile_32x46`` in the front end's BTB) need
  behavioural models: the platform's are an empty black box or OR the write data into the
  old word. ``dv/gls/elm_gls_macros.v`` models them from the RAM wrappers' contract: read
  data one cycle after the read, undefined (X) after a write or a cycle without a read; an
  integrator's memory compiler models replace them.
* The struct ports of the core are plain vectors in the netlist, of the widths of the package
  types (``elm_axi_req_t`` 320 bits, ``elm_axi_rsp_t`` 146, ``elm_snoop_req_t`` 55,
  ``elm_snoop_rsp_t`` 135, ``elm_dmi_req_t`` 43, ``elm_dmi_rsp_t`` 36 in the Management
  netlist), most significant field first.
* Reset of the netlist from X (``make gls-reset``, every flop X at time 0, reset held 32 core
  cycles): ``fault_corrected_o`` becomes unknown 19 core cycles after reset is released in
  this release's Management netlist, with the other control outputs known up to then; it
  comes from the execution unit's error event (its valid bit X from 2 core cycles after
  reset), traced no further (known issues). An integrator's gate-level reset test will
  see it.
