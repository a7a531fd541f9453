Lane
====

A lane (``slv_lane``) detects one tile of four vectors every 40 cycles. It
contains one sorted QR engine (``slv_qr``), one K-best search (``slv_kbest``),
one soft-output unit (``slv_soft``), the quality unit (``slv_lane_quality``)
that forms one record per tile for the quality statistics unit, and the
context unit (``slv_lane_ctx``). The context unit holds a queue of the
descriptor fields that the soft-output unit and the quality record need, and
the feed that hands the tile's four Z vectors to the search 10 cycles apart.
``slv_lane`` itself contains only these five instances and the wires between
them, so the lane's own logic is laid out with the context unit. The top level
instantiates three lanes. A lane never stalls, and every step runs a fixed
number of cycles after ``lane_start``.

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
   * - ``lane_start``
     - 1
     - in
     - tile start, at most once every 40 cycles
   * - ``lane_h``
     - 1024
     - in
     - channel matrix, valid with ``lane_start``
   * - ``lane_y``
     - 512
     - in
     - four received vectors, vector ``v`` antenna ``a`` at bit ``(v*4+a)*32``,
       valid with ``lane_start``
   * - ``lane_desc``
     - ``SLV_TD_W``
     - in
     - tile descriptor, valid with ``lane_start``
   * - ``lane_llr_valid``
     - 1
     - out
     - one cycle per vector
   * - ``lane_llr``
     - 416
     - out
     - 32 internal LLRs of one vector, format of ``soft_llr``
   * - ``lane_st_valid``
     - 1
     - out
     - one cycle per tile, ``SLV_ST_REC_LAT`` cycles after ``lane_start``
   * - ``lane_st_rec``
     - ``SLV_ST_REC_W``
     - out
     - the tile's quality record, valid with ``lane_st_valid``

The detection path uses only the layers, modulation, scale, noise reciprocal
and erase fields of the descriptor. The valid mask is not used there: padded
vectors are zero, pass through like any other, and their LLRs are dropped by
the output unit. The quality record also takes the allocation, slot and valid
mask, and leaves padded vectors out of its energies. The record, its best-path
rule and its timing are described in the quality statistics unit chapter.
The quality unit is connected to slots 0 and 1 of the candidate bus only,
because its best-path rule does not consider slot 2.

Schedule
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``t``
     - ``lane_start``, descriptor fields written to the queue
   * - ``t + SLV_QR_LAT``
     - ``qr_out_valid``. Vector 0 enters the search with R (``kb_in_first``),
       the permutation is written to the queue and Z vectors 1 to 3 are held.
   * - ``t + SLV_QR_LAT + 10v``
     - vector ``v`` enters the search
   * - ``t + SLV_QR_LAT + SLV_KB_LAT + 10v``
     - candidate window of vector ``v``, queue fields presented to
       ``slv_soft``
   * - ``t + SLV_LANE_LLR_LAT + 10v``
     - ``lane_llr_valid`` for vector ``v``
   * - ``t + SLV_ST_REC_LAT``
     - ``lane_st_valid``, 15 cycles after the candidate window of vector 3

``SLV_LANE_LLR_LAT`` is ``SLV_QR_LAT + SLV_KB_LAT + SLV_SOFT_LAT`` and is
defined in ``rtl/include/slv_latency.vh``.

Vector 0 is taken from the QR outputs in the cycle of ``qr_out_valid``, so R
and vector 0 reach the search without a register in between. Vectors 1 to 3
are selected from the held Z by a case on the vector number, so no index can
reach past the three held vectors. The QR outputs
are sampled only in that cycle. The search's layers and modulation come from
the queue entry in the same cycle and from a copy held for vectors 1 to 3.

Descriptor queue
----------------

The queue is held in flops in ``slv_lane_ctx``. Each entry holds layers,
modulation, scale, noise reciprocal, erase, valid mask, allocation, slot, the
IRC flag and the whitening exponent (59 bits, ``CTX_W``) and the real column
permutation (24 bits, ``SLV_PERM_W``). The permutation is written from
``qr_out_perm`` and reaches ``slv_soft`` (``soft_in_perm``) and the quality
record unchanged, in the form of the Sorted QR engine chapter. Four pointers walk
the queue in tile order:

.. list-table::
   :header-rows: 1

   * - Pointer
     - Advances
     - Use
   * - write
     - at ``lane_start``
     - descriptor fields written
   * - QR
     - at ``qr_out_valid``
     - permutation written, layers and modulation given to the search
   * - soft
     - at the fourth ``kb_cand_start`` of a tile
     - fields and permutation presented to ``slv_soft`` at every window start
   * - record
     - at ``lane_st_pop``, the cycle before ``lane_st_valid``
     - layers and valid mask given to ``slv_lane_quality`` for the residuals
       of every vector, and allocation, slot, valid mask, erase and noise
       reciprocal taken into the record

An entry lives from ``lane_start`` to the cycle before ``lane_st_valid``, a
span of ``SLV_QR_LAT + SLV_KB_LAT + 30 + SLV_ST_Q_LAT - 1`` cycles. The depth
is the power of two at or above the number of tiles that can start within
that span at one tile per 40 cycles, and ``slv_lane_ctx`` derives it from
these localparams. With ``SLV_QR_LAT`` = 52 the span is 190 cycles, five
tiles are in flight and the queue has 8 entries. The depth stays at 8 up to a
span of 319 cycles. Reset empties the queue and stops any vector feed, and a
tile in flight during reset is lost.

Context unit
------------

``slv_lane_ctx`` holds the queue and the vector feed. Its inputs are
``lane_start``, the descriptor fields it keeps (``desc_layers`` to
``desc_wexp``), ``qr_out_valid``, ``qr_out_z`` and ``qr_out_perm`` from the QR
engine, ``kb_cand_start`` from the search and ``lane_st_pop`` from the quality
unit. Its outputs drive the search input (``kb_in_valid``, ``kb_in_z``,
``kb_in_layers``, ``kb_in_mod``), the queue fields of ``slv_soft``
(``soft_in_layers`` to ``soft_in_perm``) and those of ``slv_lane_quality``
(``lane_st_layers`` to ``lane_st_wexp``). In the cycle of ``qr_out_valid``
the search input passes from the QR outputs through a select without a
register, so the unit has paths from input to output. Every other output comes
from its registers.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Reset
     - Content
   * - ``lane_ctx_q``
     - ``CTX_DEPTH`` x 59
     - none
     - descriptor fields of each tile in flight
   * - ``lane_perm_q``
     - ``CTX_DEPTH`` x 24
     - none
     - permutation of each tile in flight
   * - ``lane_wr_ptr_q``, ``lane_qr_ptr_q``, ``lane_soft_ptr_q``,
       ``lane_st_ptr_q``
     - ``CTX_AW`` each
     - 0
     - write, QR, soft and record pointers
   * - ``lane_win_vec_q``
     - 2
     - 0
     - candidate windows seen of the tile at the soft pointer
   * - ``lane_z_q``
     - 432
     - none
     - Z vectors 1 to 3 of the last QR output
   * - ``lane_kb_layers_q``, ``lane_kb_mod_q``
     - 3, 2
     - none
     - layers and modulation for vectors 1 to 3
   * - ``lane_feed_q``
     - 1
     - 0
     - feed of vectors 1 to 3 in progress
   * - ``lane_feed_cnt_q``
     - 4
     - 0
     - cycles since the last vector entered the search
   * - ``lane_feed_vec_q``
     - 2
     - 0
     - vector the feed hands on next

Checker
-------

``rtl/checkers/slv_lane_chk.sv`` is bound to every ``slv_lane_ctx`` instance
and takes its ``CTX_DEPTH`` from there. It reads ``lane_llr_valid`` and
``lane_st_valid`` from the enclosing ``slv_lane`` by upward names, because a
bind into ``slv_lane`` could not take the depth parameter through a
hierarchical name.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_start_spacing``
     - ``lane_start`` at least 40 cycles apart
   * - ``a_search_spacing``
     - vectors enter the search at least 10 cycles apart
   * - ``a_queue_bound``
     - no more tiles held between ``lane_start`` and ``lane_st_pop`` than the
       queue has entries
   * - ``a_queue_not_empty``
     - every candidate window has a queue entry
   * - ``a_pop_after_windows``
     - ``lane_st_pop`` only for a tile whose four windows have passed
   * - ``a_soft_perm``
     - at every ``kb_cand_start``, the permutation presented to ``slv_soft``
       is the one ``qr_out_valid`` delivered for that window's tile
   * - ``a_qr_time``
     - ``qr_out_valid`` exactly ``SLV_QR_LAT`` after ``lane_start``
   * - ``a_window_time``
     - ``kb_cand_start`` exactly at ``t + SLV_QR_LAT + SLV_KB_LAT + 10v``
   * - ``a_llr_time``
     - ``lane_llr_valid`` exactly at ``t + SLV_LANE_LLR_LAT + 10v`` and at no
       other time
   * - ``a_rec_time``
     - ``lane_st_valid`` exactly ``SLV_ST_REC_LAT`` after ``lane_start`` and at
       no other time

Verification
------------

The lane test is ``dv/tests/unit/lane/test_lane.py``, run with
``cd dv && python3 -m pytest -q tests/unit/lane``. It compares every vector's
LLRs bit-exactly with ``dv/model/lane_model.py``, which composes the QR,
K-best and soft-output models, and checks that vector ``v`` of each tile
appears exactly at ``lane_start + SLV_LANE_LLR_LAT + 10v``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``lane_random_tiles``
     - 48 Rayleigh tiles over every layer count and modulation at 5 to 30 dB,
       some erased, 24 tiles at the full rate of one per 40 cycles and then
       random gaps
     - pass
   * - ``lane_corner_channels``
     - a zero column, a repeated column, column norms in reverse order, and a
       plain channel, for every modulation with four layers, back to back
     - pass
   * - ``lane_qam256_b6_alternative``
     - 256-QAM tiles of two to four layers with vectors whose b6 LLR is set
       by the column-0 alternative that flips b6
     - pass
   * - ``lane_column1_alternatives``
     - four tiles of every modulation, chosen with the models, in which the
       column-1 alternatives change LLRs, bit-exact against the lane model
     - pass
   * - ``lane_third_lane_counter_hypotheses``
     - three tiles of every modulation (four layers for QPSK, four and three
       otherwise), chosen with the models so that slot 2 of the candidate
       window alone carries the counter-hypothesis of some bits, bit-exact
       against the lane model
     - pass

``dv/tests/unit/lane/test_lane_quality.py`` checks the quality record of
every tile against the QR and K-best models (see the quality statistics unit
chapter for its tests). Its build also binds ``rtl/checkers/slv_lane_quality_chk.sv``,
which asserts the bound of the R and Z store, that every candidate window
finds its tile there, and that every record carries its tile's
``qr_out_perm`` (``a_rec_perm``).

The results above were obtained with the real-valued QR engine, at
``SLV_QR_LAT`` = 52 and ``SLV_KB_LAT`` = 94 (a lane LLR latency of 161
cycles), with the bound checkers of the QR engine, the K-best search, the
soft-output unit and the lane compiled in. Nearly all
of the run time is the simulator build of the whole lane. The test fails with
the missing files while any of the lane's RTL is absent.
