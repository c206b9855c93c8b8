Floating-point unit
===================

Function
--------

``elm_fpu`` executes the RISC-V F and D operations of the FP issue queue in IEEE 754-2008
binary32 and binary64: fused multiply-add, add, subtract, multiply, divide, square root, sign
injection, minimum and maximum, compares, classify, moves between the register files and all
conversions. Subnormal operands and results are handled in hardware; every operation returns
its five exception flags (NV DZ OF UF NX in ``fflags[4:0]``) for the ROB, which accrues them
into ``fflags`` at commit. The rounding mode arrives resolved in ``elm_fpu_req_t.rm`` (decode
has replaced DYN by ``frm``); all five modes RNE, RTZ, RDN, RUP and RMM are implemented.

Files (``rtl/fpu``):

=======================  ==========================================================
File                     Content
=======================  ==========================================================
``elm_fpu``              wrapper: ports P0 and P1, routing of FpDiv and FpSqrt
``elm_fpu_fma``          four-stage fused multiply-add pipe (port P0)
``elm_fpu_misc``         three-stage add/convert/compare pipe (port P1)
``elm_fpu_sgncmp``       sign injection, min/max, compares, classify, moves (in M1)
``elm_fpu_divsqrt``      iterative divide and square root (behind port P1)
``elm_fpu_round``        normalization and rounding, shared by all three units
``elm_fpu_csa``          carry-save reduction tree of the multiplier
``elm_fpu_pkg``          unpacked operand form, classify, rounding increment, specials
=======================  ==========================================================

Ports and latencies
-------------------

=====================  ======================================================================
Port                   Meaning
=====================  ======================================================================
``fma_req_i``          P0 request (``elm_fpu_req_t``): FpMadd, FpMsub, FpNmsub, FpNmadd,
                       FpMul, FpAdd, FpSub; one a cycle
``fma_rsp_o``          P0 response (``elm_fpu_rsp_t``), valid 4 cycles after the request
``misc_req_i``         P1 request: every FuFmisc operation, and FpDiv/FpSqrt (FuFdiv)
``misc_rsp_o``         P1 pipe response, valid 3 cycles after the request
``div_busy_o``         the divide/sqrt unit holds an operation: no FpDiv/FpSqrt on P1
``div_wb_req_o``       ``elm_wakeup_t``: result ready, its pdst and file; held until granted
``div_wb_gnt_i``       write slot granted (at most once per request)
``div_rsp_o``          divide/sqrt response, valid 2 cycles after the grant
``br_update_i``        branch resolution: mispredict kills, correct resolution clears the bit
``flush_i``            commit flush: kills everything in flight
=====================  ======================================================================

The request carries raw 64-bit operands: binary32 values NaN-boxed as held in the FP file, the
integer source in ``a`` for FCVT.S/D.[W|WU|L|LU] and FMV.W/D.X. ``fp_double`` is the format of
the operation (the destination format for FCVT.S.D and FCVT.D.S), ``word`` selects the 32-bit
integer side. The response carries the data for the destination file (binary32 results
NaN-boxed, integer results sign-extended as the ISA defines, FMV.X.W included), the flags and
the uop's ``pdst``, ``pdst_fp``, ``rob_idx`` and updated ``br_mask``. The module takes the
configuration ``Cfg`` and the request and response types as parameters; no FPU parameter
differs between the Application and Management configurations.

Number formats inside the unit
------------------------------

``fp_unpack`` (``elm_fpu_pkg``) turns an operand into sign, class bits (zero, subnormal,
infinity, NaN, signaling NaN), a 53-bit significand with the hidden bit and the weight ``q``
of its LSB (value = significand * 2^q). A binary32 significand is placed in the top 24 bits,
so one datapath serves both formats exactly; only the final rounding knows the format. A
binary32 operand whose upper word is not all ones reads as the canonical NaN (the RISC-V rule
for NaN boxing); FMV.X.W alone moves the raw low word.

Rounding (``elm_fpu_round``)
----------------------------

The input is an exact magnitude ``mag * 2^exp`` plus a sticky bit for nonzero bits below
``mag[0]``. The magnitude is padded with 55 zeros at the top, so that one left shift reaches
both the normalized position (leading-zero count) and the subnormal range (the shift stops
when the exponent would fall below emin); a value wholly below the round position becomes
sticky. The kept significand, round and sticky bits are taken for the format, the increment
is decided by the mode (RNE: round and (sticky or LSB); RTZ: never; RDN/RUP: inexact and
negative/positive; RMM: round bit), and added to the packed exponent-and-fraction field so a
carry moves into the exponent (subnormal to normal, normal to the next binade). OF is set when
the rounded exponent passes emax; the result is infinity for RNE and RMM, the largest finite
number for RTZ, and by sign for RDN and RUP. UF is set when the result is tiny and inexact,
with tininess detected after rounding as RISC-V defines: a value below 2^emin is not tiny only
when rounding its significand with unbounded exponent carries to 2^emin, which is checked on
the bits one position lower. An exact zero takes the sign the caller gives (x - x is +0 except
in RDN, products keep the sign of the factors).

Fused multiply-add pipe (``elm_fpu_fma``)
-----------------------------------------

FADD and FSUB run as rs1 * 1.0 +/- rs2, FMUL without addend; FMSUB, FNMSUB and FNMADD invert
the addend sign, the product sign or both. Stage plan (2.5 ns each):

* F1 (request cycle): unpack and classify the three operands, special cases, leading-zero
  count and shift of subnormal factors (so the exact product has its leading one at bit 104 or
  105), 53 AND partial-product rows and seven levels of 3:2 counters down to four rows;
  product exponent and alignment distance of the addend.
* F2: two counter levels to sum and carry rows and one 106-bit carry-propagate add (the exact
  product); in parallel the addend is shifted right into a 161-bit window whose top is two
  bits above the product, with a sticky bit for the bits shifted out.
* F3: the 163-bit sum in both polarities, side by side: P + C (or P - C) and C - P, the second
  selected when the first is negative, so no negation follows. With a sticky addend the
  subtraction omits the +1, so the magnitude is the floor of the exact value and the sticky
  bit the positive rest. When the addend lies more than two bits above the product, the
  product is only a sticky bit (the window is placed at the addend).
* F4: ``elm_fpu_round`` and the special-result select, then the response register.

Special cases (``fp_fma_special``): a NaN operand gives the canonical NaN; NV for a signaling
NaN, for infinity times zero (even with a quiet NaN addend, as RISC-V requires) and for the sum
of infinities of opposite sign; infinite products and addends pass through with their sign; a
zero product with a nonzero addend returns the addend unchanged.

Add/convert/compare pipe (``elm_fpu_misc``)
-------------------------------------------

* M1: unpack (the source format of FCVT.S.D / FCVT.D.S is the other one), specials, and per
  operation: FADD/FSUB place rs1 as the product term and shift rs2 into the window of the FMA
  (an unnormalized subnormal rs1 is exact there, since its addend is never to its right);
  FCVT.F.I extends the W source and takes the magnitude; FCVT.I.F computes the shift to the
  binary point; ``elm_fpu_sgncmp`` computes sign injection, FMIN/FMAX, FEQ/FLT/FLE, FCLASS and
  the moves with one 63-bit magnitude comparator.
* M2: the 163-bit sum in both polarities (add) or the magnitude passed through (FCVT to FP);
  FCVT.I.F shifts the significand right to the binary point (round and sticky bits below) and
  adds the rounding increment.
* M3: ``elm_fpu_round`` (add, FCVT.S.D, FCVT.D.S, FCVT.S/D.W/WU/L/LU); FCVT.I.F range check
  on the rounded magnitude, saturation, negation and sign extension of 32-bit results; result
  select and the response register.

Rules implemented: FMIN/FMAX return the canonical NaN only when both inputs are NaN, else the
non-NaN input, NV on a signaling NaN, and order -0 below +0. FEQ is quiet (NV on a signaling
NaN only), FLT and FLE signal (NV on any NaN); a NaN compares false. FCLASS sets one of its
ten bits. FCVT to an integer rounds by ``rm``; NaN gives the largest positive value; a value
out of range after rounding (infinities included) saturates to the limit of its sign with NV
and no NX; an in-range inexact result sets NX (a negative value that rounds to zero is in
range for the unsigned forms). FCVT.W[U] results are sign-extended from bit 31. FCVT.S.D
rounds with OF, UF and NX; FCVT.D.S is exact; NaNs become the canonical NaN, NV for signaling.

Divide and square root (``elm_fpu_divsqrt``)
--------------------------------------------

One operation at a time, non-blocking like the integer divider: the uop leaves the queue, the
unit runs on its own and ``div_busy_o`` keeps the next FpDiv/FpSqrt back. States:

* Unpack: classify, special results (NaN, 0/0 and inf/inf with NV, x/0 with DZ, zero and
  infinite results, sqrt of a negative number with NV, sqrt(-0) = -0), normalization of
  subnormal significands.
* Init and Iter: divide by a radix-4 restoring recurrence on the normalized significands with
  the divisor 2 * mb, so the partial remainder stays below it; each step compares four times
  the remainder with one, two and three divisors in parallel and keeps the largest fitting
  digit (no divide operator). 28 steps (binary64) or 14 (binary32) give 55 or 27 quotient
  bits. Square root by a radix-2 restoring recurrence (the remainder with the next two
  radicand bits against 4 * root + 1) on the significand doubled for an odd exponent; 56 or
  28 steps give 56 or 28 root bits.
* Round: ``elm_fpu_round`` on the quotient or root with the sticky bit of a nonzero remainder
  (correct rounding in every mode, OF, UF and NX).
* Done: ``div_wb_req_o`` until ``div_wb_gnt_i``; ``div_rsp_o`` two cycles after the grant.

Cycles from the request to Done: binary64 divide 32, square root 60; binary32 divide 18,
square root 32; a special result 2 (counted from the state sequence of the RTL).

Kill
----

Every stage of both pipes holds its uop's branch mask. ``elm_fpu`` registers the kill: the
checkpoint of a mispredicted ``br_update_i`` (one-hot) and ``flush_i`` of cycle t reach the
pipes as ``kill_mask_i`` and ``kill_all_i`` in cycle t + 1, where they drop every uop whose mask
has the bit (every uop on a flush): in the request cycle (a killed request does not enter), in
every stage and in the output cycle. A response of cycle t itself is not withdrawn by the kill
of cycle t: the ROB drops the completion of an entry that its mispredict or flush of that
cycle kills, the register it writes has no live reader (it is freed by that mispredict), and
every consumer of it carries the same mask bit and dies in cycle t + 1. So no response valid,
and no bypass select in ``elm_fp_exu``, depends on the resolving branch of its own cycle; the
kill enters each pipe through a register, one AND-OR of the mask per stage. A correct
resolution clears its bit in its own cycle (``clear_mask_i``: a mask update only, and the
output ``br_mask`` has it cleared). The divide/sqrt unit keeps the mask of its operation and
returns to idle on the registered kill, in any state, the write-slot request and the two cycles
after the grant included (a grant of the kill's own cycle is answered by no response).

``fma_tag_o`` and ``misc_tag_o`` give the destination of the response of the next cycle (the
stage before the response register, after the kill; FP destinations only). ``elm_fp_exu``
compares them with its register reads to select the bypass one cycle before the data arrives.
The response may still be killed by the kill of the tag's cycle; its consumers are killed with
it.

Assertions
----------

``elm_fpu_fma``: the exact product is normalized; no killed response leaves; special results
carry no rounding flags. ``elm_fpu_misc``: no killed response leaves; conversions to integer
raise no DZ, OF or UF. ``elm_fpu_divsqrt``: requests only while idle, grant only with a
request, the request held and stable until granted or killed, binary64 quotient and root
normalized before rounding.

Verification
------------

``fpu.app`` (``dv/unit/fpu``) runs ``tb_elm_fpu`` on 52,514 vectors of the reference model
``fpu_model.py``, generated at test time into the build folder by ``gen_vectors.py`` (seed 1):
every operation in both formats and all five rounding modes (those that ignore the mode
included), on corner operands (signed zeros, smallest and largest subnormals, smallest and
largest normals, infinities, quiet and signaling NaNs, binary32 values that are not NaN-boxed,
exact halfway cases, results around the smallest normal and the overflow threshold, integer
limits) and random operands (full range, near 1.0, subnormal range, near the top, few
significant bits, FMA addends that cancel the product). The model computes each result exactly
with integers and fractions and rounds once, written from the IEEE 754 and RISC-V rules, not
from the RTL. The testbench issues back to back on both ports with random bubbles, sends
FpDiv/FpSqrt when the unit is free, withholds the grant at random, kills with random branch
resolutions (10 % of cycles, a third of them mispredicts) and flushes (0.2 %), keeps its own
copy of each uop's mask, expects each live uop exactly at its latency and no killed one, and
issues killed vectors again. Data, flags, tag and mask are compared bit for bit. Result: PASS,
all vectors checked, about 94,000 cycles, 23 s of simulation on a loaded machine.
``fpu.app_seed2`` is the same test on seed 2 (other random operands, kills and grant stalls;
52,514 vectors): PASS. ``fpu.lint`` lints the unit on its own (Verilator -Wall with the project
waivers and slang, ``elm_fpu`` as top), since the core does not instantiate it yet.

``fpu.model_spike`` checks the reference model itself: 2,000 vectors drawn from the same
generator run on Spike (``--isa=rv64gc``) in self-checking programs with ``frm`` set to each
vector's mode; result and ``fflags`` must equal the model's. Result: PASS.

The test was also run on hand-made faults of the RTL, each caught: tininess before rounding,
RMM rounded as RNE, the far-addend and sticky-addend borrows, no sticky in the divide, the odd
square-root exponent, the output-cycle kill, the divide start kill and the mask clear.

Timing
------

Post-synthesis static timing at the slow corner, 2500 ps clock, measured with
``make -f syn/syn.mk synth TOP=elm_fpu CFG=mgmt`` (flow synthesis of the whole unit, then
OpenSTA; reports ``build/syn/elm_fpu/mgmt/sta_wc_summary.rpt`` and ``sta_wc_rep_summary.rpt``):
WNS +178 ps, TNS 0, no failing end point, both as synthesized and after ``repair_design``.
The worst paths start at the request ports (F1 and M1: unpack, normalization, partial products
and counter levels; the add alignment of M1), +178 ps with the SDC's input delay; the worst
register-to-register path is the rounding stage F4 (+344 ps, 45 logic levels). 54,376 cells,
6,485 um2. Not placed or routed.

Not done: the FPU is not yet connected in the core, so no top-level FP program has run on it;
the Application configuration was not synthesized separately (no FPU parameter differs).
