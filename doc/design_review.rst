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
     - Built as described in the next column, without the carry-save form.
     - A plain form was built: each rotator pair forms both candidate second steps from registered values and one adder's sign selects between them. ``make synth`` meets 2.713 ns at the slow corner by the layout estimate (QR engine chapter). ``unit/qr/test_qr.py`` against ``numpy.linalg.qr``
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

The ordering plan of the QR engine chapter (a real-valued sorted QR by
pivoted Cholesky in place of the CORDIC array, chosen by the detection order
study) was reviewed by a reviewer who had no part in it and was given only the
requirements and the plan. The plan is not built, because it replaces the
CORDIC Givens and Householder QR that the requirements name (case Q4). Its
fixes are written into the plan, and no test covers them while it is unbuilt.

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
     - plan not built
   * - Q2
     - A diagonal channel with one layer 47 dB below the others loses that
       layer to the fixed 4 LSB dead-pivot threshold, and all its LLRs are 0.
     - Medium
     - As Q1, with a stated column dynamic range of 60 dB.
     - plan not built
   * - Q3
     - With fewer than four layers, a zero column or a zero channel, the norm
       of z is 0.27 to 0.99 of the norm of the scaled y, so the invariant on
       the norm of Z no longer holds.
     - High
     - Carry the norm of y through the update and output the residual, so the
       invariant becomes the norm of z plus the residual.
     - plan not built
   * - Q4
     - The requirements name a CORDIC Givens and Householder QR. The plan
       replaces it.
     - High
     - Not built. The CORDIC QR stays, and its order is changed instead to
       the V-BLAST order from the Gram minors (section Detection order
       below), the best option of the study that keeps it.
     - the soft-accuracy acceptance test, with its ratios in the known issues
   * - Q5
     - On singular tiles the plan's R is correct but differs from
       ``numpy.linalg.qr`` on the dead columns, so a comparison with numpy
       would fail a correct design.
     - Medium
     - Compare with numpy on the live columns only, check dead rows and
       columns for zero and R transposed times R against the permuted Gram
       matrix on every tile.
     - plan not built
   * - Q6
     - The three-level compare tree over seven signed 20-bit values takes
       about 3.0 to 3.4 ns against 2.713 ns.
     - Medium
     - Compare all 21 pairs in parallel and form the one-hot pivot with a
       six-input AND.
     - plan not built
   * - Q7
     - On the ten-times sample the chosen option gives 1.35 at 64-QAM 22 dB,
       so it misses 1.25 on a larger sample even where the acceptance seeds
       pass.
     - Medium
     - Report 1.35 as the measured figure and keep the point in the known
       issues whatever the acceptance seeds give.
     - detection order study, ten-times sample
   * - Q8
     - The first pivot is defined on raw norms in the schedule and on rounded
       Gram values in the rule, and the two disagree on near ties.
     - Low
     - One rule, on the rounded Gram values with ties to the lower index.
     - plan not built
   * - Q9
     - Two equal full-scale columns give a Gram sum of 2^33, one past a 34-bit
       signed word. The scaled y leaves only 3 fractional bits in a 16-bit
       word, and the block exponent must be signed. The area estimate leaves
       out the wide adders, shifters and sum trees (about 470,000 cells per
       lane rather than 370,000).
     - Low
     - 35-bit signed sums, the matched filter formed before the scale, a
       signed 5-bit exponent, area from synthesis.
     - plan not built

Checked and found sound: the fraction-free algebra and the R and z formulas,
the latency of 196 cycles for every case, back-to-back tiles through the
update array and the side pipeline, inactive layers, the all-zero channel and
minimum amplitude against numpy, and the soft unit's bit mapping per real
column.

Detection order
---------------

The change of the QR engine's order from the column norms to the V-BLAST
order from the Gram minors (QR engine chapter, section Detection order) was
reviewed by a reviewer who had no part in it and was given only the
requirements and that section. The reviewer wrote a separate model of the
five integer steps and compared it with the exact order on the same codes.
The section carries the fixes below.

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
     - ``unit/qr_order/test_qr_order.py``
       test_separated_channels_follow_float_vblast at 0.05 and 0.25 of unit
       gain, test_vectorized_model_matches_scalar_steps, ``unit/qr/test_qr.py``
       random_tiles and directed_tiles against the model
   * - D2
     - A zero or repeated column makes the minors 0/0, so the tie rule picks
       the root by index even in exact arithmetic, and the plan claimed that
       one of two equal columns is never at the root.
     - Medium
     - The claims are withdrawn. The order among such columns follows the
       rounding and the tie rule, every order gives a correct R and z, and
       the permutation is checked against the model. A zero column still
       ends at position 0, because every minor that holds it is exactly 0.
     - ``unit/qr_order/test_qr_order.py`` test_equal_columns_are_detected_last,
       test_zero_channel_gives_identity, ``unit/qr/test_qr.py`` directed_tiles
       (zero column, three equal columns, zero channel)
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
     - ``unit/qr_order/test_qr_order.py`` test_full_scale_codes_stay_in_range,
       test_illegal_layer_counts_act_as_four, test_no_layer_is_identity_with_zero_state
   * - D5
     - The specification's latency table still gave 44 and 192, so a model
       built from it would predict every beat 5 cycles early.
     - Medium
     - The latency table gives 49 and 197.
     - ``top/test_accept_latency.py``, every tile against the model at 197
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

The plan of a real-valued sorted QR (real SQRD order over the eight real
columns from a front end that runs ahead of the array, 4-D, 3-D and 2-D
Householder CORDIC steps, eight steps of six cycles, ``SLV_QR_LAT`` 52) is
recorded in the chapter Real-valued sorted QR plan. It was reviewed by a
reviewer who had no part in it and was given only the requirements and the
plan, and who reran its study script and wrote separate checks. The plan is
not built. Cases P1 to P4 have no known fix within the latency limit of 200
cycles and an area near today's, so no test covers them yet. The fixes of P5
to P11 are written into the plan, and the runs named below are the ones that
must pass before its RTL is written.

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
     - None known.
     - study rerun with an exact carry-save resolve, and synthesis of one
       4-row group slice at 2.713 ns, before any RTL
   * - P2
     - Cycle 51 holds the resolve of step 8, the sign of row 7, rounding,
       saturation and the column permutation into the output registers,
       about 2,960 ps even from exact values, and 52 is the largest latency
       allowed.
     - High
     - None known.
     - timing report of the tail output path
   * - P3
     - The merged-pair path leaves out the cycle-dependent shift select, the
       source-row select and the leader-column select, which take it to
       2,750 to 2,870 ps.
     - Medium
     - Budget the selects or store pre-shifted copies, at more area.
     - synthesis of one leader unit at the slow corner
   * - P4
     - The rotation arrays alone are estimated at about 3.9 million cells
       per lane, so the whole design grows from about 2.3 to over 13.4
       million cells. The front end's 64 multipliers of 17 x 17 bits add
       about 350,000 cells per lane, and the 32 products of y and c do not
       fit the shared bank.
     - High
     - None known. The engine in use stays until a plan near 0.3 million
       cells per lane is found.
     - synthesis of one main-array row and of the front end
   * - P5
     - Tile A starts at cycle 0 and tile B at 40. B's pivots 0 and 1 are
       registered at 43 and 48, before A's permutation is formed at 51, so A
       takes B's sorted columns 0 and 1.
     - Medium
     - The permutation and pivots 5 and 6 are copied into the output stage
       at cycle 39 with rows 0 to 4.
     - QR unit test with tiles exactly 40 cycles apart and different orders
       and layer counts, against the model
   * - P6
     - R holds 255.99 while H accepts 256 per component. With every code at
       -32768, R[0][0] saturates (true value 724) and at 256-QAM the norm of
       z is 0.11 of the norm of c y.
     - Medium
     - The input contract is stated: real column norm below 256 and norm of
       c y below 1,024, with the z-norm bound inside it.
     - directed full-scale tile, and the invariant checks of the 10,000-tile
       run inside the contract
   * - P7
     - The 5% rule was met on one seed only. Over seeds 1 to 6 the 256-QAM
       ratio runs from 1.009 to 1.054.
     - Medium
     - The variant is confirmed on a pooled sample of named seeds.
     - ``cd dv && python3 -m model.qr_real_study`` with the pooled seeds
   * - P8
     - Across a 57.5 dB column spread (amplitudes 15,000, 40, 30 and 20) the
       weak diagonals shift to zero and the order is not the reversal.
     - Low
     - The order is stated to follow the norms only while the smallest
       active diagonal exceeds the largest times 2^-16.
     - directed reversal tiles at 37 dB and 57 dB
   * - P9
     - The rank-1 row of the plan was wrong. For every antenna at
       4096 x [1, 0.5-0.25j, -0.75, 0.3j] the order is 6 1 5 3 0 2 4 7 with
       diagonal codes 2458 12 0 1468 4 0 0 0, so the weakest column keeps its
       norm at position 0 and the diagonal is zero at level 3 and at the root
       levels.
     - Low
     - Row corrected. The K-best search must accept a zero diagonal at any
       level, the root included.
     - directed rank-1 tile through the QR engine and the K-best search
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

Checked and found sound: the schedule's groups (rows already zero in every
earlier sorted column, by hand and by the study script's check), the arrival
of every pivot 1 to 17 cycles before its first use, the integer widths of the
order front end apart from the 35-bit cross sums of G now stated, the working
range at full scale, the cadence of the main and tail arrays at 40 cycles,
the latency of 4 + 48 = 52 cycles against the limit, the zero column, the
repeated columns, one layer, the zero channel, 15,000 stressed random tiles
with a valid order and a nonnegative diagonal in every one, and the
bit-exactness of the plan's text against its script apart from P1.
