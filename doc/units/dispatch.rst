Tile dispatcher
===============

``slv_dispatch`` decides in which cycle the ingest may issue its next tile and
sends the issued tile to its lane. Tile ``n`` goes to lane ``n mod 3`` through
a rotating pointer that starts at lane 0 after reset. A tile is issued only
when its lane and the output unit can both take it without stalling, so every
stage after the dispatcher runs on a fixed schedule.

Issue rule
----------

``dsp_can_issue`` is asserted in a cycle when all of the following hold:

- the lane under the pointer was issued a tile at least ``SLV_LANE_PERIOD``
  (40) cycles ago, or never since reset;
- the previous tile on any lane was issued at least ``SLV_ISSUE_SPACING`` (8)
  cycles ago, or none since reset;
- the free beat credit is at least the offered tile's beat count;
- the free side-queue credit is at least one entry.

The beat count comes from the shared module ``slv_tile_beats`` applied to the
``vmask``, ``layers`` and ``mod`` fields of ``ing_tile_desc``. The grant is
formed only from registers and ``ing_tile_desc``, never from ``ing_issue``,
because the ingest uses it to drive TREADY of the beat that completes the tile.
The ingest must pulse ``ing_issue`` only in a cycle in which
``dsp_can_issue`` is asserted.

Credit
------

Two counters hold the output unit's free space. The beat credit starts at
``SLV_OUT_FIFO_BEATS`` (128) and the side-queue credit at ``SLV_SIDE_DEPTH``
(16). An issue takes the tile's beats and one side-queue entry. Each
``out_beat_ret`` pulse gives back one beat and each ``out_tile_ret`` pulse
gives back one entry. Returns count from the cycle after the pulse. A tile
with no valid vector has no beats and takes no entry. The ingest never forms
such a tile, and the output unit drops it without a trace.

With 16 entries and tiles of at most 8 beats, the side-queue credit runs out
no later than the beat credit. The beat credit binds on its own only with a
smaller FIFO, which the unit test builds for that purpose.

Schedule
--------

Cycle ``t`` is the issue cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``t``
     - ``ing_issue``, ``dsp_cs_rd`` with ``dsp_cs_tile``, credit taken, pointer
       advanced
   * - ``t + 1``
     - ``dsp_ev_tile`` pulse
   * - ``t + 2``
     - ``cs_h`` captured
   * - ``t + 3``
     - ``dsp_lane_start`` one-hot with ``dsp_lane_h``, ``dsp_lane_y`` and
       ``dsp_lane_desc`` (``SLV_LANE_IN_LAT`` = 3)

The lane bus is shared by the three lanes and is only loaded by an issue, so
it holds its value between starts. ``dsp_lane_y`` is ``ing_tile_y`` itself:
the ingest's RE whitening loads it at the end of ``t + 2``, in place of the two
registers that the vectors passed here before.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``ing_tile_desc``
     - in
     - ``SLV_TD_W``
     - descriptor of the tile the ingest would issue next, stable until issued
   * - ``dsp_can_issue``
     - out
     - 1
     - issue allowed in this cycle
   * - ``ing_issue``
     - in
     - 1
     - one-cycle issue pulse
   * - ``ing_tile_y``
     - in
     - ``SLV_TILE_Y_W``
     - the tile's four vectors, whitened, valid from ``t + 3``
   * - ``dsp_cs_rd``, ``dsp_cs_tile``
     - out
     - 1, ``SLV_TILE_W``
     - channel store read of the tile's entry in cycle ``t``
   * - ``cs_h``
     - in
     - ``SLV_H_W``
     - channel matrix, valid in ``t + 2``
   * - ``dsp_lane_start``
     - out
     - 3
     - one-hot lane start in ``t + 3``
   * - ``dsp_lane_h``, ``dsp_lane_y``, ``dsp_lane_desc``
     - out
     - ``SLV_H_W``, ``SLV_TILE_Y_W``, ``SLV_TD_W``
     - lane bus, valid with ``dsp_lane_start``
   * - ``out_beat_ret``, ``out_tile_ret``
     - in
     - 1, 1
     - beat and side-queue entry returned by the output unit
   * - ``dsp_ev_tile``
     - out
     - 1
     - one pulse per issued tile, in ``t + 1``

The parameters ``FIFO_BEATS`` (128) and ``SIDE_DEPTH`` (16) set the starting
credit. They are changed only by the unit test and the formal harness.

After reset the pointer is at lane 0, both spacing counters are saturated, so
a tile can be issued in the first cycle after the reset ends, and both credits
are full.

Timing
------

.. list-table:: Synthesis at the slow corner (``make synth SYNTH_TOP=slv_dispatch``)
   :header-rows: 1

   * - Cells
     - Registers
     - Area (um2)
     - Worst setup slack (ps)
   * - 4,324
     - 2,074
     - 804
     - +82

The longest path runs from ``ing_tile_desc`` through the beat count and the
credit comparison to ``dsp_can_issue``, which the ingest uses in the same
cycle.

Verification
------------

The checker ``rtl/checkers/slv_dispatch_chk.sv`` is bound to every instance
and asserts that an issue is granted, the 8-cycle spacing, the 40-cycle
cadence of each lane, the round-robin lane of every start three cycles after
its issue, and that both credits stay between zero and their starting value.

The testbench drives random descriptors from 1 to 8 beats, offers with random
gaps, and a model of the FIFO drain that returns beats a fixed 195 cycles after
issue through a sink with random readiness and 600-cycle stalls. In every cycle
it compares ``dsp_can_issue`` with a Python model of the issue rule, checks
that the grant does not change when ``ing_issue`` is raised, and checks the
lane bus contents and timing of every start.

.. list-table:: Unit test results (``cd dv && python3 -m pytest -q tests/unit/dispatch``)
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``dispatch_random``
     - 10,000 cycles, sink ready 90% then 50% of cycles, 750 issues
     - pass
   * - ``dispatch_credit_stall``
     - 1-beat and 8-beat tiles with six 600-cycle stalls, side credit
       exhausted for 3,423 cycles
     - pass
   * - ``dispatch_reset_mid_traffic``
     - three resets in mid-traffic, an offer in the first cycle after each
     - pass
   * - ``dispatch_credit_stall`` with 40 credit beats
     - the beat credit alone holds issue for 3,674 cycles
     - pass

The dispatcher is proved together with the output unit, as described in
Verification, section Formal proofs. The proofs cover the round robin, the
issue spacing, the lane period, both credits and the issue order through the
output unit. The checker of those properties in the top-level simulation is
described in Output unit, section Formal proofs.
