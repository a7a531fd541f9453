Soft-output unit
================

The soft-output unit (``slv_soft``) turns the candidate list that the K-best
search delivers for one vector into 32 max-log LLRs. It keeps, for every bit
of every active layer, the smallest full-length distance with the bit at 0 and
at 1, scales the difference by the modulation's normalization, the noise
reciprocal and the LLR scale, clips it to the 13-bit internal format and
returns the LLRs in the original layer order. The method is the soft output of
"A WiMAX/LTE Compliant FPGA Implementation of a High-Throughput Low-Complexity
4x4 64-QAM Soft MIMO Receiver" (section III.A), including its relaxed LLR for
bits without a counter-hypothesis.

The unit accepts a new vector every 10 cycles and never stalls. Its latency is
``SLV_SOFT_LAT`` = 15 cycles from ``kb_cand_start`` to ``soft_llr_valid``, the
10 window cycles included. The figure is held in ``rtl/include/slv_soft.vh``.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - clock
   * - ``rst_n``
     - 1
     - in
     - asynchronous reset, active low
   * - ``kb_cand_start``
     - 1
     - in
     - first cycle of a vector's 10-cycle candidate window
   * - ``kb_cand_valid``
     - 3
     - in
     - bit ``s`` set when slot ``s`` is valid, read only inside a window
   * - ``kb_cand_path``
     - 160
     - in
     - slot 0 at bits 0 to 39, slot 1 at bits 40 to 119 and slot 2 at bits
       120 to 159. Real column ``j`` of a path at bit ``(s*8+j)*5``, signed
       odd PAM value. Slot 1 holds last-level alternatives in window cycles 7
       to 9.
   * - ``kb_cand_ped``
     - 72
     - in
     - slot ``s`` at bit ``s*24``, full-length distance, unsigned, 8 fractional bits
   * - ``soft_in_layers``
     - 3
     - in
     - active layers, 1 to 4, sampled with ``kb_cand_start``
   * - ``soft_in_mod``
     - 2
     - in
     - modulation code, sampled with ``kb_cand_start``
   * - ``soft_in_scale``
     - 8
     - in
     - LLR scale, 4 fractional bits, sampled with ``kb_cand_start``
   * - ``soft_in_nrec``
     - 22
     - in
     - noise reciprocal, mantissa ``[15:0]`` in [1, 2) with 15 fractional bits
       and signed exponent ``[21:16]``, sampled with ``kb_cand_start``
   * - ``soft_in_erase``
     - 1
     - in
     - erased tile, sampled with ``kb_cand_start``
   * - ``soft_in_perm``
     - 24
     - in
     - original real column of sorted real position ``j`` at ``[3j+2:3j]``,
       sampled with ``kb_cand_start``
   * - ``soft_llr_valid``
     - 1
     - out
     - one cycle, ``SLV_SOFT_LAT`` cycles after ``kb_cand_start``
   * - ``soft_llr``
     - 416
     - out
     - original layer ``l``, NR bit ``b`` at bit ``(l*8+b)*13``, signed with 7
       fractional bits

A window is 10 cycles of three slots each. Slot 0 of window cycle 0 holds the
best path and must be valid. Slots 0 and 2 always hold full paths, and so does
slot 1 in window cycles 0 to 6. In window cycles 7 to 9, slot 1 holds up to
three last-level alternatives instead of a path, laid out as in the K-best
search chapter (section Last-level expansion). Each alternative is a column-0
symbol ``a0``, a column-1 symbol ``a1`` and a full-length distance, and one
with ``a0`` = 0 is absent. Window cycles 7 to 9 therefore carry up to five
candidate paths each. The unit does not depend on which slot of the K-best
window holds which path.
Windows must start at least 10 cycles apart. ``soft_llr`` holds its
value between valid cycles and is zero after reset. A reset drops every
vector whose LLRs have not yet been delivered, and a window can start in the
first cycle after ``rst_n`` rises.

Bit mapping
-----------

Sorted real position ``j`` holds original real column ``q = perm[j]``. Real
column ``q`` belongs to layer ``q/2`` and is its in-phase component when ``q``
is even and its quadrature component when ``q`` is odd. The permutation can
order the active real columns in any way over positions 0 to
``2 x layers - 1``, not only as in-phase and quadrature pairs, and every
inactive position holds its own index.

PAM bit ``t`` of column ``q`` is NR bit ``b = 2t + (q mod 2)`` of its layer, as
in TS 38.211 section 5.1, so the in-phase column carries b0, b2, b4 and b6 and
the quadrature column b1, b3, b5 and b7. With ``m`` bits per component, PAM
bit 0 is the sign of the column's value ``a``. The other bits follow from
``u = |a|``: for ``t`` from 1 to ``m-1``, ``u`` becomes ``u - 2^(m-t)``, bit
``t`` is set when ``u > 0``, and the next step continues with ``|u|``. For
16-QAM this gives ``a = 1`` for ``b0 = 0, b2 = 0`` and ``a = 3`` for
``b0 = 0, b2 = 1``. The unit reads the same bits from ``|a| / 2`` without an
adder, which keeps them off the path into the minima.

Arithmetic
----------

For every sorted real position ``j`` below ``2 x layers`` and every PAM bit
``t`` below ``m``, ``d0`` and ``d1`` are the smallest distances among the
valid candidates with the bit at 0 and at 1. An alternative stands for the
best path with real columns 0 and 1 replaced by its ``a0`` and ``a1``, and it
takes part in the minima of every bit of every active column like any other
candidate. Its bits in columns 2 to 7 are the best path's. The LLR is
``(d1 - d0) x c^2 x nrec x scale``, formed in integers as follows. Every step
below is followed exactly by ``dv/model/soft_model.py``.

.. list-table:: Normalization table
   :header-rows: 1

   * - Modulation
     - ``c^2``
     - Mantissa ``C``
     - Shift ``k``
   * - QPSK
     - 1/2
     - 32768
     - 0
   * - 16-QAM
     - 1/10
     - 52429
     - 3
   * - 64-QAM
     - 1/42
     - 49932
     - 5
   * - 256-QAM
     - 1/170
     - 49345
     - 7

``c^2`` is ``C / 2^(16+k)``, with ``C`` rounded to the nearest integer, so the
largest table error is 5.1e-6 relative.

1. The per-vector gain product is ``P = C x M x S`` (40 bits), where ``M`` is
   the noise reciprocal mantissa and ``S`` the scale code. When ``P`` is 0 the
   gain ``G`` and its exponent ``g`` are 0. Otherwise, with ``n`` the position
   of the leading one of ``P``, ``g = max(n - 15, 0)`` and
   ``G = floor(P / 2^g)``, a 16-bit mantissa truncated toward zero.
2. The shift is ``t = 35 + k - g - e``, where ``e`` is the noise reciprocal
   exponent. The product ``X = |d1 - d0| x G`` then carries the LLR with
   ``t + 1`` extra fractional bits, because
   ``8 + 16 + 15 + 4 - 7 = 36`` fractional bits enter it.
3. When ``t < 0`` the magnitude saturates whenever ``X`` is not 0. Otherwise
   ``Y = floor(X / 2^t)``. The magnitude saturates when ``Y >= 2^14`` and is
   ``floor(Y / 2) + (Y mod 2)`` otherwise, which rounds ``X / 2^(t+1)`` half
   up. The result is limited to 4095.
4. The LLR is negative when ``d1 < d0``. Because the sign is applied after
   rounding the magnitude, rounding is symmetric (half away from zero) and the
   range is exactly -4095 to 4095. The code -4096 never appears.

A bit for which ``d0`` or ``d1`` has no candidate takes the clip value, +4095
when the best path carries the bit at 0 and -4095 when it carries 1.

NR bit ``b`` of original layer ``l`` takes the LLR of PAM bit ``b/2`` at the
lowest sorted position ``j`` with ``perm[j] = 2l + (b mod 2)``. The LLR is 0
for erased vectors, for layers at or above ``layers``, for bits at or above
``2m``, and when that position is at or above ``2 x layers``.

Pipeline
--------

Cycles are counted from the ``kb_cand_start`` cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0 to 9
     - the cycle's candidates compared with each other and with the 64 stored
       minima, and the minima updated. Cycles 0 to 6 carry up to three
       candidates and cycles 7 to 9 up to five (the survivor, three
       alternatives and the path of slot 2). The vector fields and the best
       path's bits are captured in cycle 0.
   * - 1 to 4
     - gain: ``C x M`` (16x16), ``x S`` (32x8), leading one, normalization and ``t``
   * - 10
     - ``d1 - d0`` and its magnitude (both differences formed in parallel),
       relaxed flags, the source position of every original real column
       (one-hot), vector fields and gain captured for the tail
   * - 11
     - ``|d1 - d0|`` times the low and high bytes of ``G`` (two 24x8 products)
   * - 12
     - the two partial products added (40 bits)
   * - 13
     - shift by ``t`` and overflow test
   * - 14
     - rounding, clip, relaxed value, sign, unsorting by the one-hot source
       positions and the zero mask of unused bits
   * - 15
     - ``soft_llr_valid`` and ``soft_llr``

The minima are loaded, not compared, in cycle 0, so the last candidate of one
window and the first of the next can follow in consecutive cycles. The tail
reads the fields captured in cycle 10 until cycle 14. The next vector replaces
them only in cycle 20, so one set of tail registers is enough.

Each stage holds at most one 24-bit compare and select, one 24-bit subtract,
one multiply no larger than 16x16 (the 32x8 gain product and the 24x8 partial
products), one 40-bit add, or one 40-bit shift with a short add behind it.

.. list-table:: Synthesis of ``slv_soft`` alone, ASAP7 RVT slow corner, ``syn/constraints.sdc``
   :header-rows: 1

   * - Figure
     - Two slots
     - Three slots
   * - Cells
     - 63,049
     - 66,080
   * - Registers
     - 7,022
     - 7,022
   * - Cell area
     - 7,893 um2
     - 8,183 um2
   * - Setup slack at 2,713 ps, layout estimate
     - +3 ps
     - +2 ps
   * - Latest path
     - ``soft_gain_s1`` to ``soft_pp_hi_s2`` (partial products)
     - ``soft_gain_s1`` to ``soft_pp_lo_s2`` (partial products)
   * - Latest path into the minima, layout estimate
     - ``kb_cand_path`` (distance of alternative B) to ``soft_acc0_q``, +15 ps
     - ``kb_cand_ped`` (distance of slot 2) to ``soft_acc1_q``, +24 ps
   * - Worst setup slack before buffering
     - -249 ps, LLR scale into the second gain product
     - -348 ps, ``kb_cand_path`` through a distance compare into ``soft_acc0_q``

Synthesis trades spare time for area, and its estimate for a build aimed at
speed leaves about 1 ns to spare, so the small slack is not a limit of the
pipeline. The figures come from the command of the synthesis target
(``make synth``) with ``SYNTH_TOP=slv_soft``. The third slot adds 3,031
cells and no register. Before buffering, synthesis builds the distance
compares of the minima as ripple chains, which is where the third slot
lengthens the path.

The unit is laid out whole by ``make pnr`` and passes at both corners at
commit ``522c42b`` (Synthesis chapter, section Layout results). Its worst
setup slack at WC is +346 ps, from the distance of slot 2 (``kb_cand_ped``)
into the minima (``soft_acc1_q``). Its paths from register to register close
with 391 ps, on the gain product of the LLRs (``soft_gain_s1`` to
``soft_pp_lo_s2``).

Checker
-------

``rtl/checkers/slv_soft_chk.sv`` is bound to every ``slv_soft`` instance.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_start_spacing``
     - windows start at least 10 cycles apart
   * - ``a_best_valid``
     - slot 0 is valid in the first window cycle
   * - ``a_perm_valid``
     - at ``kb_cand_start``, ``soft_in_perm`` holds every real column once and
       every position at or above ``2 x layers`` its own index
   * - ``a_alt_form``
     - a valid alternative slot holds at least one alternative. In each
       alternative ``a0`` and ``a1`` are both zero or both not zero, an absent
       one has distance 0, the third is absent in window cycle 9, and bits 78
       and 79 of the slot are zero
   * - ``a_latency``
     - ``soft_llr_valid`` is high exactly ``SLV_SOFT_LAT`` cycles after each
       ``kb_cand_start`` and at no other time
   * - ``a_inactive_zero``
     - LLRs of layers at or above the vector's ``layers`` are zero
   * - ``a_erased_zero``
     - every LLR of an erased vector is zero
   * - ``a_unused_zero``
     - LLRs of bits at or above ``2m`` are zero
   * - ``a_symmetric_clip``
     - no LLR equals -4096

Verification
------------

The unit test is ``dv/tests/unit/soft/test_soft.py``, run with
``cd dv && python3 -m pytest -q tests/unit/soft``. Expected values come from
``dv/model/soft_model.py``, and the last test also from an independent
floating-point calculation. Outside windows the testbench drives random data
on every candidate and field input. Every test checks that each output
appears exactly ``SLV_SOFT_LAT`` cycles after its window started.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``soft_random_all_modes``
     - 282 vectors: every layer count, modulation and order of whole layers,
       then random orders of the active real columns, random distances,
       paths in all three slots, alternatives in all three fields (with
       distances below the best path's included) and invalid slots, windows
       back to back and then with gaps, bit-exact against the model. At least a third of the active LLRs
       must lie strictly inside the clip range.
     - pass
   * - ``soft_relaxed_clip``
     - lone best paths, and lists in which only one column varies, for every
       layer count and modulation. The lone-path LLRs are also checked against
       the bits of the NR modulation mapper (py3gpp ``nrSymbolModulate``).
     - pass
   * - ``soft_erased``
     - erased and ordinary vectors alternating, erased ones all zero
     - pass
   * - ``soft_saturation``
     - largest noise reciprocal and scale, every bit with distinct distances at
       the clip value
     - pass
   * - ``soft_float_max_log``
     - one layer, QPSK and 16-QAM, full candidate list from random 2x2 R and
       z in the path slots, against floating-point max-log with the NR
       mapper's bits. The tolerance is two distance steps times the gain,
       plus 2^-14 relative, plus half an LLR step. The largest error seen was 0.90 of it.
     - pass
   * - ``soft_reset_mid_traffic``
     - reset for two cycles inside a window, with one more vector in the tail.
       Both are dropped, earlier vectors are delivered, and windows starting in
       the first cycle after reset and later are bit-exact.
     - pass
   * - ``soft_alternatives_split_columns``
     - 12 windows with alternatives in all three fields and the in-phase and
       quadrature columns of every layer at scattered sorted positions,
       bit-exact against the model and with the signs of plain max-log. At
       least one LLR of real columns 2 to 7 must change when the alternatives
       are left out.
     - pass
   * - ``soft_zero_gain``
     - 24 vectors over all modulations, 16 of them with a zero gain product
       (scale 0 or mantissa 0). Bit-exact outputs, and the tail's gain and
       shift probed against the model's, because a zero gain hides the shift
       at the ports.
     - pass
   * - ``soft_third_lane_minima``
     - 16 windows over every layer count and modulation in which slots 0 and
       1 vary only sorted positions 0 and 1 and slot 2 only the positions
       above, with slot-2 distances below the best path's and equal to slot
       0's in the same cycle. Bit-exact, with the signs of plain max-log. The
       bits whose only counter-hypothesis lies in slot 2 (more than one per
       window) must not be at the clip value, and more LLRs must change than
       there are such bits when slot 2 is left out.
     - pass

Counter-hypothesis study
------------------------

A bit takes the clip value when no candidate in the window carries its other
value, and the LLR quality figure (Acceptance tests, section LLR quality)
counts such bits where the reference LLR is small. Without slot 2 the figure
missed its bound of 2% per bit position at all three modulations.
``dv/model/llr_quality_study.py`` adds candidate paths to the window of the
bit-exact K-best and soft-output models and computes the figure again, with the traffic, LLR scaling and reference of
``dv/tests/top/test_accept_llr_quality.py``, whose helpers it imports. The
traffic is the test's own, one slot per modulation from the seeds
``SEED_LLR_QUALITY_16QAM`` (4611), ``SEED_LLR_QUALITY_64QAM`` (4612) and
``SEED_LLR_QUALITY_256QAM`` (4613), which gives 3,024 vectors and 12,096 LLRs
per bit position and modulation.

The options below add full-length paths to the window of slots 0 and 1. Each
added path takes part in the minima of every bit like a completed discarded
path. Level 8 has at most 11 children, so it never has a second discarded
path. Option 6 is slot 2 as built.

.. list-table::
   :header-rows: 1

   * - Option
     - Added paths
   * - 0
     - none, the window without slot 2
   * - 1
     - the second best discarded path of every level, completed by first
       children
   * - 2
     - at every level from 2 to 8, the best unpopped child that flips the
       first PAM bit (in the order 0 to 3) on which all 10 survivors agree,
       completed by first children
   * - 3
     - alternatives for the PAM bits of real column 2, taken from the best
       path's great-grandparent's child list as the column-1 alternatives
       are taken one level lower, and completed by first children at columns
       1 and 0
   * - 4
     - the second and third best discarded paths of levels 4 to 7, as the
       heads after an 11th and a 12th pop with replacement, completed
   * - 5
     - the second and third best discarded paths of every level, completed
   * - 6
     - the second and third sorter entries after the 10 pops at levels 4 to
       7, completed (slot 2 of the K-best search)

The table was printed by ``python3 dv/model/llr_quality_study.py`` in 177 s
with two worker processes on the design with slot 2. The figures are
pooled over the three SNRs of each modulation. Option 0 reproduces the
acceptance results of the design without slot 2 exactly at all 18 bit
positions, because the lane model is bit-exact and the draws are the same.
At a figure near 2%, one standard deviation of the sampling error is about
0.0013.

.. list-table:: Worst bit position per modulation, all three SNRs
   :header-rows: 1

   * - Option
     - 16-QAM
     - 64-QAM
     - 256-QAM
     - Positions above 0.02
     - Extra paths, most
   * - 0, window without the third lane
     - b0 0.0222
     - b2 0.0233
     - b5 0.0348
     - 10
     - 0
   * - 1, two discarded paths per level
     - b0 0.0146
     - b2 0.0153
     - b2 0.0222
     - 3
     - 6
   * - 2, discarded path flipping a bit the survivors lack
     - b3 0.0188
     - b2 0.0185
     - b5 0.0326
     - 4
     - 6
   * - 3, column-2 alternatives
     - b1 0.0212
     - b3 0.0222
     - b5 0.0344
     - 6
     - 4
   * - 4, three discarded paths at levels 4 to 7
     - b0 0.0141
     - b3 0.0122
     - b2 0.0184
     - 0
     - 8
   * - 5, three discarded paths per level
     - b0 0.0102
     - b0 0.0107
     - b2 0.0169
     - 0
     - 12
   * - 6, third lane, sorter entries 2 and 3 at levels 4 to 7
     - b0 0.0149
     - b2 0.0120
     - b2 0.0181
     - 0
     - 8

Slots 0 and 1 have no room for the added paths. Their 20 slots hold the 10
survivors, the 7 completed discarded paths and three alternative slots, and
the one free alternative field carries only columns 0 and 1. The window cannot
grow longer than 10 cycles, because a vector arrives every 10 cycles, so every
option needs a third candidate lane of 10 slots (option 5 a fourth). The
schedule below was read from the K-best chapter (section Schedule) before
slot 2 was built. A discarded path of level ``l`` that leaves the sorter
``n`` cycles after the best one is ready at ``91 + l + n`` at the earliest
and can sit in window cycle ``l - 2 + n`` or later.

.. list-table:: Fit in the K-best schedule, ``SLV_KB_LAT`` = 94 cycles
   :header-rows: 1

   * - Option
     - Window cycles on the third lane
     - Fits
   * - 1
     - 0 to 5, levels 2 to 7 in order
     - yes, if the completion stages of columns 1 and 0 are doubled, since
       they would carry up to 13 paths in 10 cycles
   * - 2
     - 2 to 8
     - probably. The search for the best unpopped child over the 10 parent
       lists after the last pop is assumed to take 3 cycles.
   * - 3
     - 7 to 9
     - no as a plain copy of the column-1 scheme. With two completion stages
       behind the record select in cycle 92, the alternative of PAM bit 3 is
       ready in cycle 104, one cycle after the window ends.
   * - 4 and 6
     - 2 to 9, two per level from level 4 up
     - yes, if the completion stages of columns 2 to 0 are doubled, since
       they would carry up to 15 paths in 10 cycles. Built so as slot 2.
   * - 5
     - 0 to 9 and two more slots on a fourth lane
     - in time, but 12 paths need a fourth lane

Slot 2 (option 6) meets the bound at every bit position, with a worst
figure of 0.0181 (256-QAM b2). The acceptance test on the RTL gives the
model's figures at all 18 positions. It differs from option 4 only in the
ranking. Option 4 takes the heads after further pops, which can be the next
child of the best discarded path's parent, while slot 2 takes the second and
third entries that the sorter holds after the 10 pops, which belong to other
parents and cost no extra pop. For option 4 a run over three slots per
modulation (``--slots 3``, same seeds, 27,216 vectors) gave 0.0169 (256-QAM
b4) against 0.0327 without slot 2. The cost is 8 more paths per vector: a
third candidate lane and a third candidate per cycle in the minima, two more
sorter heads at each of levels 4 to 7, and a second chain of completion
stages for columns 2 to 0 (K-best search chapter, section Discarded-path
completion). Option 5 leaves more margin but needs 12 paths. Options 1 and 2
still miss the bound at 256-QAM (option 1 at b2, b4 and b5, option 2 at b2 to
b5), and option 3 misses it at every modulation.
