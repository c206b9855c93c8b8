Common cells
============

The cells in ``rtl/common`` are the building blocks shared by all units: queues, arbiters,
counters, clock-domain crossings, the clock gate, RAM wrappers and error codes. All
sequential cells are synchronous to ``clk_i`` with the active-low asynchronous reset
``rst_ni``; control state is reset, payload registers have enables and no reset. The
concurrent assertions (SVA) sit at the end of each module inside ```ifndef SYNTHESIS``.

Handshake convention: a beat moves when ``valid`` and ``ready`` are both high at a rising
edge. A producer holds ``valid`` and its payload until the beat moves.

Queues
------

``elm_fifo`` (``T``, ``Depth`` >= 1, ``FallThrough``, ``CheckIn``)
   Circular buffer of ``Depth`` flops with read and write pointers that wrap by compare with
   ``Depth - 1`` (any depth, no modulo) and an occupancy counter ``count_o``.
   ``in_ready_o`` is ``count != Depth`` and ``out_valid_o`` is ``count != 0``, both from flops.
   Latency one cycle. With ``FallThrough = 1`` an empty FIFO passes ``in_data_i`` to the
   output in the same cycle (``in_valid_i`` to ``out_valid_o`` is then combinational; the
   entry is stored only if it is not popped at once). ``flush_i`` empties the FIFO at the
   next edge and drops a push of the same cycle. There is no ready-to-ready path: a full
   FIFO does not accept a push in the cycle it is popped.
   SVA: no store when full, no read when empty, count within range, ``out_valid_o`` held and
   ``out_data_o`` stable until popped (unless flushed); with ``CheckIn = 1`` (default) the
   same is required of the producer on the input side.

``elm_spill_reg`` (``T``)
   Two-entry skid buffer: entry A drives the output, entry B takes the beat that arrives in
   the cycle the consumer stalls. ``in_ready_o`` is "B empty", ``out_valid_o`` is "A full",
   both flops, so the cell cuts the valid and the ready timing paths while keeping one beat
   per cycle. Latency one cycle. ``flush_i`` drops both entries.
   SVA: output valid held and data stable until ready; B full implies A full.

Arbiters
--------

``elm_rr_arb`` (``N``)
   Round-robin arbiter with a combinational grant. The priority pointer is a thermometer mask
   in flops (reset: all ones). The grant is the lowest set bit of ``req & mask`` if any,
   else the lowest set bit of ``req`` (two-half priority scheme, each half an ``x & -x``
   isolate). When ``advance_i`` is high and a grant is given, the mask becomes "all
   requesters above the granted one". A request held until it is granted waits at most
   ``N - 1`` consumed grants. SVA: ``$onehot0(gnt_o)``, grant only to a requester,
   ``valid_o`` equals "grant given".

``elm_age_arb`` (``N``, ``AgeW``)
   Combinational oldest-first arbiter. Ages are ROB positions with a wrap bit on top:
   ``a`` is older than ``b`` when the wrap bits are equal and ``a``'s index is smaller, or the
   wrap bits differ and ``a``'s index is larger. This is a total order only while all live
   ages are within ``2**(AgeW-1)`` of each other (a ROB of that size). The cell is a balanced
   binary tree of ``ceil(log2 N)`` compare-and-select levels; on equal ages the lower index
   wins, so the grant is the lowest-indexed among the oldest requests. Deferred immediate
   assertions check the one-hot grant (the cell has no clock).

Counters and multiplexers
-------------------------

``elm_lzc`` (``Width``, ``Trailing``)
   Leading (or trailing) zero count as a tree: the operand is zero-padded to a power of two
   and each level merges two halves with ``hi_valid ? hi_count : half | lo_count`` (an OR,
   no adder). ``cnt_o`` is 0 and ``empty_o`` is 1 for an all-zero operand.

``elm_popcount`` (``Width``)
   Adder tree; level ``l`` adds ``l``-bit partial counts into ``l + 1`` bits.

``elm_onehot_mux`` (``N``, ``T``)
   AND-OR multiplexer; a zero select gives zero. Ports ``clk_i`` and ``rst_ni`` were added and
   are used only by the concurrent assertion ``$onehot0(sel_i)`` (no logic depends on them),
   so the check is masked during reset.

``elm_credit_cnt`` (``MaxCredits``, ``MaxTake``, ``MaxGive``)
   Counter that resets to ``MaxCredits``; next value ``credits + give_i - take_i``. A credit
   returned in a cycle can be used from the next cycle on (no give-to-take path).
   ``avail_o`` is ``credits_o != 0``. SVA: ``take_i <= credits_o``, the port maxima, and the
   count never exceeds ``MaxCredits``.

``elm_parity`` (``Width``, ``Odd``)
   ``^data_i`` for even parity, its inverse for odd parity.

Clock and reset crossings
-------------------------

``elm_sync`` (``Stages`` >= 2, ``ResetValue``)
   Flop chain for a level, marked with the ``async_reg`` synthesis attribute. Latency
   ``Stages`` destination cycles (one less if the input changes just before an edge). Bits
   synchronized by separate ``elm_sync`` cells may arrive in different cycles. The input is
   one flop of the sending domain or a top-level input port: a function of several flops that
   change at one edge can glitch, and a first stage that samples the glitch passes it on as a
   level. ``make elab`` checks it on every ``elm_sync`` of the elaborated design (those inside
   ``elm_sync_pulse`` and ``elm_sync_handshake`` included).

``elm_sync_pulse`` (``Stages``, ``MinSpacing``)
   The source flips a toggle flop per pulse; ``elm_sync`` carries the level into the
   destination, where an edge detect makes one pulse per source pulse. Requirement: pulses
   are at least ``MinSpacing`` source cycles apart, with ``MinSpacing >= (Stages + 2) *
   ceil(f_src / f_dst)``; the source-side SVA checks the spacing with ``$past``.

``elm_sync_handshake`` (``T``, ``Stages``)
   Four-phase request/acknowledge. An accepted source beat is stored in a source register and
   ``req`` rises; the destination sees the synchronized ``req`` as ``dst_valid_o`` and raises
   ``ack`` on ``dst_ready_i``; ``req`` falls on the synchronized ``ack``, ``ack`` falls on the
   synchronized low ``req``, and the source is ready again when it sees ``ack`` low. The
   payload register only loads while idle, so ``dst_data_o`` is taken from it directly; the
   multi-bit path needs a max-delay constraint, not a synchronizer. One beat per full
   handshake, about ``2 * (Stages + 1)`` cycles of each clock. SVA on both sides: valid held
   and data stable until ready.

``elm_rst_sync`` (``Stages``)
   Asynchronous assert, synchronous deassert after ``Stages`` edges. The last stage is a
   separate flop because it drives asynchronous resets.

Clock gate
----------

``elm_clk_gate``
   Integrated clock gate: a latch transparent while ``clk_i`` is low captures
   ``en_i | test_en_i`` and is ANDed with ``clk_i``, so enable changes during the high phase
   cannot make a glitch. With ``ELM_ASAP7_CELLS`` defined, the ASAP7 cell
   ``ICGx1_ASAP7_75t_R`` (pins ``CLK``, ``ENA``, ``SE``, ``GCLK``) is instantiated instead.
   The platform configuration lists ``ICG*`` as do-not-use for mapping; an explicit instance
   is kept, and the flow must not resize it to a do-not-use cell.

RAM wrappers
------------

``elm_ram_1p`` (``Depth``, ``Width``, ``FlopMaxBits`` = 4096, ``MaxMacros`` = 64)
   Single port, no write mask. Read data appears the cycle after ``req_i && !we_i`` and is
   held until the next read; writes do not change ``rdata_o``. The default view is a flop
   array with a read data register. With ``ELM_ASAP7_MACROS`` and ``Depth * Width >
   FlopMaxBits`` the array is tiled from the platform's single-port macros (128x64, 2048x39,
   256x256, 256x32, 256x34, 64x21, 64x25, 64x256, 64x28, 256x128, 256x64, 32x46, 512x8,
   64x20, 64x22; pins ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``).
   A constant function picks the shape with the fewest wasted bits, ties going to fewer
   macros; a tiling of more than ``MaxMacros`` macros stops elaboration. The upper address
   bits select the depth tile (``ce_in``), the write data is zero-padded over the width
   tiles, and the depth tile of a read is registered to select the read data in the next
   cycle. Because a macro output is undefined after a cycle with ``ce_in`` low and changes on
   a write, a hold register captures the read word and drives ``rdata_o`` after the read
   cycle. The macro read and the output mux take the whole next stage.

``elm_ram_1r1w`` (same parameters)
   One write and one read port, read registered as above. A read of the address written in
   the same cycle returns the old word. The default view is one flop array (no duplicated
   copies). The macro view tiles the two-port register file macros (128x64, 32x46, 64x64;
   pins ``wclk``, ``rclk``, ``wen_in``, ``ren_in``, ``waddr_in``, ``raddr_in``,
   ``wdata_in``, ``wmask_in`` tied to ones, ``rdata_out``); its old-data behavior on a
   same-address collision relies on the macro, which the platform's liberty view does not
   state.

Neither wrapper has a reset; addresses must be below ``Depth`` (checked by SVA when
``Depth`` is not a power of two; that check is not masked before reset). In the macro view
the read-pending flop that selects between the macro output and the hold register has no
feedback (its next value is the read enable of the cycle), so it is defined from the first
clock edge while the requester's control logic is in reset; ``rdata_o`` is undefined before
the first read in both views (the hold register is payload), which the contract allows.
``dv/unit/common/asap7_macro_stubs.sv`` holds behavioral models of all macros with the
LEF/LIB pin names, used only to simulate the macro view.

Error codes
-----------

``elm_secded_72_64_enc`` / ``elm_secded_72_64_dec``
   Hsiao (72,64) SECDED code. ``code[63:0]`` is the data, ``code[71:64]`` the check bits.
   The check matrix is given as eight named 64-bit row constants ``HRow0`` to ``HRow7``: the
   data columns are the 56 weight-3 columns and 8 weight-5 columns, the check bits have unit
   columns, every row has 26 ones. The decoder recomputes the check bits; the syndrome is
   zero for no error, equal to a column for a single error (corrected; a check-bit error
   leaves the data unchanged) and reported as ``single_err_o``; any other nonzero syndrome,
   which includes all double errors (even weight), sets ``double_err_o``. Errors of three or
   more bits may be miscorrected, as for any SECDED code.

Tests
-----

``dv/unit/common/tests.mk`` builds and runs ``tb_elm_fifo``, ``tb_elm_rr_arb``,
``tb_elm_credit_cnt``, ``tb_elm_secded``, ``tb_elm_age_arb``, ``tb_elm_spill_reg``,
``tb_elm_ram`` and ``tb_elm_ram_macro`` (``tb_elm_ram`` with the macro view and stubs) with
Verilator, ``--assert`` and random initial state, fixed seeds. The cells ``elm_lzc``,
``elm_popcount``, ``elm_onehot_mux``, ``elm_parity``, the crossings and the clock gate are
linted and elaborated but have no unit test yet.
