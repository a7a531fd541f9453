K-best search
=============

The K-best search (``slv_kbest``) detects one received vector every 10 cycles
on the real-valued tree of ``z = R a + w``. It keeps K=10 survivors per level
with on-demand Schnorr-Euchner enumeration, completes the best discarded path
of every level to full length, adds last-level counter-hypotheses, and hands
the soft-output unit a window of 20 candidate paths with full-length distances.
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
     - 2
     - out
     - slot valid
   * - ``kb_cand_path``
     - 80
     - out
     - slot ``s``, real column ``j`` at bit ``(s*8+j)*5``, signed odd symbol, 0 for idle levels,
       or last-level alternatives (see Last-level expansion)
   * - ``kb_cand_ped``
     - 48
     - out
     - slot ``s`` at bit ``s*24``, full-length distance, unsigned, 8 fractional bits

Invalid slots carry zero path and distance. Outside a window both slots are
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
   * - ``slv_kbest_compl``
     - first-child extension of a discarded path at one level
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

Last-level expansion
~~~~~~~~~~~~~~~~~~~~

At the first pop of level 1 the best parent's child list is captured. For
every bit of real column 0 (b0, b2, b4 and b6, as many as the modulation has),
the first child in that list whose bit differs from the best path's bit is
the bit's counter-hypothesis. A bit with no such child among the 11 has none.

These children differ from the best path only in column 0, and each one's
distance is at least the best path's, because the best path is the first
child of the same parent. The window therefore carries each as an
alternative, which is its column-0 symbol and its full-length distance.
Two alternatives fit in one slot, so the four counter-hypotheses of 256-QAM
share the three slots left by the survivors and the completed discarded
paths. An alternative slot is laid out as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - first alternative's symbol
     - ``kb_cand_path`` of the slot, ``[4:0]``
   * - second alternative's symbol
     - ``kb_cand_path`` of the slot, ``[9:5]``
   * - second alternative's distance
     - ``kb_cand_path`` of the slot, ``[33:10]``
   * - first alternative's distance
     - ``kb_cand_ped`` of the slot

A missing alternative has symbol 0 and distance 0. The slot is valid when
it holds at least one alternative, and unused bits are 0.

Candidate window
----------------

.. list-table::
   :header-rows: 1

   * - Window cycle
     - Slot 0
     - Slot 1
   * - 0
     - best path (survivor 0 of level 1), always valid
     - completed discarded path of level 2
   * - 1 to 6
     - survivors 1 to 6 of level 1
     - completed discarded paths of levels 3 to 8
   * - 7
     - survivor 7 of level 1
     - alternative flipping b0 of column 0
   * - 8
     - survivor 8 of level 1
     - alternative flipping b2 of column 0
   * - 9
     - survivor 9 of level 1
     - alternatives flipping b4 (first) and b6 (second) of column 0

Survivors leave in nondecreasing distance order. Slot 0 of cycle 0 is the
K-best hard decision. A completed discarded path can have a smaller
full-length distance than the hard decision, so a consumer that needs the
smallest distance in the window must take it over all 20 slots. The
max-log LLRs of the soft-output unit do so.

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
   * - last-level expansion captured
     - 92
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
     - all 20 slots bit-exact against ``model.kbest_model`` for 128 vectors, every layer count and modulation, quantized R and z from Rayleigh channels through ``numpy.linalg.qr``, a vector every 10 cycles, tiles back to back, ``kb_cand_start`` 94 cycles after every vector. Every test compares each slot's valid bit, path and distance words whole, so invalid slots and the unused bits of alternative slots must be zero.
   * - ``review_case_completion``
     - R = I, 16-QAM, z 1.0 at levels 8 to 4 and 4.2 at levels 3 to 1: best path 4.34, completed discarded path of level 4 8.34, bit-exact
   * - ``zero_diagonal``
     - zero diagonal elements and zero columns, gaps between tiles, bit-exact
   * - ``level_latency``
     - first survivor of every level at the cycles in the latency table
   * - ``test_ped_sort.py``
     - ``slv_ped_sort`` alone, 300 random fills of one or two entries per cycle and pops with and without replacement against a stable Python sort
   * - ``test_kbest_model.py``
     - the model alone: every slot's distance, alternatives included, equals a direct level-by-level evaluation, alternatives never beat the best path, each alternative is the best parent's first child flipping its bit and 256-QAM always has one for b6, the child order is sorted by distance, the floating-point K-best equals exhaustive search, the bit-exact best path agrees with the floating-point K-best (at least 95% at 25 dB)
   * - ``lane_qam256_b6_alternative`` (``dv/tests/unit/lane/test_lane.py``)
     - 12 256-QAM tiles with two to four layers, chosen with the models so that each holds vectors whose b6 takes its smallest counter-hypothesis distance from the second alternative alone. All LLRs of the lane are bit-exact against ``model.lane_model``, and in those vectors b6 is not at the clip value and its magnitude is not above the one the models give without the second alternative.

The bound checkers (``rtl/checkers/slv_kbest_chk.sv``,
``rtl/checkers/slv_ped_sort_chk.sv``) assert that the sorter never holds more
than 10 entries, that pops of one vector leave in nondecreasing order, that a
replacement never sorts ahead of the entry it replaces, that
``kb_cand_start`` follows ``kb_in_valid`` by exactly ``SLV_KB_LAT`` cycles,
that slot 0 is valid at every ``kb_cand_start``, and that vectors arrive at
least 10 cycles apart.

Synthesis
---------

.. list-table:: ``make synth SYNTH_TOP=slv_kbest``, ASAP7 slow corner, 2,713 ps
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 395,589
   * - registers
     - 103,919
   * - area
     - 58,569 um2
   * - setup slack, layout estimate
     - +11 ps
   * - worst setup slack, ideal clock and fan-out wires, before buffering
     - -511 ps, at the F2 squares of level 7
   * - latest path by the layout estimate
     - tile parity of the schedule through the table select to the F1 stage of the level-4 completion

The figures were measured before the residual stage became a shared module
and the fourth last-level alternative was added, and have not been measured
since.

Known limitations
-----------------

- Only the bits of real column 0 have counter-hypotheses of their own. The
  bits of column 1 (b1, b3, b5 and b7 of sorted position 0) and of the higher
  columns take the clip value when no survivor or completed discarded path
  flips them, which is common for the quadrature bits of 256-QAM.
- Slot 0 holds the K-best hard decision, which is not always the smallest
  distance in the window (see Candidate window).
- The layout has not been run. Synthesis meets the clock only by its
  estimate of the layout (see Synthesis), with 11 ps to spare. Before sizing
  and buffering, the 16x16 squares of F2 miss it by up to 511 ps.
- The search is large (see Synthesis). Every level keeps 20 parent slots of
  about 500 bits, 16 squarers per PE-II and two constant sets.
- The simulator takes three to four minutes to build the search testbench on
  two cores, well over the two minutes aimed at for a unit test.
