K-best search
=============

The K-best search (``slv_kbest``) detects one received vector every 10 cycles
on the real-valued tree of ``z = R a + w``. It keeps K=10 survivors per level
with on-demand Schnorr-Euchner enumeration, completes the best discarded path
of every level and the second and third best of levels 4 to 7 to full length,
adds counter-hypotheses for the bits of the last two real columns, and hands
the soft-output unit a window of candidate paths with full-length distances.
The method is the on-demand K-best with PE-I and PE-II of "A WiMAX/LTE
Compliant FPGA Implementation of a High-Throughput Low-Complexity 4x4 64-QAM
Soft MIMO Receiver" (section III.A and Table I) and the Modified K-Best
Schnorr-Euchner soft output that it cites, with relevant discarded-path
selection and last-stage on-demand expansion.

The latency is ``SLV_KB_LAT`` = 94 cycles from ``kb_in_valid`` to
``kb_cand_start`` for every layer count, modulation and channel. The figure is
held in ``rtl/include/slv_kbest.vh``. The search never stalls.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - 1
     - in
     - clock, asynchronous reset, active low
   * - ``kb_in_valid``
     - 1
     - in
     - one vector, at least 10 cycles after the previous one
   * - ``kb_in_first``
     - 1
     - in
     - first vector of a tile, ``kb_in_r`` carries the tile's R
   * - ``kb_in_r``
     - 1024
     - in
     - R[i][j] at bit ``(i*8+j)*16``, signed, 7 fractional bits
   * - ``kb_in_z``
     - 144
     - in
     - z[i] at bit ``i*18``, signed, 7 fractional bits, symbol units
   * - ``kb_in_layers``, ``kb_in_mod``
     - 3, 2
     - in
     - active layers (1 to 4) and modulation code, constant over a tile
   * - ``kb_cand_start``
     - 1
     - out
     - first cycle of the vector's 10-cycle candidate window
   * - ``kb_cand_valid``
     - 3
     - out
     - bit ``s`` set when slot ``s`` is valid
   * - ``kb_cand_path``
     - 160
     - out
     - slot 0 at bits 0 to 39, slot 1 at bits 40 to 119, slot 2 at bits 120 to 159. A path
       holds real column ``j`` at bit ``j*5`` of its slot as a signed odd symbol (0 for idle
       levels), and the upper 40 bits of slot 1 stay 0. Slot 1 of window cycles 7 to 9 holds
       alternatives instead (see Last-level expansion)
   * - ``kb_cand_ped``
     - 72
     - out
     - slot ``s`` at bit ``s*24``, full-length distance, unsigned, 8 fractional bits

Invalid slots carry zero path and distance. Outside a window every slot is
invalid.

Arithmetic
----------

Level ``l`` (8 at the root, 1 at the leaf) detects real column ``j = l-1``.
Every path carries the interference-cancelled values ``c_i = z_i - sum R_ik a_k``
of the rows not yet detected, exactly, in 24-bit signed registers with 7
fractional bits. They cannot overflow, because ``|z| < 2^17`` and each of at
most seven products ``R_ik a_k`` is below ``2^19``. The new symbol's
interference ``R_ik a_j`` is a product with a 5-bit odd symbol, which is formed
as a shift-add.

A child ``a`` at column ``j`` has the residual ``e = c_j - R_jj a`` and the
distance

``ped_child = min(ped_parent + floor(e^2 / 64), 2^24 - 1)``

which is the square truncated to 8 fractional bits and a saturating 24-bit
sum. In hardware a residual outside the 16-bit signed range saturates the
distance directly, so the squarer is 16x16.

The PAM points of a level are indexed ``p = 0..15`` with ``a = 2p - 15``. The
points of modulation code ``mod`` are ``8 - 2^mod <= p <= 7 + 2^mod``.

Child order
~~~~~~~~~~~

The first child is found without a divide. The value ``c_j`` is compared with
the 15 thresholds ``R_jj (2p - 16)``, ``p = 1..15``. The count of thresholds
at or below ``c_j`` is the nearest point, and it is clipped to the points of
the modulation, so a tie between two points takes the larger one. Further
children follow in zig-zag order, first towards ``c_j`` (towards larger
points when ``c_j - R_jj a0 >= 0``), then alternately on both sides. At the
edge of the constellation the remaining children continue on the open side.
Along this order the distance never decreases. A parent has at most 11
children in its list (2, 4, 8 and 11 for QPSK to 256-QAM), which is enough for
10 survivors and one discarded path.

All multiples ``R_jj m`` and ``R_(j-1)j m`` for ``m = 0..15`` are formed once
per tile and per level, so the thresholds, the residuals of all 16 points and
the next level's residual of any child are single additions.

Search structure
----------------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``slv_kbest``
     - schedule, root, levels 7 to 1, completion chain, last-level expansion, window
   * - ``slv_kbest_root``
     - level 8, one parent, its 11 children in order, handed to level 7 two per cycle
   * - ``slv_kbest_level``
     - levels 7 to 1, PE-II per input lane, two sorter and parent-slot banks, PE-I pop logic
   * - ``slv_kbest_pe2``
     - first child, child order and the distances of all children of one parent
   * - ``slv_ped_sort``
     - streaming insertion sorter of 10 entries, two insertions or one pop with replacement per cycle
   * - ``slv_kbest_rank``
     - levels 4 to 7, the second and third sorter entries after the pops, held and cancelled from the rows below
   * - ``slv_kbest_compl``
     - first-child extension of a discarded path or a column-1 alternative at one level
   * - ``slv_kbest_alt``
     - counter-hypotheses of columns 0 and 1, packing of the alternative slots
   * - ``slv_kbest_residual``
     - threshold comparisons and residuals of all 16 points, shared by PE-II and the completion stages
   * - ``slv_kbest_const``
     - tile constants of one level, two sets selected by tile parity

PE-II
~~~~~

PE-II takes one parent per cycle (two lanes at level 7) and runs four stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F1
     - 15 threshold comparisons and the residuals of all 16 points
   * - F2
     - first child, zig-zag list, 16 squares
   * - F3
     - 16 saturating distance additions
   * - F4
     - distances put in child order, next-level residual of the first two children, sorter insertion and parent-slot write

The parent slot holds the child symbols, the distances of children 1 to 10,
the number of children left, the next-level residual of the current and the
next child, and the parent's path and residuals.

PED sorter and PE-I
~~~~~~~~~~~~~~~~~~~

``slv_ped_sort`` keeps its entries (distance and parent tag) in ascending
order. An inserted entry goes behind every entry with an equal or smaller
distance, and two entries inserted in one cycle keep their lane order. In the
fill phase the first children enter as they leave PE-II, one or two per cycle.
Selection starts one cycle after the last first child. In each of the 10
selection cycles PE-I pops the head, announces it as the next survivor and
inserts the same parent's next child in the same cycle. The replacement
distance was computed in F3, and the next-level residual of the following
child is one table addition, so no multiply follows a pop. The head left after
the 10 pops is the level's best discarded path.

Two sorters and two sets of parent slots alternate by vector, because a
level's selection of one vector overlaps the fill of the next.

Idle levels
~~~~~~~~~~~

Levels above ``2 x layers`` are idle. An idle level passes each parent
through with symbol 0, its distance unchanged and no further children, so
the single path leaves the root as survivor 0 and the first active level
expands it like a root. The schedule is the same in every mode.

Tile constants
~~~~~~~~~~~~~~

Each level holds two constant sets, selected by the tile parity that every
vector carries. A set is loaded from the level above two cycles before the
tile's first vector reaches the level, and its multiples one cycle later.
Because tiles are at least 40 cycles apart, a set is never reloaded while a
vector of its tile is still in the level.

Discarded-path completion
~~~~~~~~~~~~~~~~~~~~~~~~~

The relevant discarded path of a level is the best one, the sorter head after
the 10 pops (the root's 11th child at level 8). It is extended by its first
child at every lower level, in one completion stage per level with a latency
of 4 cycles. Paths wait 10 cycles between stages so that the paths of one
vector pass each stage in consecutive cycles, and the discarded path of the
level above joins in the free cycle ahead of them. Only full-length distances
leave the search.

At levels 4 to 7 the second and third entries of the sorter after the 10
pops are completed as well. These ranked paths (ranks 2 and 3) are taken in
the sorter's own order, so ties stay as the sorter placed them, and they
belong to different parents. An
entry that the sorter does not hold, because fewer candidates are left or the
level is idle, gives an invalid slot. All three entries are read in the
cycle after the last pop, because the vector after next clears the sorter and
starts to refill the parent slots in that cycle. ``slv_kbest_rank`` holds the
two ranked paths for 10 cycles and subtracts their symbol's interference
from the rows below, like the best discarded path.

The ranked paths use the completion arithmetic of the best discarded path.
The completion stages of columns 5 to 3 take them in the cycles that the
best discarded paths leave free, which fills the column-3 stage in every
cycle. The stages of columns 2 to 0 would have to carry up to 15 paths in 10
cycles, so they are doubled. The second chain of three completion stages
carries the 8 ranked paths of a vector in consecutive cycles, 10 cycles
apart from stage to stage, and hands them to slot 2 of the window in order
of level and rank. A flag travels with every path of the shared stages and
keeps the ranked paths out of the first chain below column 3.

Last-level expansion
~~~~~~~~~~~~~~~~~~~~

The best path receives a counter-hypothesis (an alternative) for every PAM
bit of real columns 0 and 1. An alternative is a full candidate path that
equals the best path except in columns 0 and 1, and it comes with its
full-length distance. A bit has no alternative when it lies beyond the
modulation or when no child in the list flips it.

For PAM bit ``t`` of column 0, the best parent's child list is captured at the
first pop of level 1. The alternative's column-0 symbol is the first child in
that list whose bit ``t`` differs from the best path's. Its column-1 symbol is
the best path's, and its distance is the child's distance from the list.
These alternatives never have a smaller distance than the best path, because
the best path is the first child of the same parent.

For PAM bit ``t`` of column 1, the list is the best path's grandparent's child
list at column 1 (the grandparent is the best path over columns 7 to 2). The
alternative's column-1 symbol ``a1`` is the first child in that list whose bit
``t`` differs from the best path's. Its column-0 symbol ``a0`` is the first
child below ``a1``, chosen by the threshold count as everywhere else in the
search. Its distance is the level-2 distance of ``a1`` plus ``floor(e^2 / 64)``
with ``e = c0 - R00 a0``, where ``c0`` is row 0 cancelled by ``a1``. The
residual and the sum saturate as in the search. A column-1 alternative can
have a smaller distance than the best path.

The grandparent is only known at the first pop of level 1, when level 2's
parent slots are already being refilled by the vector after next, and every
pop shifts a slot's own list. The column-1 alternatives are therefore built
as follows:

1. Level 2 keeps an unshifted copy of each parent slot's child list, with the
   distances of all 11 children, written together with the slot.
2. At every level-2 pop the popped survivor's alternatives are looked up in
   the copy of its parent's list, and row 0 is cancelled with each ``a1`` (a
   16 by 5 product with R01). The result is kept per survivor in one of two banks of
   10 records, selected by the vector's sorter bank.
3. At the first pop of level 1 the head's parent tag, which is the index of
   the level-2 survivor that the best path descends from, selects the record.
4. The alternatives of PAM bits 0 to 3 pass one per cycle through a column-0
   completion stage, which adds the first child and its increment in 4 cycles.

Three alternatives fit in one slot, so slot 1 of the candidate bus is 80 bits
wide. An alternative slot is laid out as follows, with bits counted within
slot 1 of ``kb_cand_path``.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - A, column-0 symbol
     - ``[4:0]``
   * - A, column-1 symbol
     - ``[9:5]``
   * - A, distance
     - ``kb_cand_ped`` of the slot
   * - B, column-0 symbol, column-1 symbol, distance
     - ``[14:10]``, ``[19:15]``, ``[43:20]``
   * - C, column-0 symbol, column-1 symbol, distance
     - ``[48:44]``, ``[53:49]``, ``[77:54]``
   * - unused
     - ``[79:78]``

A missing alternative has both symbols and its distance at 0. The slot is
valid when it holds at least one alternative, and unused bits are 0.

Candidate window
----------------

Slot 2 of window cycle ``2 + 2 (l - 4) + (m - 2)`` holds the ``m``-th best
discarded path of level ``l`` (``m`` = 2 or 3, ``l`` = 4 to 7), completed.

.. list-table::
   :header-rows: 1

   * - Window cycle
     - Slot 0
     - Slot 1
     - Slot 2
   * - 0
     - best path (survivor 0 of level 1), always valid
     - completed discarded path of level 2
     - invalid
   * - 1
     - survivor 1 of level 1
     - completed discarded path of level 3
     - invalid
   * - 2, 3
     - survivors 2 and 3 of level 1
     - completed discarded paths of levels 4 and 5
     - second and third discarded paths of level 4, completed
   * - 4, 5
     - survivors 4 and 5 of level 1
     - completed discarded paths of levels 6 and 7
     - second and third discarded paths of level 5, completed
   * - 6
     - survivor 6 of level 1
     - completed discarded path of level 8
     - second discarded path of level 6, completed
   * - 7
     - survivor 7 of level 1
     - alternatives A, B and C for PAM bits 0, 1 and 2 of column 0
     - third discarded path of level 6, completed
   * - 8
     - survivor 8 of level 1
     - A for PAM bit 3 of column 0, B and C for PAM bits 0 and 1 of column 1
     - second discarded path of level 7, completed
   * - 9
     - survivor 9 of level 1
     - A and B for PAM bits 2 and 3 of column 1, C always empty
     - third discarded path of level 7, completed

Survivors leave in nondecreasing distance order. Slot 0 of cycle 0 is the
K-best hard decision. A completed discarded path in slot 1 or 2 or a column-1
alternative can have a smaller full-length distance than the hard decision, so a
consumer that needs the smallest distance in the window must take it over
every slot and alternative. The max-log LLRs of the soft-output unit do so.

Schedule
--------

Cycle 0 is the ``kb_in_valid`` cycle.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - root constants and z registered
     - 0
   * - root multiples
     - 1
   * - root PE-II, F1 to F4
     - 2 to 5
   * - root children to level 7, pairs 0 to 4
     - 6 to 10
   * - level 7 selection, pops 0 to 9
     - 14 to 23
   * - level ``l`` <= 6 selection start
     - 27 + 13 (6 - l), 92 at level 1
   * - discarded path of level ``l`` into completion
     - 11 + 13 (8 - l)
   * - completed discarded path of level ``l`` ready
     - 91 + l
   * - ranked paths of level ``l`` read from the sorter, held
     - 11 + 13 (8 - l), one cycle later
   * - ranked paths of levels 7, 6 and 5 into the shared stage of column ``l - 2``
     - 30 and 31, 42 and 43, 54 and 55
   * - ranked paths into the second chain's stages of columns 2, 1 and 0
     - 63 to 70, 77 to 84, 91 to 98
   * - ranked path of level ``l`` and rank ``m`` ready
     - 85 + 2 l + m
   * - column-1 alternatives of level-2 survivor ``i`` looked up, record written
     - 80 + ``i``, 81 + ``i``
   * - best parent's child list captured, column-1 record selected
     - 92
   * - column-0 alternatives ready
     - 94
   * - column-1 alternative of PAM bit ``t`` into completion, ready
     - 93 + ``t``, 98 + ``t``
   * - ``kb_cand_start``
     - 94

Latency
-------

.. list-table:: Measured by ``level_latency`` in ``dv/tests/unit/kbest/test_kbest.py``
   :header-rows: 1

   * - Step
     - Cycles
   * - vector in to the root's first pair
     - 6
   * - root's first pair to level 7's first survivor
     - 8
   * - each of levels 6 to 1, first survivor to first survivor
     - 13
   * - level 1's first survivor to ``kb_cand_start``
     - 2
   * - total, ``SLV_KB_LAT``
     - 94

Verification
------------

The tests run with

``cd dv && SLV_BUILD_DIR=/work/build/kbest python3 -m pytest -q tests/unit/kbest``

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``random_full_rate``
     - all 30 slots bit-exact against ``model.kbest_model`` for 128 vectors, every layer count and modulation, quantized R and z from Rayleigh channels through ``numpy.linalg.qr``, a vector every 10 cycles, tiles back to back, ``kb_cand_start`` 94 cycles after every vector. Every test compares each slot's valid bit, path and distance words whole, so invalid slots and the unused bits of alternative slots must be zero.
   * - ``random_full_rate`` (slot 2)
     - every window cycle of slot 2 that the layer count and modulation allow is seen valid at least once. Every test also checks that slot 2 is zero in window cycles 0 and 1 and for every level above twice the layer count.
   * - ``third_lane_paths``
     - R = I with equal distances in the sorters of levels 4 to 7 (every slot of slot 2 valid), R = I with every distance saturated (levels 4 and 5 at the largest distance, ties in arrival order), 16-QAM tiles chosen with the model whose level keeps only two sorter entries (rank 2 valid, rank 3 invalid), and 256-QAM with two layers, where level 4 keeps one entry (slot 1 valid, slot 2 empty), bit-exact
   * - ``column1_alternatives``
     - directed ties on R = I and random tiles of every modulation, chosen with the models so that each holds vectors in which a column-1 alternative sets the smallest distance of some bit value, bit-exact
   * - ``review_case_completion``
     - R = I, 16-QAM, z 1.0 at levels 8 to 4 and 4.2 at levels 3 to 1: best path 4.34, completed discarded path of level 4 8.34, bit-exact
   * - ``zero_diagonal``
     - zero diagonal elements and zero columns, gaps between tiles, bit-exact
   * - ``level_latency``
     - first survivor of every level at the cycles in the latency table
   * - ``test_ped_sort.py``
     - ``slv_ped_sort`` alone, 300 random fills of one or two entries per cycle and pops with and without replacement against a stable Python sort
   * - ``test_kbest_model.py``
     - the model alone: every slot's distance, alternatives included, equals a direct level-by-level evaluation, each column-0 alternative is the best parent's first child flipping its bit and 256-QAM always has one for b6, the column-1 alternatives equal a rebuild from R, z and the best path alone, they leave fewer bits of the last two columns without a counter-hypothesis, the child order is sorted by distance, the floating-point K-best equals exhaustive search, the bit-exact best path agrees with the floating-point K-best (at least 95% at 25 dB), slot 2 equals a rebuild from the survivors' next children alone, leaves slots 0 and 1 unchanged and never adds bits without a counter-hypothesis
   * - ``lane_qam256_b6_alternative`` (``dv/tests/unit/lane/test_lane.py``)
     - 12 256-QAM tiles with two to four layers, chosen with the models so that each holds vectors whose b6 takes its smallest counter-hypothesis distance from its column-0 alternative alone. All LLRs of the lane are bit-exact against ``model.lane_model``, and in those vectors b6 is not at the clip value and its magnitude is not above the one the models give without that alternative.

The bound checkers (``rtl/checkers/slv_kbest_chk.sv``,
``rtl/checkers/slv_ped_sort_chk.sv``) assert that the sorter never holds more
than 10 entries, that pops of one vector leave in nondecreasing order, that a
replacement never sorts ahead of the entry it replaces, that
``kb_cand_start`` follows ``kb_in_valid`` by exactly ``SLV_KB_LAT`` cycles,
that slot 0 is valid at every ``kb_cand_start``, and that vectors arrive at
least 10 cycles apart. In the window they assert that a path in slot 1
leaves the slot's upper 40 bits at 0, and that in an alternative slot the
unused bits and field C of cycle 9 are 0, every alternative is either all
zero or holds two odd symbols, the slot is valid exactly when it holds an
alternative, a column-0 alternative keeps the best path's column-1 symbol
and changes its column-0 symbol, and a column-1 alternative changes the best
path's column-1 symbol. Every slot is invalid outside a window, and an
invalid slot of any lane carries zero path and distance. Slot 2 is invalid in
window cycles 0 and 1, and a valid slot-2 path holds odd symbols in columns 0
to 3.

Synthesis
---------

.. list-table:: ``make synth SYNTH_TOP=slv_kbest``, ASAP7 slow corner, 2,713 ps
   :header-rows: 1

   * - Figure
     - Without slot 2
     - With slot 2
   * - cells
     - 429,524
     - 469,677
   * - registers
     - 115,821
     - 121,635
   * - area
     - 64,118 um2
     - 68,893 um2
   * - setup slack, layout estimate
     - +0 ps
     - +3 ps
   * - worst setup slack, ideal clock and fan-out wires, before buffering
     - -498 ps
     - -491 ps
   * - latest path by the layout estimate
     - level-2 sorter tag to the F1 stage of the column-0 completion
     - level-2 sorter tag to the F1 stage of the level-1 PE-II

Slot 2 adds 40,153 cells (9.3%) and 5,814 registers. The ranked paths read
the parent slots in the same cycle as the best discarded path, but none of
them is among the latest paths of either report. Before sizing and
buffering, the worst paths remain those of the search itself (the next-level
residual of a popped child and the F2 squares).

Known limitations
-----------------

- Only the bits of real columns 0 and 1 have counter-hypotheses of their
  own. The bits of columns 2 to 7 take the clip value when no candidate in
  the window flips them. Slot 2 makes this rarer but does not rule it out.
- The ranked paths are the sorter's second and third entries, which belong
  to different parents. A level's second best discarded path overall can be
  the next child of the best discarded path's parent, and it is then not in
  the window.
- Levels 2, 3 and 8 have no ranked paths (level 8 never has a second
  discarded path).
- A column-1 alternative takes only the first child below its ``a1``, and its
  ``a1`` comes from the best path's grandparent, not from the other level-2
  parents.
- Slot 0 holds the K-best hard decision, which is not always the smallest
  distance in the window (see Candidate window).
- Synthesis meets the clock only by its estimate of the layout (see
  Synthesis), with 3 ps to spare. Before sizing and buffering, the search
  misses it by up to 491 ps.

  Laid out whole, the search passes at both corners, with +393 ps of setup
  slack at WC from ``kb_in_valid`` into the root's constants and +472 ps from
  register to register (``make pnr``, Synthesis chapter, section Layout
  results).
- The search is large (see Synthesis). Every level keeps 20 parent slots of
  about 500 bits, 16 squarers per PE-II and two constant sets. The column-1
  alternatives add about 12,000 registers, mostly the unshifted copies of
  level 2's child lists (20 of 323 bits) and the survivor records (20 of 216
  bits). Slot 2 adds about 5,800 registers, mostly the held ranked paths of
  levels 4 to 7 and the second completion chain with its delay lines.
- The simulator takes three to four minutes to build the search testbench on
  two cores, well over the two minutes aimed at for a unit test.
