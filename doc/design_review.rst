Design review
=============

The microarchitecture was reviewed before design work by reviewers who had not
written it and who worked concrete cases through it. A second reading of the
plan and the requirements added the cases R1 to R5. Each row gives the failing
case on the plan as first written, its severity, the fix now in the design and
the test or run that covers it. Tests are named by file and function under
``dv/tests``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case on the first plan
     - Severity
     - Fix
     - Covered by
   * - 1
     - The commit lands a few cycles after the slot strobe while symbol 0
       starts on the next cycle, so the first tiles are matched against the
       old slot's table and channel bank. A source that runs ahead of the
       strobes does the same.
     - High
     - A symbol's first beat waits at the port until its strobe has been
       seen and, for a symbol of the next slot, until the commit.
     - ``top/test_top_slots.py`` symbol0_at_slot_start (symbol 0 in the cycle after the strobe with a table change, a deferred commit and a source ahead of the strobes)
   * - 2
     - Tables swap roles at commit, so a shorter table written for the next
       slot brings back entries of two slots ago.
     - High
     - The strobe copies the shadow into the pending table. The entry count is
       explicit and the shadow keeps its contents.
     - ``top/test_top_functional.py`` allocation_tables_and_commit (count shrinking from 5 to 3), ``unit/host/test_host.py`` host_capture_commit_tables
   * - 3
     - Symbol 13 ends late under a stalled sink. New descriptors are written
       into the armed shadow and the channel stream overwrites the next slot's
       estimates before the commit.
     - High
     - The pending table is captured at the strobe. Channel packets for the
       slot after the write bank wait with TREADY low, and every slot decision
       uses the committed slot.
     - ``top/test_top_slots.py`` sink_stall_across_slot_boundary
   * - 4
     - An LLR beat waiting in the output FIFO must keep TKEEP, TLAST and
       TUSER, but the FIFO macros hold TDATA only.
     - Medium
     - A 16-entry side queue in flops holds each tile's TUSER, beat count and
       end-of-packet flag and is part of the credit.
     - ``top/test_accept_stall.py`` long_sink_stalls_mixed_tiles, the unbounded credit proof of ``make formal``
   * - 5
     - A sorter that starts after the tenth first child adds five cycles per
       level, which takes the latency past the credit window and the full band
       past 11,200 cycles.
     - High
     - Streaming insertion sorter taking two entries per cycle, next-level
       residuals computed ahead of each pop, root children delivered two per
       cycle.
     - ``unit/kbest/test_kbest.py`` level_latency (13 cycles per level, 94 in all), ``top/test_accept_fullband.py`` (11,091 cycles)
   * - 6
     - Two dependent micro-rotations of a 3-D or 4-D step with fully resolved
       signs do not fit the 2.713 ns clock at the slow corner.
     - High
     - The real-valued engine keeps every follower in carry-save form
       without an add and takes the directions from leader units that hold
       the leader columns exactly (Sorted QR engine chapter, section
       Circuit).
     - ``make synth SYNTH_TOP=slv_qr`` (+56 ps by the layout estimate),
       ``unit/qr/test_qr.py`` random_tiles against the model and
       ``numpy.linalg.qr``
   * - 7
     - A missing TLAST at the end of symbol 13 makes the ingest drop the whole
       next symbol while it waits for TLAST.
     - Medium
     - Symbols end by the ingest's own count. An early TLAST or a new index
       ends a symbol early and its remaining tiles are erased.
     - ``top/test_top_functional.py`` missing_tlast_on_symbol_13 and framing_errors
   * - 8
     - The port guards follow ``rst_n`` rather than the synchronized reset, so
       a transfer completes into logic that is still in reset.
     - Medium
     - Every TREADY and PREADY stays low until one cycle after the internal
       reset releases.
     - ``top/test_top_reset.py`` reset_release_window, ``top/test_top_registers.py`` registers_access_on_ready_edge
   * - 9
     - Statistics records carry no permutation or allocation index, and the
       next slot's records arrive while the previous slot's ratios are formed.
     - Medium
     - Every tile record carries the allocation index, the slot number and
       the permutation, and the statistics unit accumulates into two sets
       selected by the slot's parity.
     - ``top/test_top_stats.py`` stats_reversed_columns and stats_two_slots_noise, ``unit/stats/test_stats.py``
   * - R1
     - Symbol 13 of slot N starts one cycle after slot strobe N+1. The commit
       happens at once and symbol 13 is detected as symbol 0 of slot N+1, and
       every later symbol slips by one.
     - High
     - The TUSER index of a symbol's first beat decides its slot. The commit
       waits for the active slot's symbol 13 or a first beat of the next slot.
     - ``top/test_top_slots.py`` symbol13_one_cycle_after_slot_strobe
   * - R2
     - A reset cuts a channel packet. Its remainder is stored from the
       packet's first tile and marked valid with halves of two matrices.
     - High
     - A start-of-packet flag in the channel TUSER. After reset the store drops
       beats until one carries it.
     - ``top/test_top_reset.py`` reset_drops_packet_remainder, ``unit/chan_store/test_chan_store.py``
   * - R3
     - Partial distances of discarded paths are compared with full distances,
       which can invert LLR signs.
     - High
     - Relevant discarded paths are completed to full length through their
       first child at every remaining level inside the search latency.
     - ``unit/kbest/test_kbest.py`` review_case_completion (4.0 before completion, 8.34 after)
   * - R4
     - After a skipped slot the new table is committed with the skipped slot's
       channel estimates, and its own packets are dropped as late.
     - High
     - A strobe that replaces the pending table retags the write bank to the
       newer slot and clears its valid bits.
     - ``top/test_top_slots.py`` skipped_slot_uses_own_estimates
   * - R5
     - The next slot's packets overwrite the noise reciprocal that the old
       slot's last tiles need, and the deadline is missing from the tile
       descriptor.
     - Medium
     - Each tile carries its noise reciprocal and deadline in its descriptor,
       taken at issue, and the tile's statistics record carries the same
       reciprocal.
     - ``top/test_top_slots.py`` noise_reciprocal_per_slot, ``top/test_top_stats.py`` stats_two_slots_noise

Ordering plan
-------------

The ordering plan of the Sorted QR engine chapter (a real-valued sorted QR by
pivoted Cholesky in place of the CORDIC array, chosen by the detection order
study) was reviewed by a reviewer who had no part in it and was given only the
requirements and the plan. The plan is not built, because it replaces the
CORDIC Givens and Householder QR that the requirements name (case Q4). Its
fixes are written into the plan, and no test covers them while it is unbuilt.
The real-valued engine that was built later keeps the CORDIC rotations and is
reviewed in section Real-valued sorted QR plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case on the plan
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A weak layer nearly collinear with a strong one is pivoted first. Its
       Gram diagonal keeps about 4 significant bits in the 20-bit word, so a
       stronger column with a true R diagonal of 2.6 is declared dead and the
       order changes. R transposed times R is off by 6.2% and z by up to
       1,500 LSB.
     - High
     - Gram words of about 28 bits with 26 fractional bits, and a dead-pivot
       threshold relative to the column's own norm.
     - not covered, the plan is not built
   * - Q2
     - A diagonal channel with one layer 47 dB below the others loses that
       layer to the fixed 4 LSB dead-pivot threshold, and all its LLRs are 0.
     - Medium
     - As Q1, with a stated column dynamic range of 60 dB.
     - not covered, the plan is not built
   * - Q3
     - With fewer than four layers, a zero column or a zero channel, the norm
       of z is 0.27 to 0.99 of the norm of the scaled y, so the invariant on
       the norm of Z no longer holds.
     - High
     - Carry the norm of y through the update and output the residual, so the
       invariant becomes the norm of z plus the residual.
     - not covered, the plan is not built
   * - Q4
     - The requirements name a CORDIC Givens and Householder QR. The plan
       replaces it.
     - High
     - Not built. The CORDIC QR stayed, and its order was changed instead to
       the V-BLAST order from the Gram minors (section Detection order
       below). The real-valued engine has since replaced that order by real
       SQRD with Householder CORDIC steps.
     - ``top/test_accept_soft.py`` soft_accuracy_16qam, soft_accuracy_64qam
       and soft_accuracy_256qam, which pass with the real-valued engine
       (at most 1.14 at 256-QAM)
   * - Q5
     - On singular tiles the plan's R is correct but differs from
       ``numpy.linalg.qr`` on the dead columns, so a comparison with numpy
       would fail a correct design.
     - Medium
     - Compare with numpy on the live columns only, check dead rows and
       columns for zero and R transposed times R against the permuted Gram
       matrix on every tile.
     - not covered, the plan is not built
   * - Q6
     - The three-level compare tree over seven signed 20-bit values takes
       about 3.0 to 3.4 ns against 2.713 ns.
     - Medium
     - Compare all 21 pairs in parallel and form the one-hot pivot with a
       six-input AND.
     - not covered, the plan is not built
   * - Q7
     - On the ten-times sample the chosen option gives 1.35 at 64-QAM 22 dB,
       so it misses 1.25 on a larger sample even where the acceptance seeds
       pass.
     - Medium
     - Report 1.35 as the measured figure and keep the point in the known
       issues whatever the acceptance seeds give.
     - detection order study, ten-times sample (``make order-study``)
   * - Q8
     - The first pivot is defined on raw norms in the schedule and on rounded
       Gram values in the rule, and the two disagree on near ties.
     - Low
     - One rule, on the rounded Gram values with ties to the lower index.
     - not covered, the plan is not built
   * - Q9
     - Two equal full-scale columns give a Gram sum of 2^33, one past a 34-bit
       signed word. The scaled y leaves only 3 fractional bits in a 16-bit
       word, and the block exponent must be signed. The area estimate leaves
       out the wide adders, shifters and sum trees (about 470,000 cells per
       lane rather than 370,000).
     - Low
     - 35-bit signed sums, the matched filter formed before the scale, a
       signed 5-bit exponent, area from synthesis.
     - not covered, the plan is not built

Checked and found sound: the fraction-free algebra and the R and z formulas,
the latency of 196 cycles for every case, back-to-back tiles through the
update array and the side pipeline, inactive layers, the all-zero channel and
minimum amplitude against numpy, and the soft unit's bit mapping per real
column.

Detection order
---------------

The change of the complex QR engine's order from the column norms to the
V-BLAST order from the Gram minors was reviewed by a reviewer who had no part
in it and was given only the requirements and the chapter's section on that
order. The reviewer wrote a separate model of the five integer steps and
compared it with the exact order on the same codes. The section carried the
fixes below. The complex engine has since been replaced by the real-valued
engine, whose front end keeps the fixes of D1, D2 and D4 in its own form, so
the rows name the tests of that engine where the complex engine's tests were
removed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case on the plan
     - Severity
     - Fix
     - Covered by
   * - D1
     - The block shift only shifted right, so channels whose squared column
       norms stay below 2^16 kept few bits in the minors. Diagonal codes 40,
       30, 20 and 10 gave [3, 2, 0, 1] instead of the full reversal, and 348
       of 1,000 Rayleigh tiles 20 dB below unit gain were ordered wrongly.
     - Medium
     - The shift also goes left, down to -16, so every nonzero channel keeps
       16 bits in its largest diagonal.
     - ``unit/qr_front/test_qr_front.py`` random_tiles (channels from a few
       LSB to full scale against the model), ``unit/qr/test_qr.py``
       random_tiles (every pivot within 2^-10 of the smallest float residual
       norm)
   * - D2
     - A zero or repeated column makes the minors 0/0, so the tie rule picks
       the root by index even in exact arithmetic, and the plan claimed that
       one of two equal columns is never at the root.
     - Medium
     - The claims are withdrawn. The order among such columns follows the
       rounding and the tie rule, every order gives a correct R and z, and
       the permutation is checked against the model. A zero column still
       ends at position 0, because every minor that holds it is exactly 0.
     - ``unit/qr/test_qr.py`` defined_results (zero column, repeated column,
       three equal columns, zero channel)
   * - D3
     - The narrowing by 2^16 in step 4 rounds each triple differently, so
       near ties flip. In 1,141 of 50,000 orthogonal tiles the order is not
       the sorted order of D.
     - Medium
     - Kept, because the flips fall on layers whose minors lie within a few
       parts in 2^16 and the order study measures the integer order within
       one error of the floating-point one on 181,440 vectors. The claim for
       orthogonal columns is limited to clearly different norms.
     - detection order study, option c1q on both samples
       (``python3 dv/model/ordering_study.py``)
   * - D4
     - The widths of g, Mn, Pn, Tr, Ti and C and the signedness of the
       compares were not stated, and C goes negative (-196,603 seen).
     - Low
     - Widths stated in the section, every compare signed, the mapping of
       illegal layer counts stated.
     - ``unit/qr_front/test_qr_front.py`` full_scale_codes,
       ``unit/qr/test_qr.py`` mode_changes (layer counts 0 and 5 to 7)
   * - D5
     - The specification's latency table still gave 44 and 192, so a model
       built from it would predict every beat 5 cycles early.
     - Medium
     - The latency table gives 49 and 197. With the real-valued engine it
       gives 52 and 200.
     - ``top/test_accept_latency.py`` exact_latency_random_tiles, every tile
       against the model at ``TILE_LATENCY``, 200 cycles on all 11,868 tiles
   * - D6
     - The plan gave no area. The steps need about 182 multipliers per lane
       against about 32 for the norm ranking.
     - Low
     - Area taken from synthesis of the QR engine and stated in the QR
       engine chapter.
     - ``make synth SYNTH_TOP=slv_qr``

Checked and found sound: the widths of steps 1 to 3, the algebra of the 3x3
minor, the zero channel, one to three layers with inactive layers in place,
exact ties, the full reversal with orthogonal columns, the cadence, and the
latency of 197 cycles against the limit of 200 and the 208-cycle credit.

Real-valued sorted QR plan
--------------------------

The real-valued engine of the Sorted QR engine chapter (real SQRD order over
the eight real columns from a front end that runs ahead of the arrays, 4-D,
3-D and 2-D Householder CORDIC steps, eight steps of six cycles,
``SLV_QR_LAT`` 52) was reviewed twice as a plan. The review of the first plan
found the cases P1 to P11, and the review of the plan as built found the
cases S1 to S8. Each reviewer had no part in the plan, was given only the
requirements and the plan, reran its study script and wrote separate checks.
The fixes are in the chapter and the RTL. P4 and S2 remain open as a miss of
the area budget.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case on the plan
     - Severity
     - Fix
     - Covered by
   * - P1
     - The resolve cycle of a step (correction micro-step, compensation by
       the 16-bit constant, carry-propagate add from the carry-save
       followers) takes about 3,600 ps against 2,713 ps. A seventh cycle per
       step gives ``SLV_QR_LAT`` 60 and a tile latency of 208, over 200, and
       one merged pair fewer fails accuracy (ZF-SIC symbol error ratio 1.127
       at 64-QAM and 1.146 at 256-QAM against 1.05).
     - High
     - The followers resolve in carry-save form with no add, and the
       conversion unit forms the next step's leader column exactly from
       their pairs.
     - ``unit/qr_cols/test_qr_cols.py`` cols_follow_whole_tile and
       ``unit/qr_cols/test_qr_conv.py`` conv_random_states against the
       model, ``make synth SYNTH_TOP=slv_qr`` (+56 ps by the layout
       estimate)
   * - P2
     - Cycle 51 holds the resolve of step 8, the sign of row 7, rounding,
       saturation and the column permutation into the output registers,
       about 2,960 ps even from exact values, and 52 is the largest latency
       allowed.
     - High
     - The front end reads the ports in the cycle of ``qr_in_valid`` and
       starts one cycle earlier, so cycle 51 holds only the output stage.
     - ``unit/qr/test_qr.py`` random_tiles and input_sampling (latency 52,
       inputs changed in the cycle after the start),
       ``make synth SYNTH_TOP=slv_qr``
   * - P3
     - The merged-pair path leaves out the cycle-dependent shift select, the
       source-row select and the leader-column select, which take it to
       2,750 to 2,870 ps.
     - Medium
     - The table fields of each step are registered at the step start, and
       the leader-column selects of the followers and the leader units are
       decoded and registered. The conversion units register the sorted
       position only and decode its column from the permutation in the
       resolve cycle.
     - ``make synth SYNTH_TOP=slv_qr`` (+56 ps by the layout estimate, the
       leader unit's pair cycle the latest path, and -732 ps before repair
       in the front end)
   * - P4
     - The rotation arrays alone are estimated at about 3.9 million cells
       per lane, so the whole design grows from about 2.3 to over 13.4
       million cells. The front end's 64 multipliers of 17 x 17 bits add
       about 350,000 cells per lane, and the 32 products of y and c do not
       fit the shared bank.
     - High
     - Not fixed. The engine measures 1,045,163 cells per lane against the
       budget of 650,000, a miss listed in the known issues.
     - ``make synth SYNTH_TOP=slv_qr``
   * - P5
     - Tile A starts at cycle 0 and tile B at 40. B's pivots 0 and 1 are
       registered at 43 and 48, before A's permutation is formed at 51, so A
       takes B's sorted columns 0 and 1.
     - Medium
     - The permutation is copied for the tail and the output stage at the
       hand-over at the end of cycle 38.
     - ``unit/qr/test_qr.py`` random_tiles and mode_changes, tiles exactly
       40 cycles apart with different orders and layer counts, against the
       model
   * - P6
     - R holds 255.99 while H accepts 256 per component. With every code at
       -32768, R[0][0] saturates (true value 724) and at 256-QAM the norm of
       z is 0.11 of the norm of c y.
     - Medium
     - The input contract is stated: real column norm below 256 and norm of
       c y below 1,024, with the z-norm bound inside it.
     - ``unit/qr/test_qr.py`` defined_results (every code at -32768,
       full-scale corners) and the float checks of every tile inside the
       contract
   * - P7
     - The 5% rule was met on one seed only. Over seeds 1 to 6 the 256-QAM
       ratio runs from 1.009 to 1.054.
     - Medium
     - The variant is confirmed on a pooled sample of named seeds.
     - ``cd dv && python3 -m model.qr_real_study --pooled``
   * - P8
     - Across a 57.5 dB column spread (amplitudes 15,000, 40, 30 and 20) the
       weak diagonals shift to zero and the order is not the reversal.
     - Low
     - The order is stated to follow the scaled diagonals, equal ones in
       index order (see S3).
     - ``unit/qr/test_qr.py`` defined_results (reversal and wide spread)
   * - P9
     - The rank-1 row of the plan was wrong. For every antenna at
       4096 x [1, 0.5-0.25j, -0.75, 0.3j] the order is 6 1 5 3 0 2 4 7 with
       diagonal codes 2458 12 0 1468 4 0 0 0, so the weakest column keeps its
       norm at position 0 and the diagonal is zero at level 3 and at the root
       levels.
     - Low
     - Row corrected. The K-best search must accept a zero diagonal at any
       level, the root included.
     - ``unit/qr/test_qr.py`` defined_results (rank 1),
       ``unit/kbest/test_kbest.py`` zero_diagonal
   * - P10
     - The study showed no variant with the requirements' starting point of
       eight iterations and 16-bit words.
     - Low
     - Those rows are added to the study table.
     - ``cd dv && python3 -m model.qr_real_study``
   * - P11
     - The statistics unit forms each layer's SINR from the R diagonal, but
       the plan named only the soft-output unit as a consumer of the real
       permutation.
     - Low
     - The statistics unit is named. It already takes a layer's figures from
       the two real positions that hold its columns.
     - ``unit/stats/test_stats.py`` stats_real_permutations
   * - S1
     - On the chapter's own delay figures the leader unit misses 2,713 ps by
       417 ps in cycle 1 and by 237 ps in cycles 2 to 5, the conversion unit
       by 307 ps and the follower pair cycle by 217 ps in cycle 1 and 37 ps
       in cycles 2 to 5. The fan-out of one t bit of a 4-row group, about
       1,600 gate inputs or 5 to 6 buffer stages, is not counted. No cycle
       can be added, because the tile latency is exactly 200.
     - High
     - No cycle was added. Synthesis of ``slv_qr`` meets the clock by the
       layout estimate with 56 ps to spare, on a path from the main leader
       unit's registered group routing to its registered entries. Before
       repair it misses by 732 ps on a path from ``qr_in_valid`` into the
       front end's pivot row register. Laid out whole, the engine misses
       setup at WC by 205 ps on the path from ``qr_in_valid`` into the dot
       products of the front end and by 112 ps from ``front_phase_q``, both
       through hold buffers, so the case stays open (``make pnr
       PNR_UNITS=slv_qr``).
     - ``make synth SYNTH_TOP=slv_qr``, ``make pnr PNR_UNITS=slv_qr``
   * - S2
     - The area estimate adds up to 1,686,400 cells, 2.59 times the budget
       of 650,000 per lane. The main array's followers alone take 1.43 times
       the budget, and three lanes need about 5.1 million cells for the QR.
     - High
     - Not fixed. The engine measures 1,045,163 cells, a miss by 61% listed
       in the known issues.
     - ``make synth SYNTH_TOP=slv_qr``
   * - S3
     - The full-reversal result failed inside its stated condition. DFT
       columns of amplitudes 15000, 120, 110 and 100 lie above the 2^-16
       spread, but their scaled diagonals after pivot 0 are 3, 2 and 2, so
       the order is 6 4 5 7 2 3 0 1. 168 of 2,096 random decreasing sets
       above the spread fail, and 34 or 7 still fail with order words of 18
       or 20 bits.
     - Medium
     - The condition is dropped. Weak columns whose scaled diagonals are
       equal go in index order, with this case as the example.
     - ``unit/qr/test_qr.py`` defined_results (near-equal weak layers)
   * - S4
     - Two layers with the same column of norm 32,000 codes give the order
       0 2 1 3 and the diagonal codes 32000 35 31983 60, not 0 or a few LSB
       for the repeated columns. The zeroing drops the leader column's
       unconverged residual, up to 2^-10 of the norm per step, but the twin
       column keeps it.
     - Low
     - The chapter gives the diagonal as up to about 2^-9 of the column
       norm, with an example from the model.
     - ``unit/qr/test_qr.py`` defined_results (repeated column and three
       equal columns, within 2^-7 of the column norm plus 1 LSB)
   * - S5
     - The study script gave the rank-1 diagonal as 2458 12 0 1468 4 0 0 0
       with the merged-pair arithmetic, while the chapter gave 1026 from the
       built arithmetic. The default run printed a row of the built variant
       that the chapter's single-seed table left out.
     - Low
     - The chapter gives the built arithmetic's diagonal and the built
       variant's row.
     - ``unit/qr/test_qr.py`` defined_results (rank 1, order and first
       diagonal, bit-exact against the model). The ``--cases`` run of
       ``model.qr_real_study`` still prints the merged-pair diagonal, so
       the figure 1026 is not yet covered by the study script.
   * - S6
     - The pooled figures of the built arithmetic were still to be measured.
     - Low
     - Entered in the chapter. The pooled ratios are 1.013, 1.016, 1.002
       and 1.025 for QPSK to 256-QAM.
     - ``cd dv && python3 -m model.qr_real_study --pooled``
   * - S7
     - Tile A starts at 0 and tile B at 38 or 39. A hands its rows to the
       tail array at the end of cycle 38, before B's start can stop it, and
       raises ``qr_out_valid`` at 52, while the chapter said that the earlier
       tile is dropped. No data is corrupted.
     - Low
     - The rule is stated by distance. A start 37 or fewer cycles after the
       previous one drops the earlier tile, and at 38 or 39 both complete.
     - ``unit/qr/test_qr.py`` short_spacing, starts 1, 20, 36, 37, 38 and
       39 cycles after the previous one, and ``a_latency`` of
       ``slv_qr_chk`` in every QR test
   * - S8
     - The result of a reset in mid-tile was not defined. With tile A at 0,
       tile B at 40 and a reset at cycle 45, both are lost without
       ``qr_out_valid``, and a start in the first cycle after the reset is
       taken.
     - Low
     - Defined results states both. Every tile in flight is lost, and a
       start in the first cycle after the reset is accepted.
     - ``unit/qr/test_qr.py`` reset_mid_tile, resets at cycles 20, 45 and
       51 of tile A

The first review found sound the schedule's groups (rows already zero in
every earlier sorted column, by hand and by the study script's check), the
arrival of every pivot before its first use (0 to 22 spare cycles in the
engine as built), the integer
widths of the order front end apart from the 35-bit cross sums of G now
stated, the working range at full scale, the cadence of the main and tail
arrays at 40 cycles, the zero column, one layer, the zero channel and 15,000
stressed random tiles with a valid order and a nonnegative diagonal in every
one. The second found sound the carry-save rules, emulated bit by bit against
the model on 3,000 groups without a mismatch, the guard bits, the leader
unit's outcomes against the model on every small vector, the hand-over at a
spacing of 40 cycles, the remaining defined results and the study tables
apart from S5.

Interference rejection
----------------------

The interference rejection plan (Covariance unit chapter) was reviewed by a
reviewer who had not written it, against the requirements and the whole
plan. The rows give the failing case on the plan as first written and the
test that would fail on it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case on the first plan
     - Severity
     - Fix
     - Covered by
   * - I1
     - The covariance unit sat ahead of the channel store's slot-tag
       admission. A packet for the slot after the write bank's, arriving
       during a deferred commit, wrote its W into the write bank, so the
       next slot whitened y with another slot's W while its H used its own.
       A late packet did the same before it was dropped.
     - High
     - The covariance unit sits behind the admission, sees only beats that
       will be written and writes the bank that the admission names.
     - ``top/test_top_irc.py`` irc_packet_ahead_and_late
   * - I2
     - The IRC enable was read from the descriptor, which may still change
       while the packet arrives. Turning IRC on or off after the packet gave
       raw H with whitened y, or whitened H with raw y, and no flag.
     - High
     - The packet declares IRC by its covariance beats, and each whitening
       entry holds a valid bit and the writing allocation index. A tile whose
       entry disagrees with the committed descriptor is erased, counted and
       logged.
     - ``top/test_top_irc.py`` irc_descriptor_changed_after_packet
   * - I3
     - A covariance section of the wrong length at the head of a packet
       wrote W over PRBs of a neighbouring allocation, whose tiles were then
       detected with the wrong W.
     - High
     - Each PRB's two covariance beats come directly ahead of its three
       tiles. Covariance beats name their PRB and tile beats their tile in
       the TUSER tile field, and a PRB whose beats are wrong is dropped and
       counted, so a misplaced beat never moves a later PRB.
     - ``top/test_top_irc.py`` irc_misplaced_covariance_beats,
       test_model_irc_misplaced_beats and
       test_model_irc_covariance_beat_inside_tiles
   * - I4
     - The latency table still showed the QR at 40 cycles. RE whitening in
       series after the last RE broke the 200-cycle figure and nearly the
       208-cycle credit bound.
     - High
     - The latency table follows the design as built, and the whitening of
       the last RE overlaps work that does not need y. The latency stays one
       figure in every mode.
     - ``top/test_accept_irc.py`` irc_exact_latency_random_tiles,
       irc_full_band_single_symbol and irc_four_symbols_sink_80_percent
   * - I5
     - The last RE of symbol 13 was still in the whitening stages when the
       slot strobe swapped the banks, so the slot's last tile could read the
       next slot's W.
     - High
     - W, e and the entry's valid bit and index are read at the PRB's first
       RE and travel with the REs.
     - ``top/test_top_irc.py`` irc_slot_strobe_after_last_re
   * - I6
     - Loading and floor as fractions of the mean diagonal added several
       times the noise to the noise-only dimensions at interference 20 to
       30 dB above the noise, so those LLRs shrank by up to 9 times.
     - Medium
     - Loading and floor are fractions of the packet's noise variance.
     - ``top/test_accept_irc.py`` irc_accuracy_16qam, _64qam and _256qam at
       10, 20 and 30 dB
   * - I7
     - Statistics records carried no exponent, so the SINR of an IRC
       allocation was formed with a noise reciprocal that does not apply.
     - Medium
     - Each record carries e, and each tile's squared R diagonal is
       weighted by its own 2^(-2e).
     - ``top/test_top_irc.py`` irc_statistics_against_model

Checked and found sound by the reviewer: tiles never straddle a PRB, ten
complex products per RE, about 270 bits per whitening entry, row r of WH
needs only channel beats 0 to r, the channel stream's time per slot with the
covariance beats, zero covariance, minimum noise variance, one-PRB
allocations and a reset during a packet.
