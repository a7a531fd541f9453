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
     - ``top/test_accept_stall.py`` long_sink_stalls_mixed_tiles, bounded proof ``formal/credit.sby``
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
     - The statistics unit, when built, takes records that carry the
       allocation index, slot parity and permutation, into two accumulator sets.
     - not built, the statistics unit is later work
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
       taken at issue. Statistics, which would need the reciprocal per slot,
       are later work.
     - ``top/test_top_slots.py`` noise_reciprocal_per_slot
