Quality statistics unit
=======================

Every lane measures each tile it detects and hands the quality statistics
unit (``slv_stats``) one record per tile. The record carries the tile's R
diagonal, its noise reciprocal, and the residual and signal energy of the
best path at each real level, summed over the tile's valid vectors. The unit
undoes the real-column permutation and accumulates the records per allocation
and original layer in two accumulator sets, selected by the parity of the slot
number. A fixed time after the commit that ends a slot, it forms the slot's
post-detection SINR and EVM for every layer of every allocation and publishes
them as a statistics page for software. The register side of the page is
described in the register map (sections Quality statistics and Concurrent
accesses).

All arithmetic is exact integer arithmetic in the formats below, and every
truncation is stated, so the page can be predicted bit for bit from the
bit-exact lane model.

Per-tile record
---------------

The record is formed in each lane by ``slv_lane_quality`` from the QR output,
the candidate windows of the K-best search and the tile descriptor.

Best path
~~~~~~~~~

The best path of a vector is the candidate with the smallest distance among
the full paths of its candidate window: slot 0 of every window cycle and slot
1 of window cycles 0 to 6. The alternatives in slot 1 of window cycles 7 to 9
are not considered, because they are children of the best parent at the last
level and their distance is never below that of slot 0. Invalid slots are not
considered. Among equal distances the first candidate in window order (cycle,
then slot 0 before slot 1) is taken, so slot 0 of cycle 0 is the result when
no candidate is strictly smaller. The bits of this path are the signs of the
vector's nonzero LLRs.

Energies
~~~~~~~~

Let ``r`` be the tile's R codes (16 bits, 7 fractional bits), ``z`` the
vector's Z codes (18 bits, 7 fractional bits) and ``a`` the best path's PAM
values (odd integers, 0 on idle levels). For real row ``i`` (0 to 7) the
residual is

``e_i = z_i - sum over j = i..7 of r_ij * a_j``

exactly, in codes with 7 fractional bits. It is clamped to
``c_i = max(-32767, min(32767, e_i))``. The vector's energies at row ``i``
are

- residual energy ``c_i^2`` (below 2^30, 14 fractional bits);
- signal energy ``(r_ii * a_i)^2`` (below 2^38, 14 fractional bits).

Both are summed over the vectors whose bit is set in the valid mask. Rows
``i >= 2 * layers`` carry zero energies. The energies of an erased tile are
formed like any other, and the statistics unit ignores them.

Record fields
~~~~~~~~~~~~~

``lane_st_valid`` is high for one cycle per tile, ``SLV_ST_REC_LAT`` cycles
after the tile's ``lane_start``, and ``lane_st_rec`` holds the record in that
cycle. ``SLV_ST_REC_LAT`` is ``SLV_QR_LAT + SLV_KB_LAT + 3 * SLV_VEC_PERIOD +
SLV_ST_Q_LAT``, with ``SLV_ST_Q_LAT`` = 15 cycles from the candidate window of
vector 3 to the record. With the current latencies it is 191 cycles (52 +
94 + 30 + 15). The field positions are held in ``rtl/include/slv_stats.vh``.

.. list-table:: Record, ``SLV_ST_REC_W`` = 774 bits
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - alloc
     - ``[3:0]``
     - allocation index from the descriptor
   * - slot
     - ``[11:4]``
     - slot number from the descriptor
   * - perm
     - ``[35:12]``
     - original real column of sorted real position ``j`` at ``[3j+2:3j]`` of
       the field (``SLV_PERM_W`` = 24)
   * - vmask
     - ``[39:36]``
     - valid mask from the descriptor
   * - erase
     - ``[40]``
     - erased tile
   * - nrec
     - ``[62:41]``
     - noise reciprocal from the descriptor, the one the tile was detected with
   * - rdiag
     - ``[190:63]``
     - ``r_ii`` at ``63 + 16i``, 16 bits signed (never negative)
   * - res
     - ``[446:191]``
     - residual energy of row ``i`` at ``191 + 32i``, 32 bits unsigned
   * - sig
     - ``[766:447]``
     - signal energy of row ``i`` at ``447 + 40i``, 40 bits unsigned
   * - irc
     - ``[767]``
     - IRC tile, from the descriptor
   * - wexp
     - ``[773:768]``
     - the tile's whitening exponent ``e``, 6 bits signed, 0 for a plain tile

Sorted real position ``j`` is tree level ``j + 1`` and row ``j`` of R. Original
real column ``2l`` is the in-phase and ``2l + 1`` the quadrature column of layer
``l``. Positions ``j >= 2 * layers`` hold their own index, and the active
positions hold the active columns in any order. The checker asserts that the
field of every record is a permutation of 0 to 7.

Accumulation
------------

Entries
~~~~~~~

Each of the two sets holds one entry per allocation (16) and original layer
(4). The set of a record is bit 0 of its slot number. For original layer ``l``
(0 to 3), let ``j`` and ``k`` be the sorted real positions whose perm entries
are ``2l`` and ``2l + 1``, wherever they sit. A record that is accumulated and
not erased adds, for every layer ``l``, to the entry of its allocation and
layer ``l``:

.. list-table::
   :header-rows: 1

   * - Accumulator
     - Added per record
     - Width
     - Largest value in one slot
   * - ``R2``
     - ``w(r_(j,j)^2) + w(r_(k,k)^2)``
     - 45
     - 2 x 32767^2 x 11466 < 2^44.49
   * - ``RES``
     - ``res_j + res_k``
     - 47
     - 8 x 32767^2 x 11466 < 2^46.49
   * - ``SIG``
     - ``sig_j + sig_k``
     - 55
     - 8 x 32767^2 x 225 x 11466 < 2^54.30

Layers at or above the allocation's layer count take the idle positions, whose
energies are 0 and whose R2 sums are never published.

For a plain record ``w(v) = v``, so plain allocations accumulate exactly the
squares. An IRC record's noise has variance 2^(2e), so its squares are weighted
by its own 2^(-2e) before they are summed, with an offset of 2^-12 that keeps
the shift from being negative: ``w(v) = floor((v + 2^(s-1)) / 2^s)`` with
``s = 2e + 12``, and ``w(v) = v`` for ``s = 0``. For ``-2e`` in [-2, 12], ``s``
lies in [0, 14]. A value of ``s`` outside [0, 15] is clamped to that range.
The rounding adds bit ``s - 1`` of ``v`` to ``v >> s`` in the same sum, so
the accumulator pipeline keeps its stages. ``w(v) <= v``, so the widths above
still hold. The energy sums of the EVM are not weighted.

Per allocation, each set also holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - tiles
     - 16
     - accumulated records that are not erased
   * - erased
     - 16
     - accumulated records that are erased, which add to no sum
   * - nrec
     - 22
     - nrec of the last accumulated record that is not erased, of the highest
       lane when several arrive in one cycle, or 2^12 (``0x0C8000``) when that
       record is an IRC record

The largest allocation (273 PRB, 14 symbols) has 819 x 14 = 11,466 tiles in a
slot, and every tile gives exactly one record, so no accumulator and no count
can wrap within a slot. Each entry receives exactly one update per record.

Set states
~~~~~~~~~~

Cycle ``C`` is a cycle in which ``tm_commit`` is high. In that cycle
``tm_act_slot`` and ``host_act_table`` still describe the ending slot ``S``,
and the unit captures the slot number and the rnti, layers and valid bit of
all 16 entries. A set is in one of three states:

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - A record of the set's parity arriving in the cycle is
   * - open
     - after reset, and from ``t_pub + 1`` of the set's last page
     - accumulated, unless its slot is the set's ignored slot
   * - drain
     - ``C + 1`` to ``C + 256``
     - accumulated when its slot is ``S``, and dropped otherwise
   * - closed
     - ``C + 257`` to ``t_pub``
     - dropped

A record arrives in the cycle in which its ``lane_st_valid`` is high. The
drain of 256 cycles covers the last tile of the slot, which is issued before
the commit and whose record arrives ``SLV_LANE_IN_LAT + SLV_ST_REC_LAT`` (194)
cycles after its issue. A dropped record is counted as described under Dropped
records.

Commits
~~~~~~~

A commit forms a page when at least one entry of the ending table is valid
and the set of ``S`` is open in cycle ``C``. The set then enters drain. A
commit whose ending table has no valid entry changes nothing. A commit with a
valid entry whose set is not open forms no page, and that set ignores records
of slot ``S`` from then on, until its next commit that forms a page.

Formation
~~~~~~~~~

Pages are formed one at a time, in the order of their commits. The formation
of a page starts in cycle ``FS = max(C + 288, t_prev + 1)``, where ``t_prev``
is the placement cycle of the page formed before it (the term is absent when
none is outstanding). It takes 2,048 cycles, and the page is placed in cycle
``t_pub = FS + 2048``. Without an outstanding page, ``t_pub = C + 2336``. At
the end of ``t_pub`` the set's sums and counts are cleared and the set is open
again.

When two commits that form pages come closer together than 2,336 cycles, the
second page is therefore formed after the first and placed 2,049 cycles after
it at the earliest. Because only two sets exist and a commit forms a page only
for an open set, at most two pages are ever outstanding.

Dropped records
~~~~~~~~~~~~~~~

A record that arrives while its set is closed, while its set drains another
slot, or while its set is open and the record's slot is the ignored slot is
dropped. It adds to no sum and no count. Every dropped record, erased or not,
is counted on ``st_ev_drop``, which gives the number of records dropped in the
cycle before (0 to 3). ``st_ev_drop_log`` is high in the same cycle when the
lowest lane among the dropped records of the cycle before carries a slot other
than the last one reported on ``st_ev_drop_log`` since reset, or when none has
been reported yet. ``st_ev_drop_alloc`` and ``st_ev_drop_slot`` then hold that
record's allocation and slot. The host counts the drops in counter
STATS_DROPPED and logs the reports as STATS_DROPPED records, as the interface
document describes in section Dropped quality records.

Arithmetic
----------

Value format
~~~~~~~~~~~~

SINR and EVM are published in the format of the noise reciprocal: mantissa
``m`` in ``[15:0]``, exponent ``x`` in ``[21:16]`` (two's complement), value
``m / 2^15 x 2^x``. A nonzero value has ``32768 <= m <= 65535`` and
``-32 <= x <= 31``. Zero is all bits 0. A result whose exponent is above 31
saturates to ``m = 65535, x = 31`` (``0x1FFFFF``), and a result whose
exponent is below -32 is 0. Every mantissa is truncated toward zero.

Normalized quotient
~~~~~~~~~~~~~~~~~~~

For integers ``N > 0`` and ``D > 0``, ``q(N, D)`` is the pair ``(m, x)`` with
``x = floor(log2(N / D))`` and ``m = floor(N x 2^(15 - x) / D)``, so that
``32768 <= m <= 65535``. The quotient is exact: it is formed by restoring
division of ``N`` and ``D``, both normalized to 56 bits, with 17 quotient
bits. The exponent ``x`` is not limited at this step.

SINR
~~~~

R is the triangular factor of the unscaled channel and the NR constellations
have unit mean energy, so the post-detection SINR of a layer needs no
constellation factor. It is the mean of ``r^2`` over the layer's two real
levels and the allocation's tiles, times the noise reciprocal:

``SINR = R2 / (2 x tiles) / 2^14 x M / 2^15 x 2^E``

where ``M`` and ``E`` are the mantissa and exponent of the set's nrec. For an
IRC allocation the nrec is 2^12, which undoes the offset of the weighted
squares, so the SINR is the mean of ``r^2 2^(-2e)``, each tile with its own
``e``, which is the post-IRC SINR. It is formed in three steps:

1. ``(mq, xq) = q(R2, tiles)``.
2. ``P = mq x M`` (32 bits). With ``n`` the position of the leading one of
   ``P``, the mantissa is ``floor(P x 2^15 / 2^n)`` and the exponent
   ``x = xq + E + n - 45``.
3. The exponent is checked against -32 and 31 as described under Value
   format.

The SINR is 0 when ``R2`` or ``P`` is 0.

EVM
~~~

The EVM is the power ratio of the residual to the signal energy at the
layer's two levels, not its square root:
``(m, x) = q(RES, SIG)``, then checked against -32 and 31. It is 0 when
``RES`` is 0, and it saturates when ``SIG`` is 0 and ``RES`` is not.

Page contents
~~~~~~~~~~~~~

Allocation ``a`` of a page takes its rnti, layers and valid bit from the
table captured at the commit, and its sums and counts from the set of ``S``.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - valid entry: rnti, layers and valid as in the register map. Invalid
       entry: 0.
   * - 1
     - valid entry: ``tiles`` in ``[15:0]``, ``erased`` in ``[31:16]``.
       Invalid entry: 0.
   * - ``2 + l``
     - SINR of layer ``l``, when the entry is valid, ``l`` is below its
       layers and tiles is not 0, and 0 otherwise
   * - ``6 + l``
     - EVM of layer ``l``, under the same condition
   * - 10 to 15
     - 0

Bits ``[31:22]`` of words 2 to 9 are 0.

Publication
-----------

The page formed in cycle ``t_pub`` is placed at the end of that cycle. A
release (``host_st_ack``) in the same cycle takes effect first.

.. list-table::
   :header-rows: 1

   * - State after any release
     - The new page
     - Pulse in ``t_pub``
   * - ``st_ready`` low
     - becomes the front page, ``st_ready`` rises
     - ``st_ev_publish``
   * - ``st_ready`` high, ``st_waiting`` low
     - waits, ``st_waiting`` rises
     - none
   * - ``st_ready`` and ``st_waiting`` high
     - replaces the waiting page
     - ``st_ev_overrun``

A release while a page waits makes the waiting page the front page in the
release cycle and pulses ``st_ev_publish``. A release without a waiting page
lowers ``st_ready``, and the front page keeps its contents. A release while
``st_ready`` is low has no effect. Each formed page takes the next
publication number, starting at 1 after reset and wrapping at 65,536, so a
replaced page leaves a gap in the numbers. ``st_seq`` and ``st_front_slot``
are those of the front page.

``st_rd_data`` is the word ``host_st_rd_word`` (``16a + w``) of the front
page, combinationally, so a read in the cycle in which the front page changes
returns the old word. Before the first page after reset it is 0.

Reset
-----

Reset opens both sets, clears every tiles and erased count, every ignored
slot and every outstanding page, lowers ``st_ready`` and ``st_waiting``, sets
``st_seq`` and ``st_front_slot`` to 0 and makes ``st_rd_data`` read 0. The
accumulators sit in register-file macros, whose contents are not reset.
Instead, each of the 128 entries has a valid flop, cleared by reset and for a
whole set at the end of ``t_pub``. A read of an entry whose flop is clear
gives 0, and the first update of the entry writes the record's values. Records
of tiles that were in the lanes during the reset are lost with the lanes'
state, so no partial sum survives a reset.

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
   * - ``lane_st_valid``
     - 3
     - in
     - one record of lane ``l`` in this cycle
   * - ``lane_st_rec``
     - 3 x 767
     - in
     - record of lane ``l`` at bit ``767 l``
   * - ``tm_commit``
     - 1
     - in
     - commit, the ending slot's table still on ``tm_act_slot`` and
       ``host_act_table``
   * - ``tm_act_slot``
     - 8
     - in
     - slot number of the active table
   * - ``host_act_table``
     - ``SLV_ATABLE_W``
     - in
     - active table, valid, rnti and layers of each entry are used
   * - ``host_st_rd_word``
     - 8
     - in
     - page word ``16a + w``, valid in the APB access cycle
   * - ``host_st_ack``
     - 1
     - in
     - release of the front page, one cycle
   * - ``st_rd_data``
     - 32
     - out
     - front-page word, combinational
   * - ``st_ready``, ``st_waiting``
     - 1
     - out
     - STATS_STATUS bits 0 and 1
   * - ``st_front_slot``, ``st_seq``
     - 8, 16
     - out
     - slot and publication number of the front page
   * - ``st_ev_publish``
     - 1
     - out
     - a page becomes the front page in this cycle
   * - ``st_ev_overrun``
     - 1
     - out
     - a waiting page is replaced in this cycle
   * - ``st_ev_drop``
     - 2
     - out
     - number of records dropped in the cycle before
   * - ``st_ev_drop_log``
     - 1
     - out
     - a dropped record of a new slot in the cycle before, to be logged
   * - ``st_ev_drop_alloc``, ``st_ev_drop_slot``
     - 4, 8
     - out
     - allocation and slot of that record

The unit never refuses a record. Records of one lane must be at least 16
cycles apart, and the records of all lanes together must not exceed one per
4 cycles on average. The lanes deliver at most three records in 40 cycles, one
per lane. ``rdiag`` must not be -32768, which the QR engine never delivers.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``slv_stats``
     - record fields, acceptance, set states and timers, captured tables,
       tile and erased counts, noise reciprocals, formation order, dropped
       records
   * - ``slv_stats_acc``
     - inverse permutation, hold register per lane, serializer,
       read-modify-write pipeline, accumulator macros behind
       ``slv_ram_1r1w``, entry valid flops
   * - ``slv_stats_form``
     - formation sequence, SINR product and normalization, page words
   * - ``slv_stats_div``
     - normalized restoring division, 21 cycles, no divide operator
   * - ``slv_stats_page``
     - three page buffers in flops (front, waiting, forming), release and
       placement, publication numbers, read mux
   * - ``slv_lane_quality``
     - in each lane: best path, residual and signal energies, record

Accumulator pipeline
~~~~~~~~~~~~~~~~~~~~

An accepted record that is not erased is stored in its lane's hold register.
On the way in, the perm field is inverted, so the hold register keeps, for each
original real column, the sorted position that holds it. The serializer takes
the lowest occupied lane and issues one layer per cycle, layers 0 to 3 in
order, so a record takes 4 cycles and the next one follows at once. Each
update selects the two positions of its layer and reads its entry (cycle 0),
squares the two diagonal entries and sums the two energies while the macro
returns the word (cycle 1), adds (cycle 2) and writes (cycle 3).

The read of cycle 0 does not see the writes of the next three cycles. Because
every record updates its layers in the same order, two updates of one entry
are always at least four cycles apart, so the read always finds the
earlier update written and no forwarding is needed, whatever the
permutations. A formation read has priority over the serializer, which then
waits one cycle. The formation reads a set only after its drain, when no
update of it is left.

The sums are 45, 47 and 55 bits wide, packed into one 192-bit word of three
``fakeregfile_128x64`` macros, 128 entries deep (set, allocation, layer).

Formation
~~~~~~~~~

Each of the 64 entries of a set takes 32 cycles, allocation major. The entry
is read in cycle 0 of its slot, both quotients start in cycle 1 and end in
cycle 22, the SINR product (two 16 x 8 partial products and their sum),
normalization and exponent follow in cycles 23 to 26, and the words are
written into the forming buffer in cycles 27 to 30. Two
dividers run side by side. Each normalizes its operands to 56 bits by leading-one
detection and a shift, forms the first trial difference in the next cycle,
and then forms one quotient bit per cycle.

A divider holds the remainder and its difference to the divisor in
registers. Each cycle it computes the next difference for both outcomes of
the current bit, and the sign of the registered difference selects one of
them. The borrow of a subtraction therefore never drives a select in the
same cycle, and a step holds one 58-bit subtraction and a two-way select.

Lane quality unit
~~~~~~~~~~~~~~~~~

``slv_lane_quality`` holds the upper triangle of R, the four Z vectors and the
permutation of up to four tiles, written at ``qr_out_valid`` and released after
the residuals of vector 3. A tile's entry is needed for ``SLV_KB_LAT + 40``
cycles after its QR output, less than the 160 cycles after which four more
tiles can arrive. The descriptor fields of the record come from the lane's
context queue in ``slv_lane_ctx``, through a read pointer that the quality unit
advances when it sends the record.

.. list-table::
   :header-rows: 1

   * - Cycle after window start
     - Work
   * - 0 to 9
     - running minimum of the full paths, two per cycle
   * - 10
     - the 36 products ``r_ij a_j`` (16 x 5 bits)
   * - 11
     - row sums in two halves, signal squares (19 x 19 bits)
   * - 12
     - residual and clamp
   * - 13
     - residual squares (16 x 16 bits), idle rows and padded vectors set to 0
   * - 14
     - sums over the tile's vectors
   * - 15
     - ``lane_st_valid`` after vector 3

Checker
-------

``rtl/checkers/slv_stats_chk.sv`` binds ``slv_stats_chk`` to ``slv_stats``
and ``slv_stats_acc_chk`` to ``slv_stats_acc``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_hold_free``
     - a record is accepted in any cycle, its lane's hold register is free or
       emptied in that cycle
   * - ``a_push_valid``
     - only valid records are stored
   * - ``a_form_start``
     - a formation starts on a closed set, 288 cycles after its commit, with
       the engine idle
   * - ``a_no_write_forming``
     - no accumulator write reaches a set once its formation may start
   * - ``a_form_set_busy``, ``a_done_in_busy``
     - the set under formation is closed, and a page is placed only at the
       end of a formation
   * - ``a_count_no_wrap``
     - no tiles or erased count passes 2^16
   * - ``a_page_stable``, ``a_seq_stable``
     - the front page and its number change only in a cycle with
       ``st_ev_publish``
   * - ``a_ready_rise``, ``a_publish_ready``, ``a_release_ready``
     - ``st_ready`` rises only with a publication, and a release without a
       waiting or new page lowers it
   * - ``a_waiting_ready``, ``a_overrun_waiting``
     - a page waits only behind a front page, and an overrun only replaces a
       waiting page
   * - ``a_drop_closed``
     - a record that arrives while its set is closed is dropped
   * - ``a_every_record``
     - every record of a cycle is either counted in a tiles or erased count or
       reported on ``st_ev_drop`` one cycle later
   * - ``a_drop_log_new_slot``, ``a_drop_log_repeat``
     - the lowest lane's dropped record is reported to the log, with its
       allocation and slot, exactly when its slot differs from the last one
       reported
   * - ``a_perm_valid``
     - the perm field of every record is a permutation of 0 to 7
   * - ``a_forward``
     - every accumulator write equals the previous value of the entry, kept in
       a shadow copy in the checker, plus the update
   * - ``a_no_wrap``
     - no accumulator sum carries out of its width
   * - ``a_no_clear_write``
     - no write reaches a set in the cycle in which it is cleared

Verification
------------

The unit test is ``dv/tests/unit/stats/test_stats.py``, run with
``cd dv && python3 -m pytest -q tests/unit/stats``. Its model
(``dv/tests/unit/stats/stats_unit_model.py``) is written from this chapter: it
takes the same inputs cycle by cycle and predicts every output in every
cycle. The testbench compares ``st_ready``, ``st_waiting``, ``st_seq``,
``st_front_slot``, the event pulses, ``st_ev_drop``, ``st_ev_drop_log`` with
its fields, and ``st_rd_data`` in every cycle, with ``host_st_rd_word``
stepping through all 256 page words. Both checkers are compiled in.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``stats_forwarding_layers_erased``
     - one allocation from all three lanes in one cycle and in consecutive
       cycles at full scale, with several permutations and fully reversed
       ones; two and three layers;
       erased tiles; an allocation without tiles; an invalid entry with
       records; records of the drain, of the other set and of another slot of
       the same parity
     - pass
   * - ``stats_two_slots_overrun``
     - two slots with different noise reciprocals, commits 1,000 cycles apart
       (second page placed 2,049 cycles after the first), an unread front
       page with a waiting page replaced, a commit ignored while its set is
       busy and that slot's later records dropped, a commit of an empty
       table, releases
     - pass
   * - ``stats_release_at_formation``
     - a release in the placement cycle with a front page and with a waiting
       page
     - pass
   * - ``stats_reset_partial``
     - a reset with partial sums in both sets and a set in drain, reads in the
       first cycle after reset, then a slot with clean sums and publication
       number 1
     - pass
   * - ``stats_dropped_records``
     - drops from several lanes in one cycle, a slot reported to the log once,
       erased drops, the ignored slot, reset
     - pass
   * - ``stats_real_permutations``
     - real-column permutations that split a layer's in-phase and quadrature
       columns over any two levels, back to back at full scale
     - pass

The record of the lane is tested by ``dv/tests/unit/lane/test_lane_quality.py``
(``cd dv && python3 -m pytest -q tests/unit/lane``). It builds the whole
lane, computes each record from the bit-exact QR and K-best models and the
rules of Per-tile record, and compares every field and the record's cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``quality_random_tiles``
     - 48 Rayleigh tiles over every layer count and modulation at 0 to 30 dB,
       valid masks ``1111``, ``1010``, ``0101``, ``0001`` and ``0000``, erased
       tiles, 24 tiles at one per 40 cycles and then random gaps. At least one
       vector must have a best path other than slot 0.
     - pass
   * - ``quality_corner_channels``
     - a zero column, a repeated column, reversed column norms and a strong
       channel, every modulation, four layers, back to back
     - pass

The page has not yet been checked at the top level against the lane model.

Synthesis
---------

.. list-table:: ``make synth SYNTH_TOP=slv_stats``, ASAP7 RVT slow corner, 2,713 ps
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 55,536
   * - registers
     - 17,320
   * - area, three ``fakeregfile_128x64`` macros included
     - 9,343 um2
   * - setup slack, layout estimate
     - +6 ps
   * - setup slack inside the unit, layout estimate
     - +27 ps, from the energy pair of cycle 1 to its sum
   * - worst setup slack, ideal clock and fan-out wires, before buffering
     - -50 ps, at the three-input ``R2`` sum of cycle 2
   * - latest path by the layout estimate
     - ``host_st_rd_word`` to ``st_rd_data``, the combinational page read

About 11,000 of the registers are the three page buffers, which must be flops
because the page word is read in the APB access cycle.

.. list-table:: ``make synth SYNTH_TOP=slv_lane``, ASAP7 RVT slow corner, 2,713 ps, quality unit included
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 620,028
   * - registers
     - 121,595
   * - area
     - 84,619 um2
   * - setup slack, layout estimate
     - +52 ps
   * - worst setup slack, ideal clock and fan-out wires, before buffering
     - -474 ps, in the QR rotation step (``u_qr.qr_im_q``)
   * - latest path by the layout estimate
     - ``u_qr.qr_ctrl_q`` to ``u_qr.qr_re_q``

No path of ``slv_lane_quality`` is among the ten worst paths of the lane's
ideal-clock report. Its only paths in the layout estimate are the record
outputs, with more than 1 ns to spare. The lane's
K-best search was changed in the same tree at the time of this run, so the
difference from earlier lane figures is not the quality unit's alone.

Known limitations
-----------------

- The page read is combinational from ``host_st_rd_word`` to ``st_rd_data``,
  so the host's read path runs through a 256-word mux of three buffers. It
  meets the clock by the layout estimate with the port budgets of the
  constraints, with no margin. In the layout of ``slv_stats`` at commit
  ``522c42b`` it has 137 ps to spare at WC (``make pnr``).
- A slot that is dropped again 256 slot numbers later, with no other slot
  dropped in between, is not reported to the log a second time. Its drops are
  still counted.
- The page has not been checked in the full design.

Status: formats complete
