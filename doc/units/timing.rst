Timing controller
=================

``slv_timing`` follows the radio timer strobes. It numbers the slots, starts
the capture of the allocation table at each slot strobe, commits the pending
table when the data path allows it, records the time of every symbol strobe and
tags the channel write bank with the slot it is being filled for. All inputs are
synchronous to ``clk``, and the strobes are one-cycle pulses.

Slots and commit
----------------

``tm_capture`` is high for one cycle, the cycle after ``slot_strobe`` is
sampled high. At the end of that cycle the pending table exists
(``tm_pend_valid``), it is tagged with ``tm_slot_next`` and ``tm_slot_next``
advances by one, modulo 256. If a table was already pending, the newer one
replaces it and ``tm_ev_slot_skipped`` is high in the capture cycle.

``tm_commit`` is high in every cycle in which a table is pending,
``ing_commit_ok`` is high and ``tm_capture`` is low. It is combinational from
``ing_commit_ok``. At the end of the commit cycle the pending slot becomes the
active slot (``tm_act_slot``), ``tm_act_valid`` is set for good and the
pending table is gone. ``tm_deferred`` is set at the end of any cycle in which
a table is pending and ``ing_commit_ok`` is low, and is cleared by the commit.

``host_slot_load`` loads ``tm_slot_next`` at the end of the cycle in which it
is high. In a capture cycle the load comes after the capture, so the captured
table keeps the old number and the loaded number goes to the next slot strobe.
``host_armed`` is not used, because the capture is the same whether or not the
shadow was armed.

Strobe mask and timestamps
--------------------------

The slot strobe is the strobe of symbol 0, whether or not ``symbol_strobe`` is
high with it. Each later symbol strobe is the next symbol, up to 13. Further
symbol strobes in the same slot, and symbol strobes before the first slot
strobe after reset, are ignored.

``tm_strobe_seen`` has bit ``s`` set when the strobe of symbol ``s`` of the
latest strobed slot has been seen. It is all ones in the capture cycle and
while a table is pending, because a later slot strobe has then occurred and
every symbol of the active slot may start.

``time_count`` is written into a table of 14 timestamps, at the index of the
symbol, on the edge that samples the strobe. ``tm_ts`` is the entry named by
``ing_ts_sym`` (0 for indices 14 and 15). An entry changes only at the same
symbol of a later slot. The timestamps are not reset.

Channel write bank
------------------

``tm_wr_slot`` is the pending slot while a table is pending and otherwise
``tm_slot_next``. It changes at a commit, at a capture that replaces a pending
table, and at a load of a different number while no table is pending and no
capture takes place. ``tm_wr_retag`` is high for one cycle in the cycle that
ends with one of the last two. A replacing capture raises it even when the new
number equals the old one, because the bank then holds estimates meant for the
replaced table. The channel store clears the write bank's valid bits on
``tm_wr_retag`` and swaps the banks on ``tm_commit``.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``slot_strobe``, ``symbol_strobe``
     - in
     - 1
     - radio timer strobes
   * - ``time_count``
     - in
     - 64
     - radio time
   * - ``host_armed``
     - in
     - 1
     - not used
   * - ``host_slot_load``, ``host_slot_value``
     - in
     - 1, 8
     - slot number load from SLOT_NEXT
   * - ``tm_capture``, ``tm_commit``
     - out
     - 1
     - table capture and commit pulses
   * - ``tm_pend_valid``, ``tm_act_valid``, ``tm_deferred``
     - out
     - 1
     - slot state
   * - ``tm_slot_next``, ``tm_pend_slot``, ``tm_act_slot``
     - out
     - 8
     - slot numbers
   * - ``ing_commit_ok``
     - in
     - 1
     - the ingest allows the slot to change now
   * - ``tm_strobe_seen``
     - out
     - 14
     - symbol strobes seen for the active slot
   * - ``ing_ts_sym``, ``tm_ts``
     - in, out
     - 4, 64
     - timestamp read
   * - ``tm_wr_slot``, ``tm_wr_retag``
     - out
     - 8, 1
     - channel write bank slot and its retag pulse
   * - ``tm_ev_slot_skipped``
     - out
     - 1
     - event pulse for the skipped-slot counter

Deadline checks and the event log are not built yet.

Verification
------------

The testbench (``dv/tests/unit/timing/test_timing.py``) drives ``slv_timing``
alone and compares every output with a cycle model of the rules above in every
cycle, including ``tm_ts`` at a random or swept index. The checker
``slv_timing_chk`` is bound in every run. It checks that the strobes and the
load are one-cycle pulses, that ``tm_capture`` follows ``slot_strobe``, that
``tm_commit`` is exactly the pending, allowed and not-capturing condition and
never meets ``tm_capture``, that the commit empties the pending table, that
``tm_act_valid`` never falls, that ``tm_strobe_seen`` is all ones while a table
is pending, and that every change of ``tm_wr_slot`` outside a commit was
announced by ``tm_wr_retag``.

.. list-table:: Results of ``cd dv && SLV_BUILD_DIR=<build> python3 -m pytest -q tests/unit/timing``
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``timing_strobes_and_timestamps``
     - three slots with and without a symbol strobe on the slot strobe, every
       timestamp, strobes past symbol 13
     - pass
   * - ``timing_commit_gating``
     - commit held by ``ing_commit_ok``, never in the capture cycle, deferral
     - pass
   * - ``timing_skipped_slot_and_loads``
     - two strobes before a commit, loads with and without a pending table, in
       capture and commit cycles, slot number wrap
     - pass
   * - ``timing_random_soak``
     - 20,000 cycles of random strobes, loads and ``ing_commit_ok``
     - pass
   * - ``timing_reset_mid_slot``
     - reset with a table pending, strobes right after it
     - pass

With ``SLV_COVERAGE=1`` set for the same command, ``verilator_coverage`` reports
every line coverage point (13 of 13) and every branch point (22 of
22) of the unit covered.
