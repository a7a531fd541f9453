Timing controller
=================

``slv_timing`` follows the radio timer strobes. It numbers the slots, starts
the capture of the allocation table at each slot strobe, commits the pending
table when the data path allows it, records the time and the cycle of every
symbol strobe and tags the channel write bank with the slot it is being filled
for. All inputs are synchronous to ``clk``, and the strobes are one-cycle
pulses.

Slots and commit
----------------

``tm_capture`` is high for one cycle, the cycle after ``slot_strobe`` is
sampled high. At the end of that cycle the pending table exists
(``tm_pend_valid``), it is tagged with ``tm_slot_next`` and ``tm_slot_next``
advances by one, modulo 256. If a table was already pending, the newer one
replaces it and ``tm_ev_slot_skipped`` is high in the capture cycle.

The commit is due (``tm_commit_due``) in every cycle in which a table is
pending, ``ing_commit_ok`` is high and ``tm_capture`` is low. ``tm_commit`` is
high in every cycle in which the commit is due and the channel store's hold
(``cs_irc_hold``) is low. Both are combinational from ``ing_commit_ok``, and
``tm_commit`` also from ``cs_irc_hold``, which the channel store forms from
registers. At the end of the commit cycle the pending slot becomes the
active slot (``tm_act_slot``), ``tm_act_valid`` is set for good and the
pending table is gone. ``tm_deferred`` is set at the end of any cycle in which
a table is pending and ``ing_commit_ok`` is low or the hold is high, so a held
commit counts as deferred, and it is cleared by the commit.

The channel store takes ``tm_commit_due`` and takes no channel beat while it
is high. Its chapter, section Commit hold, gives the cycles of the hold.

``host_slot_load`` loads ``tm_slot_next`` at the end of the cycle in which it
is high. In a capture cycle the load comes after the capture, so the captured
table keeps the old number and the loaded number goes to the next slot strobe.
``host_armed`` is not used, because the capture is the same whether or not the
shadow was armed.

Strobe mask and timestamps
--------------------------

The slot strobe is the strobe of symbol 0. Each later symbol strobe is the next
symbol, up to 13. Further symbol strobes in the same slot, and symbol strobes
before the first slot strobe after reset, are ignored.

``tm_strobe_seen`` has bit ``s`` set when the strobe of symbol ``s`` of the
latest strobed slot has been seen. It is all ones in the capture cycle and
while a table is pending, because a later slot strobe has then occurred and
every symbol of the active slot may start.

``time_count`` is written into a table of 14 timestamps, at the index of the
symbol, on the edge that samples the strobe. ``tm_ts`` is the entry named by
``ing_ts_sym`` (0 for indices 14 and 15). An entry changes only at the same
symbol of a later slot. The timestamps are not reset.

``tm_cycle`` is a free-running 32-bit count of ``clk`` cycles. It is 0 in the
first cycle after reset and wraps to 0 after ``0xFFFFFFFF``. Next to each
timestamp, the value of ``tm_cycle`` in the strobe cycle is stored as the
symbol's cycle stamp, and ``tm_cycle_ts`` is the stamp named by ``ing_ts_sym``.
The cycle stamps decide events, so they are reset to 0, and a symbol whose
strobe has not been seen since reset is timed from the first cycle after reset.

Deadline checks
---------------

Every deadline is counted in cycles modulo 2\ :sup:`32`, as the difference of
two values of ``tm_cycle``. The checks sit where the handshakes are, and the
timing controller only supplies the count and the stamps.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Check
     - Unit
     - Operation
   * - late input, cause 0
     - ``slv_ingest``
     - ``tm_cycle`` is registered at the handshake of a symbol's first beat.
       One cycle later ``tm_cycle_ts`` of the new symbol is subtracted from it,
       and in the cycle after that the difference is compared with
       IN_DEADLINE.
   * - late input, cause 1
     - ``slv_ingest``
     - ``slot_strobe`` or ``symbol_strobe`` high while the symbol is in progress,
       that is while a symbol is open or while it still has erased tiles to
       issue after an early end.
   * - late output
     - ``slv_output``
     - The tile descriptor carries the symbol's cycle stamp (field ``cycle``)
       and the allocation's deadline. The output unit forms the due cycle
       (stamp plus deadline, with its carry) when the tile enters its schedule
       queue and keeps stamp and due cycle with the tile's beats up to the port
       register. The TLAST beat is late when ``tm_cycle`` is past the due
       cycle, with the carry and the comparison with the stamp deciding the
       wrap. These two comparisons use registered operands only, and
       ``m_llr_tready`` is ANDed last.

Symbols 14 and 15 are never checked. The input check reads IN_DEADLINE two
cycles after the handshake, so a write completing in the handshake cycle or the
cycle after it is already used. Each check raises a registered pulse with the
record fields of its event. The late-input pulse follows its condition by 3
cycles (``SLV_EV_LI_LAT``), and the late-output pulse by 1 cycle
(``SLV_EV_LAT``). The host interface aligns the pulses for the event log.

The late-input check is tested by ``late_input_events`` and four other cases
of the ingest testbench, and the late-output check by
``output_late_at_the_limit`` and every other case of the output testbench. Both
testbenches drive ``tm_cycle`` themselves, so that it wraps to 0 three or four
thousand cycles into every test, and both compute the expected events from the
rule above, the elapsed count modulo 2\ :sup:`32` against the deadline.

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
   * - ``tm_commit_due``
     - out
     - 1
     - the commit is due, before the hold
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
   * - ``cs_irc_hold``
     - in
     - 1
     - the channel store holds the commit
   * - ``tm_strobe_seen``
     - out
     - 14
     - symbol strobes seen for the active slot
   * - ``ing_ts_sym``, ``tm_ts``
     - in, out
     - 4, 64
     - timestamp read
   * - ``tm_cycle``
     - out
     - 32
     - cycle count for the deadline checks
   * - ``tm_cycle_ts``
     - out
     - 32
     - cycle stamp of the symbol named by ``ing_ts_sym``
   * - ``tm_wr_slot``, ``tm_wr_retag``
     - out
     - 8, 1
     - channel write bank slot and its retag pulse
   * - ``tm_ev_slot_skipped``
     - out
     - 1
     - event pulse for the skipped-slot counter

Verification
------------

The testbench (``dv/tests/unit/timing/test_timing.py``) drives ``slv_timing``
alone and compares every output with a cycle model of the rules above in every
cycle, including ``tm_ts``, ``tm_cycle`` and ``tm_cycle_ts`` at a random or
swept index. A mismatch is raised after the clock edge, so that the checker
reports the same cycle first. The checker
``slv_timing_chk`` is bound in every run. It checks that the strobes and the
load are one-cycle pulses, that ``tm_capture`` follows ``slot_strobe``, that
``tm_commit_due`` is exactly the pending, allowed and not-capturing condition,
that ``tm_commit`` is that condition without the hold and never meets
``tm_capture``, that the commit empties the pending table, that
``tm_act_valid`` never falls, that ``tm_strobe_seen`` is all ones while a table
is pending, that every change of ``tm_wr_slot`` outside a commit was
announced by ``tm_wr_retag``, that ``tm_cycle`` counts by one, that the stamp of
symbol 0 is the cycle of the slot strobe and that a cycle stamp changes only
in a strobe cycle.

.. list-table:: Results of ``cd dv && SLV_BUILD_DIR=<build> python3 -m pytest -q tests/unit/timing``
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``timing_strobes_and_timestamps``
     - three slots, one of them with a slot strobe alone, which the unit
       takes although the radio timer never sends it, every timestamp and
       cycle stamp, strobes past symbol 13
     - pass
   * - ``timing_commit_gating``
     - commit held by ``ing_commit_ok``, never in the capture cycle, deferral
     - pass
   * - ``timing_skipped_slot_and_loads``
     - two strobes before a commit, loads with and without a pending table, in
       capture and commit cycles, slot number wrap
     - pass
   * - ``timing_commit_hold``
     - a due commit held for five cycles and counted as deferred, a slot
       strobe that replaces a held table, the hold without a due commit
     - pass
   * - ``timing_random_soak``
     - 20,000 cycles of random strobes, loads, ``ing_commit_ok`` and hold
     - pass, 621 cycles due and held
   * - ``timing_reset_mid_slot``
     - reset with a table pending, strobes right after it, cycle stamps back to
       0
     - pass

With ``SLV_COVERAGE=1`` set for the same command, the record that
``verilator_coverage --write-info`` writes shows every line (64 of 64) and every
branch (28 of 28) of ``slv_timing.v`` covered.
