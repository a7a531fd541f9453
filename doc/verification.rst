Verification
============

The block is verified at the top level against one transaction-level
reference model, written from the specification, the interface document and
the register document. The testbench drives ``slv_top`` through its ports
only. Expected LLRs, TUSER, TKEEP, TLAST, beat cycles and counter values come
from the model, and the LLR values within it from the bit-exact lane model
(``dv/model/lane_model.py``) and the noise reciprocal model
(``dv/model/nrec_model.py``). Unit testbenches are described in the unit
documents.

Testbench
---------

The testbench is a set of Python classes in ``dv/tb/`` on cocotb, run on
Verilator with assertions on, the bound checkers of ``rtl/slv_sim.f``, and
random initial state. Every component counts cycles the same way: cycle ``n``
is the ``n``-th rising edge of ``clk``, and a transfer in cycle ``n`` completed
at that edge.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Class
     - Ports
     - Function
   * - ``ClockReset``
     - ``clk``, ``rst_n``
     - 2.713 ns clock started low, power-on reset with a falling edge of
       ``rst_n`` before the first clock edge, reset pulses in mid-traffic,
       and the first cycle in which a port may complete a transfer
   * - ``RadioTimer``
     - ``slot_strobe``, ``symbol_strobe``, ``time_count``
     - periodic strobes with any symbol period, or single strobes at chosen
       cycles, ``time_count`` equal to a base plus the cycle number
   * - ``ReSource``
     - ``s_re_*``
     - upstream FFT, one beat per subcarrier, optional pacing, framing
       faults (missing or early TLAST, short symbols, any TUSER index)
   * - ``ChannelSource``
     - ``s_ch_*``
     - channel estimator, one packet per allocation and slot, packets cut
       at any beat
   * - ``ApbDriver``
     - ``s_apb_*``
     - APB4 master with the register map of ``slv_regs.vh``, descriptor and
       counter helpers
   * - ``LlrSink``
     - ``m_llr_*``
     - LDPC decoder with TREADY always high, random with probability ``p``,
       or held low for chosen windows, and AXI4-Stream checks
   * - ``Scenario``
     -
     - random channels per slot and tile, NR constellation points plus noise
       of the slot's variance on the data REs
   * - ``Scoreboard``
     -
     - runs the model on the monitor logs and collects every disagreement

The APB master is written for the testbench rather than taken from
cocotbext-apb, because tests place the setup and access phases on exact cycles
(the release window of a reset, the slot-strobe cycle).

The slot timeline is driven through the strobes and not through cycle counts,
as the interface document allows. Tests give all 14 strobes of a slot a few
cycles apart where only the order matters, and a symbol period of 3,276 cycles
plus the issue time of the allocated tiles where symbols must not overlap.

Reference model
---------------

``dv/model/top_model.py`` replays what the monitors saw (APB writes, strobes,
accepted RE and channel beats, resets) in cycle order and predicts every tile
the design must issue. It keeps the shadow, pending and active tables, the
slot number, the two channel banks with their slot tags, valid tiles and
noise variances, the ingest's framing state and the eight counters. Within one
cycle, stream beats are taken first, then APB writes, then strobes. A
SLOT_NEXT write acts one cycle after it completes. A reset ends an epoch, and
the beats of an epoch cut by a reset need only be a prefix of its prediction.

A tile's beats follow from its valid vectors, layers and modulation. TLAST
marks the last beat of the last tile of an allocation in a symbol. TUSER
carries the RNTI, the slot of the table that detected it, the symbol index
from TUSER of the symbol's first beat, the ``time_count`` sampled with that
symbol's strobe and the erasure flag. With the sink always ready, the last beat
of a tile is expected exactly ``TILE_LATENCY`` cycles after the handshake of
subcarrier ``4t+3``, and the tile's beats in the cycles just before it.

.. list-table::
   :header-rows: 1

   * - Constant (``dv/model/spec_constants.py``)
     - Value
   * - ``TILE_LATENCY``
     - 200 cycles
   * - ``PORT_READY_EDGE``
     - 4 rising edges after ``rst_n`` rises
   * - ``SYMBOL_PERIOD``
     - 13,166 cycles

LLR values are compared bit for bit when the lane model is importable. The
environment variable ``SLV_LLR_AGNOSTIC=1`` leaves them out, and then only the
zero LLRs of erased tiles are compared. Each run reports which mode it used.

The deadline checks and the event log are modelled in the same file. The
model records the cycle of every symbol strobe, tracks IN_DEADLINE, raises the
late-input conditions from the RE handshakes and strobes, and takes the other
logged kinds from the conditions it already predicts. After a run it adds the
late-output conditions from the observed TLAST handshakes and replays the log
against the APB reads: 16 places, records of one cycle in kind order, a
removal freeing its place in the same cycle, and a record entering 3 cycles
after its condition. Counter and interrupt reads within 16 cycles of a
condition are left undecided, because their latency is not specified. The
statistics page is predicted bit for bit by ``dv/model/stats_model.py`` from
the lane model's records, with the publication time taken from the commit
cycle, which is described next.

The model takes the commit of a pending table as due in the second cycle
after the slot strobe when the ingest allows it then, in the cycle after the
handshake that ends the active slot's symbol 13, or, for a symbol 0 waiting
at the port, in the latest of its first offer, the cycle after the capture
and the cycle after the last symbol ended. How long a commit is held depends
on the whitening inside the covariance unit, so the model does not predict
it. A test that watches the commits (``test_top_irc_hold.py`` sees them on
``irq`` with only IRQ_STATUS bit COMMIT unmasked) passes their cycles to
``TopModel.run(..., commits=)``. Each due commit then takes the first
observed commit at or after its due cycle, the banks swap at that commit, and
the statistics page of the ending slot is placed from it. The replay applies the swap in the due cycle, which
leaves the banks as they are at the commit, because no channel beat may be
taken in between. Without observed commits the due cycle stands for the
commit.

The model also flags transfers that the specification says must wait: a
symbol's first beat taken before its strobe or with no table to commit, a
channel beat taken while its tag is ahead of the write bank or in the cycle of
a retag (the capture cycle of a replacing slot strobe, or the cycle in which a
SLOT_NEXT load retags the write bank), and any transfer before the ports are
ready. With observed commits it flags, for every kind of commit:

- a channel beat taken from the due cycle up to and including the commit;
- a commit more than ``SLV_IRC_COMMIT_HOLD_MAX`` cycles after its due cycle,
  with the bound read from ``slv_irc.vh`` (a missing definition is flagged
  too);
- a due commit that no observed commit matches, and an observed commit where
  none was due;
- the first beat of the new slot's first symbol taken in or before the
  commit cycle;
- a commit held while the covariance unit held no whole PRB for the write
  bank.

The last check is left out while erased tiles of an early end may still be
issued, because the due cycle is then not known. A slot strobe before an
observed commit replaces the held table. The model takes that commit back,
counts the skipped slot, retags the write bank and bounds the commit of the
replacing table from the cycle in which the replaced table's commit became
due. Without observed commits only the due cycle is checked for channel
beats.

Checks on every run
-------------------

- Every predicted beat is observed in order with the predicted TKEEP, TLAST,
  TUSER and, where predicted, TDATA, so every RE yields exactly layers times
  bits LLRs in RE and allocation order, none lost or duplicated.
- TKEEP is a run of low bytes and TUSER other than the erasure flag is
  constant within a packet.
- TVALID is low until the ports are ready, and TDATA, TKEEP, TLAST and TUSER
  hold while a beat waits for TREADY.
- The eight counters read over APB equal the model's.
- With the sink always ready, the cycle of every beat of every tile issued
  from an RE handshake equals the prediction.

Tests
-----

Tests are run with ``cd dv && SLV_BUILD_DIR=<build> python3 -m pytest -q
tests/top``. Every test prints what it measured. The top is built once per
source state and shared by the tests. Seeds are named constants in each file,
and fixed allocation tables are named cases in ``dv/tests/cases``.
``SLV_TOP_SOURCES`` (a file of source paths), ``SLV_TOP_INCLUDE`` and
``SLV_TOP_BUILD`` build the top from another copy of the sources under another
build name, for instance a snapshot of one commit.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Checks
   * - ``test_top_model.py``
     - the model alone on hand-made logs: packet lengths per mode, DMRS modes,
       erasures, framing faults, skipped slots, invalid entries, the order of
       entries against every earlier end, writes in the strobe cycle, and that
       the comparison catches each kind of fault
   * - ``registers_first_access_and_map``
     - an APB read waiting through reset completes on the ready edge, reset
       values, every read-write register and shadow word, PSLVERR on writes to
       read-only registers and on holes, nothing changed by refused accesses
   * - ``registers_access_on_ready_edge``
     - a write whose access phase falls on the ready edge completes there
   * - ``mixed_allocations_one_symbol``
     - five allocations with different layers and modulations side by side,
       DMRS modes 0 and 1, an allocation starting at symbol 1, beat timing
   * - ``dmrs_modes_backpressure``
     - padded tiles (valid mask ``1010``) and their LLR counts under a random
       sink ready of 55 percent
   * - ``allocation_tables_and_commit``
     - count shrinking from five entries to three, descriptors written
       mid-symbol and in the slot-strobe cycle, an unarmed slot, two invalid
       entries counted with the interrupt
   * - ``framing_errors``
     - missing TLAST with stray beats, early TLAST, a new index mid-symbol
       (erased tiles keep each packet's length), an index out of sequence,
       counters, random sink ready of 70 percent
   * - ``missing_tlast_on_symbol_13``
     - the next slot's symbol 0 right behind a symbol 13 without TLAST is
       detected in full
   * - ``allocation_order_hidden_by_invalid_entry``
     - an entry overlapping entry 0 behind an entry that is itself out of
       order is made invalid: INVALID_DESC, the active table and STATUS, and
       only entry 0's tiles on the LLR stream with TLAST on its last beat
   * - ``allocation_order_hidden_by_empty_entry``
     - the same with the entry in between invalid for a PRB count of 0
   * - ``allocation_order_restored_after_hidden_entry``
     - an entry that starts exactly at the highest earlier end, after a hidden
       overlap, is activated and detected with its own layers and modulation
   * - ``symbol0_at_slot_start``
     - a deferred commit with the next slot's symbol 0 queued ahead of its
       strobe, symbol 0 offered in the cycle after the slot strobe with a new
       table, a symbol queued ahead of its own strobe
   * - ``sink_stall_across_slot_boundary``
     - symbol 13 held past the slot strobe by a stalled sink while the next
       descriptors and estimates arrive, estimates for two slots ahead wait
   * - ``symbol13_one_cycle_after_slot_strobe``
     - symbol 13 starting the cycle after the next slot strobe is detected
       with its own slot's table and channels, then symbol 0 of the new slot
   * - ``skipped_slot_uses_own_estimates``
     - two slot strobes before the commit: the newer table is used with its
       own estimates, and a tile whose estimates arrived only for the skipped
       slot is erased
   * - ``noise_reciprocal_per_slot``
     - the last tiles of a slot keep their own noise reciprocal while the
       next slot's packet with a different variance arrives (needs the lane
       model)
   * - ``reset_release_window``
     - an APB write and RE and channel beats offered in every cycle of the
       release window, nothing taken before the ready edge, the write lands
   * - ``reset_mid_symbol_and_packet``
     - reset in mid-symbol and after 1,202 beats of a channel packet, the
       remainder dropped, detection resumes at a symbol boundary with erased
       tiles where the estimates were lost
   * - ``reset_drops_packet_remainder``
     - after reset, the remainder of a cut packet tagged for a later slot is
       dropped rather than held
   * - ``test_top_events.py``, model tests
     - the event model alone on hand-made logs: both late-input causes at
       their boundary cycles, the late-output boundary, the 16-record limit
       with kind order, a read meeting an arrival and a loss meeting a clear
   * - ``registers_event_map``
     - reset values of IN_DEADLINE, EVLOG_STATUS, the record words and
       counters 8 to 11, IN_DEADLINE byte strobes, EVLOG_STATUS writes taken
       without error, PSLVERR on writes to the record words and counters, IRQ
       bits 6 to 8 in the mask, PSLVERR on the holes of the new map with
       nothing changed, IN_DEADLINE and IRQ_MASK cleared by reset
   * - ``late_output_long_stall``
     - a 3,000-cycle sink stall against a deadline of 1,500 cycles: four late
       last beats, each logged with ``time_count`` of its handshake, an
       allocation with deadline ``0xFFFF`` not logged, counter LATE_OUTPUT,
       ``irq`` and its clear
   * - ``late_output_deadline_boundary``
     - the sink holds a last beat to exactly its deadline (not logged) and,
       in the next symbol, to one cycle later (logged with its stamp)
   * - ``late_input_after_deadline``
     - first beats accepted exactly IN_DEADLINE cycles after the strobe (not
       late) and one cycle later (cause 0), IN_DEADLINE lowered by a write in
       the cycle before a first beat, ``time_count`` jumping ahead and
       wrapping ``time_lo`` between a strobe and the stamp
   * - ``late_input_overrun_next_strobe``
     - strobes in the middle of a symbol and in the cycle of its last
       handshake (cause 1), and in the cycle of a first handshake (not late)
   * - ``event_log_overflow_and_drain``
     - 30 records for 16 places, two records of one cycle for the last place
       (the lower kind kept), counter EVLOG_LOST, EVLOG_STATUS bit 8 cleared
       only through byte lane 1, reads of an empty log, IRQ bits 1 and 6 to
       8 with ``irq``, CNT_CLEAR of counters 8 to 10
   * - ``event_log_read_meets_arrival``
     - a read of EVLOG_DATA3 that removes the last record, and one that
       removes a record of a full log, each in the cycle a record arrives, and
       a record lost in the cycle of a write clearing EVLOG_STATUS bit 8
   * - ``event_log_other_kinds``
     - one record each for a missing TLAST, an early TLAST, a new index (the
       cycle it is offered), an index out of sequence, a late channel packet
       and a skipped slot, with their fields and stamps
   * - ``event_log_records_in_one_cycle``
     - three slot strobes in the middle of a symbol, giving one record, then
       two and three records of one cycle (late input, skipped slot, and a
       last beat held until the third strobe), in kind order with their
       stamps, and the event counters
   * - ``event_log_reset_mid_traffic``
     - reset during a symbol with records in the log, a read of EVLOG_DATA3
       completing on the ready edge, the event registers back to their reset
       values, the log filled again afterwards
   * - ``counter_hypotheses_last_levels``
     - one slot with four-layer allocations of QPSK, 16-QAM, 64-QAM and
       256-QAM at SNRs where the quadrature bits of the last level often lack
       a survivor with the other bit value. Every LLR equals the lane model's
       bit for bit, and the share of last-two-level LLRs at the port's clip
       value is at most half of what the model gives without the column-1
       alternatives (QPSK, which never lacks one on these channels, must not
       clip more and must change at least one LLR). The models also mark the
       LLRs whose only counter-hypothesis is a path in slot 2 of the
       candidate window (40, 52, 121 and 74 of them from QPSK to 256-QAM),
       and at every modulation some of them must lie below the clip value.
   * - ``unit/stats_model/test_stats_model.py``
     - the statistics model alone: the quotient against exact fractions, the
       value format limits, the best-path window order, SINR and EVM against
       the NumPy figures on random channels of 1 to 4 layers and every
       modulation, publication cycles, waiting and replaced pages, a release
       in a placement cycle, drain, closed and ignored sets, reset, and a
       real-column permutation (3, 0, 6, 1, 2, 7, 4, 5) whose layers take
       their figures from the two levels that hold their columns
   * - ``stats_known_channels_sinr``
     - a diagonal channel whose SINR is 16, 4, 9 and 1, a coupled two-layer
       channel and a random three-layer one, each with its own noise
       variance. Every page word equals the model's. Each SINR lies within
       the NumPy figure's tolerance, which allows 4 LSBs of error on every R
       diagonal code (rounding to 7 fractional bits, the rounding of the
       CORDIC steps and their residual angle) and 2^-12 for the noise
       reciprocal and the truncated mantissas. STATS_READY and ``irq`` rise
       one cycle after the placement
   * - ``stats_evm_noise_levels``
     - EVM at four noise levels against the NumPy residual of the sent
       points (every LLR sign agreeing with them), and the EVM word of a
       noiseless single-layer QPSK allocation equal to the model's. The tolerance takes an error of 2 LSBs
       rms on every Z and R code of a residual row, which bounds the change
       of a sum of squares ``E`` with error budget ``Q`` by ``2 sqrt(E Q) + Q``
   * - ``stats_reversed_columns``
     - channels whose column order is fully reversed by the sorting, SINR
       falling with the original layer index and every figure on its own
       layer
   * - ``stats_two_slots_noise``
     - noise variances of 0.02 and 0.25 in two slots, slot 1's packet taken
       while slot 0's last tiles are in the lanes, a page released before
       the next is placed
   * - ``stats_three_lanes_forwarding``
     - tiles of one allocation from the three lanes 8 cycles apart, padded
       DMRS tiles, three allocations summed in one set
   * - ``stats_unread_pages_overrun``
     - four pages with nothing read: waiting page, a replaced page counted in
       STATS_OVERRUN, a page formed after the one before it, a read in the
       placement cycle returning the old word, a release in the cycle a page
       is placed
   * - ``stats_reset_mid_slot``
     - reset with partial sums and tiles in the lanes, STATS_STATUS read on
       the ready edge, the same slot number summed again from zero with
       publication number 1
   * - ``stats_layers_and_erasures``
     - allocations of 1, 2 and 3 layers, one without a tile in the slot, an
       invalid entry, one without estimates and one with a cut packet, so
       erased tiles are counted and left out of the sums
   * - ``stats_back_to_back_slots``
     - slot 1's symbol 0 waiting behind symbol 13, so the commit comes the
       cycle after symbol 13 ends, slot 0's last records arrive in the drain
       while slot 1's first records go to the other set, and both pages hold
       their own slot's figures
   * - ``stats_dropped_records``
     - slot 2 detected while set 0 drains and is closed after slot 0's
       commit, and committed while slot 0's page is formed. Counter STATS_DROPPED
       equals the records that the statistics model drops, which are exactly
       slot 2's tiles. IRQ_STATUS bit STATS_DROPPED is set while masked with
       ``irq`` low, ``irq`` rises once the bit is enabled and falls when it is
       cleared. The event log holds one STATS_DROPPED record with the
       allocation, slot 2 and the stamp of the first drop. No page is formed
       for slot 2, and slot 0's page keeps its tiles
   * - ``stats_commits_far_apart``
     - the same slots with slot 2 started after slot 0's page is placed.
       STATS_DROPPED reads 0, the status bit stays clear with the interrupt
       enabled and no STATS_DROPPED record is logged. Slot 0's page is not
       released, so slot 2's page is placed 2,336 cycles after its commit as
       the waiting page. It is read after a release and counts its tiles

Interference rejection
----------------------

The model follows the channel stream behind the admission as the Covariance
unit chapter describes it. A packet whose first beat carries the covariance
bit is framed PRB by PRB by the steps of section Framing of that chapter: the
tile field of a covariance beat names its PRB and that of a tile beat its
tile, two covariance beats naming the current PRB and twelve tile beats with
the right tile fields make a good PRB, and every other PRB that leaves the
unit is dropped and counts COV_MISPLACED once. The factorization counts
IRC_FLOOR at the first tile beat of a PRB with its two covariance beats, and
IRC_CTRL is taken with the second covariance beat. A good PRB's tiles are
written whitened, and its whitening entry (W, e and the packet's allocation
index) is written to the write bank. A plain packet clears the entry of every
PRB it writes, from row 0 of its first tile and of every tile whose index is
a multiple of 3. The whitening entries swap and clear with the channel banks.
W, e, the whitened channel rows, the whitened REs and the noise reciprocal
2^(-2e) come from the bit-exact model ``dv/model/irc_model.py``.

The model writes a good PRB in the cycle its last tile beat is admitted,
while the design writes it with its twelfth output beat, up to 62 cycles
later. Both give the same banks at every commit, because a whole PRB holds
the commit until it is written, and a retag before then ends its claim on the
write bank whatever the new slot number, so the retag clears the model's
early write as well. A commit or a retag spoils the PRB of which only part was
taken. The PRB stays current and leaves as dropped by the framing steps:
after its twelfth tile beat when the rest of its packet is still written
(SLOT_NEXT loaded with the pending slot's number), or with the next covariance
beat, TLAST or start of packet that reaches the unit. The admission drops the
beats of a late covariance packet, so they never release it.

At tile formation the tile is checked against the committed descriptor, for
every tile with data whatever its channel valid bit, and not for the erased
tiles of an early end. A tile of an IRC allocation whose PRB has no valid
entry or an entry of another index, and a tile of a plain allocation whose
PRB has a valid entry, is erased, counts IRC_MISMATCH and ERASED_TILE and
raises an event of kind IRC_MISMATCH with the allocation, symbol, slot and
RNTI, in the cycle of the RE beat that completes the tile. A tile that passes
is detected on the whitened channel and REs with the noise reciprocal
2^(-2e). Its statistics record carries e, and each squared R diagonal of it
is accumulated times 2^(-2e-12), rounded half up, with the reciprocal 2^12
at formation.

The three counters of interference rejection are kept apart from the eight
counters of the model, so tests that read the eight are unchanged, and
``read_counters(irc=True)`` reads all eleven. A plain allocation, and a packet
that does not start with a covariance beat, take exactly the path they took
before.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test (``test_top_irc.py``)
     - Checks
   * - ``test_model_irc_*``, ``test_model_plain_packet_clears_entry``,
       ``test_model_late_irc_packet_dropped``
     - the model alone on hand-made logs: whitened tiles and entries, the
       descriptor changed after the packet, each dropped-PRB case, a packet
       without covariance, a plain packet over an IRC PRB, a late IRC packet
   * - ``test_float_whitened_references``
     - the whitened ML reference with R = nvar I equals plain ML, the inverse
       Cholesky factor whitens R, and the covariance codes of the source hold
       every entry to half a code
   * - ``irc_packet_ahead_and_late``
     - slot strobe 1 during symbol 13, so the commit is deferred, then a late
       IRC packet (slot 0) and one for slot 2 over slot 1's PRBs with other
       covariances. Slot 1 and slot 2 are detected bit-exact with their own
       W, the late packet counts LATE_CHAN and the slot 2 packet waits for
       the swap
   * - ``irc_descriptor_changed_after_packet``
     - after the packets, IRC turned off on a whitened allocation, on for a
       plain one, and an entry inserted so that a whitened allocation's index
       grows by one. Those tiles are erased and counted, the event log is
       drained and compared record by record with the model, and the other
       allocations are detected bit-exact
   * - ``irc_misplaced_covariance_beats``
     - a missing and an extra covariance beat, the next PRB's first
       covariance beat moved into a PRB's pair, a PRB's second covariance
       beat moved behind its fourth tile beat, and a packet without
       covariance, in five IRC allocations side by side. Only the dropped
       PRBs and the allocation without covariance are erased, and
       COV_MISPLACED counts each dropped PRB once
   * - ``irc_slot_strobe_after_last_re``
     - the last RE of symbol 13, in an IRC allocation at the top of the band,
       offered alone and taken in the cycle before the slot strobe, with
       another W for the same PRBs in the next slot. Both slots are detected
       bit-exact
   * - ``irc_statistics_against_model``
     - two IRC allocations with their own noise variances, so that their
       tiles have different exponents (e follows the packet's nvar), and a
       plain one. Every statistics read equals the statistics model's word
   * - ``irc_reset_mid_covariance_and_symbol``
     - a reset after the first covariance beat of a PRB while an IRC symbol
       is under way, an IRC_CTRL write waiting through the reset that
       completes on the ready edge, the packet's remainder dropped and the
       next slot detected

The commit hold is tested in ``test_top_irc_hold.py``. Its top-level tests
watch the commits on ``irq`` and pass them to the model, and each checks the
commit cycle against the due cycle and the bound, which PRBs are whitened and
which erased, and the counters. The results are those of a run of the file
at commit f1b00d5.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Test (``test_top_irc_hold.py``)
     - Checks
     - Result
   * - ``irc_hold_strobe_mid_packet``
     - slot strobe after tile beat 4 of PRB 7 of a 20-PRB IRC packet, then a
       late IRC packet that leaves the abandoned PRB inside the unit: PRBs 0
       to 6 whitened, the rest erased, two late packets, no dropped PRB
     - pass, not held
   * - ``irc_hold_strobe_after_prb``
     - slot strobe right after PRB 7's last tile beat, then a packet for slot
       1 whose start releases the abandoned PRB 8 as a dropped PRB
     - pass, held 58 cycles
   * - ``irc_hold_strobe_after_last_beat``
     - slot strobe right after the last beat of a 6-PRB packet: every PRB
       whitened, STATUS pending and deferred through the hold, a late packet
       offered from the due cycle taken the cycle after the commit
     - pass, held 58 cycles
   * - ``plain_packet_across_strobe``
     - a plain packet across the strobe: the commit exactly in the due cycle,
       beats taken in the cycles before and after it but not in it, the
       tiles after the cut erased
     - pass
   * - ``irc_hold_deferred_commit_held``
     - commit due at the end of symbol 13 with PRB 0 of an IRC packet whole:
       the commit held and PRB 0 alone whitened
     - pass, held 53 cycles
   * - ``irc_hold_deferred_commit_abandoned``
     - the same with PRB 0 taken in part: commit in the due cycle, PRB 0
       abandoned and every PRB erased
     - pass
   * - ``irc_hold_waiting_symbol0``
     - commit made due by a waiting symbol 0 and held, a late packet offered
       through the hold, symbol 0 and the late packet taken the cycle after
       the commit
     - pass, held 58 cycles
   * - ``irc_hold_second_slot_strobe``
     - a second slot strobe 20 cycles into the hold with the table armed
       again: one skipped slot, the commit in the second cycle after that
       strobe, every tile of the replacing table erased
     - pass
   * - ``irc_hold_second_strobe_late_packet``
     - the same with a late IRC packet offered from the first due cycle: its
       first beat is taken the cycle after the commit, so channel TREADY
       stays low through the capture cycle
     - pass
   * - ``irc_hold_statistics_page``
     - the page of slot 0 placed from the held commit, STATS_STATUS read
       where an unheld commit would place it
     - pass, held 58 cycles
   * - ``irc_retag_with_whole_prb_inside``
     - a SLOT_NEXT load of another number 4 cycles after a PRB is whole:
       neither store keeps it, a PRB written again for the new number is
       whitened
     - pass
   * - ``irc_hold_abandon_rest_written``
     - SLOT_NEXT loaded with the pending slot's number in the capture cycle
       and PRB 2 of a 6-PRB packet taken in part: the first table whitens
       PRBs 0 and 1, PRB 2 leaves dropped after its twelve tile beats, and
       the same table armed again whitens PRBs 3 to 5
     - pass, held 54 cycles
   * - ``irc_hold_second_strobe_same_number``
     - as ``irc_hold_second_slot_strobe`` with SLOT_NEXT loaded with the
       pending slot's number, so that the replacing capture's retag keeps
       it: commit in the second cycle after the second strobe, the held PRB
       not written
     - pass. Before a retag ended every claim of the covariance unit, the
       commit came 36 cycles late and the PRB was whitened
   * - ``irc_retag_same_number_splits_prb``
     - slot 1's table captured during symbol 13 of slot 0 and replaced, with
       the same number, in the middle of PRB 1 of a 4-PRB packet: PRB 0 is
       cleared, PRB 1 dropped, PRBs 2 and 3 whitened
     - pass
   * - ``irc_retag_same_number_at_prb_start``
     - the same capture placed where PRB 1 would start: no beat is taken in
       the capture cycle, PRB 0 is cleared and PRBs 1 to 3, whose beats all
       follow the retag, are whitened
     - pass
   * - ``irc_hold_prb_past_band``
     - a good PRB named 273 taken whole right before the strobe: the commit
       in the due cycle, since that PRB is not written
     - pass
   * - ``irc_hold_longest``
     - a one-PRB packet taken back to back whose last tile beat falls in the
       capture cycle: the longest hold of the channel store chapter, 62
       cycles, within the bound
     - pass, held 62 cycles
   * - ``test_model_hold_abandons_partly_taken_prb``,
       ``test_model_hold_late_irc_start_does_not_release_abandoned_prb``,
       ``test_model_plain_beats_around_due_cycle``
     - the model alone: an abandoned PRB released by the next packet but not
       by a late IRC packet, plain beats around the due cycle and a beat in
       it flagged
     - pass
   * - ``test_model_beat_inside_held_commit``,
       ``test_model_beat_after_held_commit``,
       ``test_model_commit_past_bound_or_missing``,
       ``test_model_symbol_before_observed_commit``
     - the model with observed commits: beats inside a held commit flagged,
       a beat after it and the statistics commit taken from it, a commit past
       the bound and a missing one flagged, symbol 0 before the commit
       flagged
     - pass
   * - ``test_model_second_strobe_replaces_held_table``,
       ``test_model_hold_second_strobe_replaces_held_table``
     - a second slot strobe before the observed commit replaces the held
       table and counts a skipped slot, a commit seen before it keeps the
       first table, and a commit held after the replacing capture is flagged
     - pass
   * - ``test_model_hold_replacing_commit_bounded_from_first_due``
     - the replacing table's commit one cycle past the bound counted from the
       replaced table's due cycle is flagged, on the bound it is not
     - pass
   * - ``test_model_hold_abandoned_prb_rest_not_late``
     - with SLOT_NEXT loaded with the pending slot's number, the abandoned
       PRB leaves dropped after its tile beats and PRBs 2 and 3 are written
       to the new write bank
     - pass
   * - ``test_model_hold_retag_same_number_ends_claim``
     - a replacing capture that retags with the same number ends the held
       PRB's claim, so its tiles are erased, and a commit still held after
       it is flagged
     - pass
   * - ``test_model_replacing_capture_same_number_drops_split_prb``
     - a replacing capture with the same number outside a hold clears the
       PRB taken before it and drops the PRB that it splits, and a beat taken
       in its capture cycle is flagged
     - pass
   * - ``test_model_slot_next_retag_clears_both_stores``
     - a SLOT_NEXT retag clears the tiles and entries of both stores
     - pass
   * - ``test_model_beat_in_slot_next_retag_cycle``
     - a beat taken in the cycle of a SLOT_NEXT retag is flagged, and one
       taken a cycle later is written for the new number
     - pass

Cover points
------------

Each cover point is reached by the named test and reported in its output.

- every modulation with 1, 2, 3 and 4 layers, and a tile of eight beats
  (``mixed_allocations_one_symbol``)
- layers and modulation changing between adjacent allocations in one symbol
  (``mixed_allocations_one_symbol``)
- DMRS symbol with data mode 0 and with data mode 1 (``dmrs_modes_backpressure``)
- partial last beat with every TKEEP width that the modes produce
  (``mixed_allocations_one_symbol``)
- erased tile from missing estimates and from an early end of a symbol
  (``framing_errors``, ``skipped_slot_uses_own_estimates``)
- slot strobe with a shadow write in the same cycle
  (``allocation_tables_and_commit``)
- commit deferred by a symbol 13 in progress (``symbol0_at_slot_start``)
- commit with the pending symbol 0 waiting at the port (``symbol0_at_slot_start``)
- slot skipped before a commit (``skipped_slot_uses_own_estimates``)
- channel beat held while tagged ahead of the write bank
  (``sink_stall_across_slot_boundary``)
- sink stalled until the output credit stops the RE stream
  (``sink_stall_across_slot_boundary``)
- reset in mid-symbol, in mid-packet and with an APB access in progress
  (``reset_mid_symbol_and_packet``, ``reset_release_window``)
- late input of cause 0 and of cause 1, each on its boundary cycle
  (``late_input_after_deadline``, ``late_input_overrun_next_strobe``)
- last beat exactly at its deadline and one cycle after it
  (``late_output_deadline_boundary``)
- two records of one cycle for the last free place of the event log
  (``event_log_overflow_and_drain``)
- a read of EVLOG_DATA3 in the cycle a record arrives, with one record and
  with a full log, and a loss in the cycle of a clear of bit 8
  (``event_log_read_meets_arrival``)
- reset with records in the event log (``event_log_reset_mid_traffic``)
- every record kind entering the log (``event_log_other_kinds``,
  ``late_output_long_stall``, ``late_input_after_deadline``)
- two and three records entering the log in one cycle
  (``event_log_records_in_one_cycle``)
- full event log (``event_log_overflow_and_drain``)
- page placed while the front page is unread, replaced waiting page, and
  a release and a read in the placement cycle (``stats_unread_pages_overrun``)
- statistics records of one allocation 8 cycles apart from the three lanes
  (``stats_three_lanes_forwarding``)
- statistics records accumulated in the set of each slot parity
  (``stats_two_slots_noise``)
- statistics record with a fully reversed permutation
  (``stats_reversed_columns``)
- page published (``stats_known_channels_sinr``)
- reset with partial statistics sums (``stats_reset_mid_slot``)
- last records of a slot accepted in the drain while the next slot's
  records arrive (``stats_back_to_back_slots``)
- erased tiles and an allocation without tiles on a statistics page
  (``stats_layers_and_erasures``)
- a dropped statistics record, a further drop of the slot already logged,
  and the STATS_DROPPED record entering the event log
  (``stats_dropped_records``)

Each point is a cover property of ``rtl/checkers/slv_cover_chk.sv``, with
two exceptions. The late-output boundary and the allocation without tiles on
a page are asserted by their tests only, because the due cycle of a beat and
the page contents are not visible at the unit boundaries. Forwarding between
two records of one statistics entry is not a point of this list. It cannot
occur in the full design, because the dispatcher issues tiles at least 8
cycles apart and the updates of a record take 4 cycles, so the statistics
unit test covers it. For the same reason the records of two lanes are never
dropped in one cycle in the full design, and the statistics unit test
``stats_dropped_records`` covers that case.

With the cover properties of the event log and the statistics unit, the
checker held 63 cover points, and every one was reached in the full suite at
commit 23b11cb (``make test-coverage`` through ``.ci/run``, then
``make coverage``). The three points of dropped records bring it to 66.

Coverage
--------

``make test-coverage`` runs the whole suite with Verilator's line and branch
coverage on, and every simulation writes its data into
``$(BUILD)/coverage/runs``. ``make coverage`` merges the data and counts the
lines and branches of ``rtl/`` (the checkers and the simulation models of the
macros are left out). It fails below 90% for either figure, on a run that left
no data, on a line of the merged file that it cannot parse and on an exclusion
without a reason or without a match. The exclusions are listed with their
reasons in ``dv/coverage/exclusions.csv``. The cover properties of
``rtl/checkers/slv_cover_chk.sv`` are counted in the same report, and a cover
point that no run reaches fails it, unless ``exclusions.csv`` lists it with
the reason that no test can reach it yet. Such an entry fails the report as
soon as a run reaches the point, so it leaves with the gap. No point is listed
at present. The points of the commit hold are reached by the hold tests:
``c_irc_commit_held`` by the eleven tests of ``test_top_irc_hold.py`` whose
commit is held, and ``c_irc_commit_abandon`` by ``irc_hold_strobe_mid_packet``,
``irc_hold_strobe_after_prb``, both ``irc_hold_deferred_commit`` tests and
``irc_hold_abandon_rest_written``. This was seen in the coverage data of
``test_top_irc_hold.py`` run alone with ``SLV_COVERAGE=1`` at commit f443ca5,
not in a run of the whole suite. CI runs the tests only once, with coverage on.

Results
-------

The whole suite was run by ``.ci/run`` from a clean clone with an empty home
folder at commit a3e9cae (the real-valued QR engine, tile latency 200), with
``NPROC=6`` on the shared 8-core machine, while a synthesis run used two more
cores. The run passed in 21 minutes 57 seconds. Lint passed, the tests with
coverage on gave 156 passed in 13 minutes 36 seconds, the structural check
passed, the 6 proofs of ``make formal`` passed, the mutants gave 38 killed,
rows 19 and 35 waived and rows 41 and 44 proved equivalent, and ``make
coverage`` gave 94.1% of lines and 96.3% of branches with all 67 cover points
reached. The longest tests were ``exact_latency_random_tiles`` (681 s), the
two four-symbol tests (418 and 414 s), the two lane tests (277 and 252 s),
``test_kbest`` (214 s) and ``test_qr.py`` (210 s with its build). An earlier
run at commit 955ea65, before the group role of the followers was registered
per row, passed as well, in 23 minutes 22 seconds with ``NPROC=5``. The last
run, at commit 283d372, after the schedule decode and the model's port packing
were shared, passed in 14 minutes 26 seconds on all 8 cores of the otherwise
idle machine, with 156 tests passed in 8 minutes 33 seconds, the same mutant
results, and 94.3% of lines and 96.2% of branches.

The lines that coverage counts as missed in the QR engine's files are all in
constant functions, which run only while the design is elaborated: 68 in
``slv_qr_lead.v``, 69 in ``slv_qr_front.v``, 47 in
``rtl/include/slv_qr_arith.vh``, 20 in ``slv_qr_tree.v``, 6 in
``slv_qr_carry.v`` and 3 each in ``slv_qr_cols.v`` and ``slv_qr_conv.v``. They
are not excluded, so the figures above count them as missed.

The tile latency was 200 cycles on every timed tile of every test. The first
APB, RE and channel transfers after reset complete on the fourth rising edge
after ``rst_n`` rises. Symbol 0 offered in the cycle after the slot strobe is
taken three cycles after the strobe, and symbol 13 offered one cycle after
slot strobe N+1 is taken at once and detected under slot N.

Known issues
------------

No test of the plain path fails or is marked as an expected failure.

``irc_accuracy_64qam`` and ``irc_accuracy_256qam`` are reported as expected
failures, and CI does not fail on them, only while the one failed check of
their run is the BER ratio of the point named in the Acceptance tests chapter,
section Known issues. That chapter gives the rule in section Interference
rejection, and the plain pytest tests of
``dv/tests/top/test_accept_irc_known_issue.py`` hold it against failure lists
of every kind and against each way in which a run can end.

The six top-level tests of ``test_top_irc.py`` passed on the RTL of the
development worktree before its first commit, five in one run and
``irc_statistics_against_model`` in a second run after its stimulus was
corrected, with 49 statistics reads equal to the model's. Its model tests
pass as well.

Only ``test_top_irc_hold.py`` passes the observed commits to the model. The
other top-level tests take the due cycle as the commit, so they keep the slot
strobes at least a few cycles away from IRC packets, and the acceptance tests
200 cycles, where no commit is held.

The check of a commit held without a whole PRB accepts any good PRB written
to the write bank since the last swap or retag, however long before the due
cycle, so it catches a hold with no such PRB but not one that lasts too long
after it.

Before the detection order, the smallest deadline margin of the four-symbol
run was 94 cycles in ``four_symbols_sink_80_percent`` and 96 in
``four_symbols_tight_deadlines``, with the same traffic. The cause is not
isolated. At the latency of 197 cycles the first test measured 92 cycles, and
at 200 cycles 90. Both tests pass, because they compare the log with the model
built from their own handshakes.

The noiseless single-layer allocation of ``stats_evm_noise_levels``
publishes an EVM of 6.0e-5 (NumPy 2.9e-5 on the sent points) and not 0,
because the QR engine scales y by the rounded constant c, so the test
compares that word with the model's.

The statistics model cannot place the records of erased tiles issued after
an early end of a symbol, so the statistics tests keep early ends away from
allocated tiles. No top-level test covers a clear of counter STATS_OVERRUN or
STATS_DROPPED, the saturation of STATS_DROPPED, drops from several lanes in
one cycle (the unit test does) or the publication number passing 65,535.

The STATUS ``pending`` and ``deferred`` bits are not modelled. The hold tests
check them around each commit against their own rule. The interrupt is
checked only for invalid descriptors and, in the hold tests, for the commit,
and the 32-bit counter wrap is not reached.

Mutants
-------

``dv/mutants/mutants.csv`` lists 48 deliberate test bugs: one-line faults in
the RTL, drawn with ``shuf`` by ``dv/mutants/draw_mutants.py`` from the
units' sources (three per unit in the first draw, half in control logic),
each with its old text, new text and the unit test that must catch it.
``make mutants`` applies each to a copy of ``rtl/`` and runs that test. A
build error or a wall-clock time-out does not count as a kill. The units
whose rows run are listed in ``dv/mutants/active_units.txt``.

In the run before the table's last changes, 24 were killed. Of the six that
survived, three (rows 22 to 24) only survived because the soft-output test
took its sources from a fixed path instead of the mutant's copy, and were
killed once that was corrected, row 22 by the new ``soft_zero_gain`` test.
Row 16 was killed by the new ``reset_clears_outputs`` QR test. Rows 10 and 19
were waived as equivalent in use.

In the ``make ci`` run from a clean clone, 25 rows were killed, rows 10 and 19
survived as waived, and rows 25 to 27 of the lane no longer matched their
lines after the lane gained its statistics output. Rows 25 and 27 were moved
to their new lines. Row 26 left the table, because the Z read it changed is
now a case on the vector number and its line is gone. A second draw (seed name
``mutant_draw_after_lane_refit``) added row 31 in the statistics unit and row
32 in the lane, so the table then held 31 rows, 16 of control logic and 15 of
the datapath. Rows 25, 27, 31 and 32 were then run alone and all four were
killed.

A third draw (seed name ``mutant_draw_event_log``) took only the lines of the
event log, selected with the draw's ``--line-pattern`` option: every line of
``slv_host_evlog.v`` and the event lines of the host interface, the ingest,
the output port and the timing controller, two per unit where a unit has both
kinds. It added rows 33 to 39, each with its unit's test, so the table holds
38 rows, 20 of control logic and 18 of the datapath. Rows 33 to 39 were run
alone. Six were killed, rows 33 and 38 by the bound checkers of the host
interface and the output unit. Row 35 survived and is waived as equivalent
in use, with its reason in the table.

Row 10 was then killed by the channel-store test ``idle_bus_values_ignored``,
which drives random TDATA, TUSER and TLAST in every cycle with TVALID low, with
the start-of-packet bit set in half of them. The fault loads the row hold
register from such an idle cycle between rows 0 and 1. Its waiver was removed
after the row was run alone, so rows 19 and 35 are the two waivers that
``run_mutants.py`` accepts.

The counter-hypotheses of the last two levels and the count of dropped
quality records moved the lines of rows 2, 3, 16, 17, 23, 24, 31, 33 and 34,
and each row now names its new line with unchanged text. No row's line was
removed. All 38 rows were then run with ``make mutants`` on five jobs: 36
were killed and rows 19 and 35 survived as waived. The new lines of the
K-best alternatives and of the drop count have no rows of their own, because
no draw has been made for them.

The real-valued sorted QR engine replaced the complex engine and its sort
unit, so the lines of rows 16 to 18 are gone (two lines of the former
``slv_qr.v`` and one of ``slv_qr_order.v``, which was removed). The three rows
left the table, and their ids are not used again.

A fourth draw (seed name ``mutant_draw_real_qr``) added rows 40 to 46 for the
new engine, all in the unit ``qr``. Each group of sources was drawn against
the fastest test that exercises it.

.. list-table:: Draw ``mutant_draw_real_qr``
   :header-rows: 1

   * - Sources in ``rtl/lane/``
     - Test in ``dv/tests/unit/``
     - Rows
   * - ``slv_qr.v``, ``slv_qr_out.v``
     - ``qr/test_qr.py``
     - 40, 41
   * - ``slv_qr_cols.v`` and ``rtl/include/slv_qr_arith.vh``
     - ``qr_cols/test_qr_cols.py``
     - 42, 43
   * - ``slv_qr_conv.v``
     - ``qr_cols/test_qr_conv.py``
     - 44
   * - ``slv_qr_lead.v``
     - ``qr_lead/test_qr_lead.py``
     - 45
   * - ``slv_qr_front.v``, ``slv_qr_front_dot.v``,
       ``slv_qr_front_pick.v``, ``slv_qr_front_scale.v``
     - ``qr_front/test_qr_front.py``
     - 46

The draw was made in two calls of ``draw_mutants.py``, with two rows per group
in the first call and one in the second. It gave three rows of control logic
and four of the datapath, because ``slv_qr_conv.v`` has no line that the draw
counts as control. The table now holds 42 rows, 22 of control logic and 20 of
the datapath.

Rows 40 to 46 were then run alone with ``run_mutants.py`` on three jobs and an
active-units file that lists only ``qr``, on the RTL with the followers
written as loops, while the test suite and a synthesis run shared the 8-core
machine. The run took 114 s, and row 43 was run again alone after its line
had moved (24 s). The other 35 rows were not run after the change, and their
lines still match the table.

.. list-table:: Run of rows 40 to 46
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Result
   * - 40
     - ``slv_qr.v:199``
     - ``qr_main_busy_q`` reset to 1
     - killed
   * - 41
     - ``slv_qr.v:326``
     - ``qr_tail_phase_q`` reset to all ones
     - proved equivalent
   * - 42
     - ``rtl/include/slv_qr_arith.vh:120``
     - the carry row of a disabled operand all ones
     - killed
   * - 43
     - ``slv_qr_cols.v:124``
     - ``cols_first_select`` on an unequal index
     - killed
   * - 44
     - ``slv_qr_conv.v:107``
     - ``conv_zero_q`` reset to all ones
     - proved equivalent
   * - 45
     - ``slv_qr_lead.v:207``
     - ``round_carry`` added to 2 instead of subtracted in the round term of
       a negated pair
     - killed
   * - 46
     - ``slv_qr_front.v:220``
     - ``entry_col`` counts down
     - killed

Row 40 starts the main control out of reset with step 0, which the step range
assertion of ``slv_qr_cols_chk.sv`` rejects in the first test. Row 42 now
lies in the arithmetic functions, which the followers and the conversion
units share, and row 43 in the loop form of the array.

Rows 41 and 44 are proved equivalent to the design with eqy.
``formal/mutants/prove_equivalent.py`` applies the row to a copy of ``rtl/``
and compares the copy with ``rtl/`` through ``mutant_41.eqy`` or
``mutant_44.eqy`` in the same folder. The harness
``slv_mutant_harness.v`` holds reset in the first cycle and leaves ``rst_n``
free afterwards, so every proof begins in reset. The comparison is two-valued
and uses the PDR engine of ABC, so a register without a reset starts at any
value and the result holds for any number of cycles. The units below the
mutated module are not read. Yosys first checks which logic the mutated
register reaches and then cuts the design down to that logic. If a check
fails, the proof stops with an error.

.. list-table:: Proofs of the equivalent mutants
   :header-rows: 1

   * - Row
     - Register
     - Reaches
     - Compared
     - Free inputs
     - Time
   * - 41
     - ``qr_tail_phase_q``
     - with ``qr_tail_run_q``, nine registers of the tail control
     - the seven of those nine that the rest of the engine reads, in every
       cycle
     - ``qr_handover``
     - 4 s
   * - 44
     - ``conv_zero_q``
     - the select of ``conv_lead``
     - ``conv_lead`` of the main and the tail array
     - ``total`` of every row
     - 10 s

Each configuration fails as it should on a variant with the reset value of
another register changed, on a harness without the first-cycle reset, and on
a variant in which the mutated register reaches further logic. The times are
those of ``prove_equivalent.py`` with two jobs on the 8-core machine at a load
of about three.

``make mutants`` runs the proof of a row whose note starts with
``proved equivalent:`` before its test. The row is reported as equivalent
(proved) only when the proof passes in that run, and is then not simulated.
Otherwise the row is simulated like any other, and it fails if it survives.

The equivalence checker of the team's flow refused the RTL of the design
and of the mutated copy, and compares only netlists, so these proofs run in
eqy.

Row 10 left the table when interference rejection renamed the write-side
handshake of the channel store (``cs_accept`` to ``cs_out_accept``), so its
line no longer exists. Row 47 holds the same fault on the renamed line. It
was written by hand from row 10 rather than drawn, and it joined CI with the
channel store's other rows.

A fifth draw (seed name ``mutant_draw_irc``) added rows 48 to 53 for
interference rejection, in one call of ``draw_mutants.py`` with two rows per
group of sources. The generated tables ``slv_irc_seed.v`` and
``slv_irc_sched.v`` were not drawn from. The whitening store is instantiated
only in ``slv_top.v``, so its rows name the top-level test. The draw gave
three rows of control logic and three of the datapath, and the table now holds
48 rows, 25 of control logic and 23 of the datapath.

.. list-table:: Draw ``mutant_draw_irc``
   :header-rows: 1

   * - Sources in ``rtl/front/``
     - Unit
     - Test in ``dv/tests/``
     - Rows
   * - ``slv_irc.v``, ``slv_irc_chol.v``, ``slv_irc_rsqrt.v``,
       ``slv_irc_wcol.v``
     - ``irc``
     - ``unit/irc/test_irc.py``
     - 48, 49
   * - ``slv_irc_whiten.v``
     - ``irc_whiten``
     - ``unit/irc_whiten/test_irc_whiten.py``
     - 50, 51
   * - ``slv_irc_store.v``
     - ``irc_whiten``
     - ``top/test_top_irc.py``
     - 52, 53

Rows 48 to 53 were run alone with ``run_mutants.py`` on two jobs and an
active-units file that lists ``irc`` and ``irc_whiten``, and took 250 s. On
the unmodified RTL the three tests pass, with 23 tests in ``test_irc.py``, 1
in ``test_irc_whiten.py`` and 14 in ``test_top_irc.py``.

.. list-table:: Run of rows 48 to 53
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Result
   * - 48
     - ``slv_irc_chol.v:531``
     - ``chol_cu_dvalid_s3`` reset to 1
     - survived
   * - 49
     - ``slv_irc.v:262``
     - a PRB's bad flag kept only while every later tile beat is wrong as
       well
     - killed by ``misplaced_covariance``
   * - 50
     - ``slv_irc_whiten.v:162``
     - the real part saturated from ``SAMPLE_MAX`` upward instead of above it
     - proved equivalent
   * - 51
     - ``slv_irc_whiten.v:50``
     - ``wh_valid_a`` reset to 1
     - killed by ``whiten_random``
   * - 52
     - ``slv_irc_store.v:71``
     - a swap clears the valid bits of the bank that it makes active
     - killed by ``irc_packet_ahead_and_late``
   * - 53
     - ``slv_irc_store.v:51``
     - ``ws_act_bank_q`` reset to 1
     - survived

Row 51 raises the output valid flag in the first cycle after reset, when the
bench expects none. Row 52 leaves the bank that the commit makes active
without valid entries, so the whitened tiles of the slot are erased.

Row 48 survived its test and is proved equivalent with eqy through
``mutant_48.eqy`` and the harness ``slv_irc_mutant_harness.v``. The faulty
reset value sets the flag of the diagonal update while reset is asserted and
until the first edge after it, so it can only subtract a stale term from one
entry of ``chol_diag_q`` at those edges. A start loads every entry of
``chol_diag_q`` in its first load cycle, at the second edge after reset at the
earliest, and the reciprocal square root takes a pivot only after the load.
The proof therefore compares the pivot reads and not the stored results, whose
y write passes through the two multipliers of the reciprocal square root and
did not finish within 600 s in an earlier attempt.

The harness compares three values of the two designs: the pivot read
(``rsqrt_in_pivot``) while the read flag ``chol_rs_valid_s0`` is set, the k
write with the same flag, and the floor flag ``chol_rs_floored`` in every
cycle. Its probes are left undriven and are connected to the unit's nets by
the proof script after flattening. The cut nets are the complex unit's stage
2 fields and diagonal term, ``chol_load_value_q``, ``chol_place_q``,
``chol_floor_q`` and the schedule outputs, and each becomes a free input
shared by the two designs. Before the proof, the script checks by structure
that the comparison covers every path of the flag:

* With the k value, the floor flag and the first stage of y
  (``rsqrt_x_s1``) cut, the flag reaches no stored result, no cut net and no
  output.
* The k write and the y write are the only writes of ``chol_k_q`` and
  ``chol_y_q``, and their enables are exactly ``chol_rs_valid_s0`` and
  ``rsqrt_valid_s5``. The script checks this on a copy of the design whose
  enables are reduced to gates, and then drops the copy.
* The k value reaches only ``chol_k_q`` and the first stage of y, and the
  floor flag only its register.
* The first stage of y is loaded from the pivot and ``chol_floor_q`` alone,
  and its flag ``rsqrt_valid_s1`` directly from the read flag.
* Each later stage of y is a register without reset or enable that is loaded
  only from the stage before it and feeds only the next one. The y write
  takes only the last stage, ``rsqrt_valid_s5`` and ``rsqrt_row_s5``, and the
  flags from ``rsqrt_valid_s1`` to ``rsqrt_valid_s5`` form a chain of
  registers reset to 0, each loaded directly from the one before.

Together these give equivalence for the same power-up state. The two designs
differ only in the flag, in ``chol_diag_q`` and in stage values that carry no
set flag. A y write carries a function of the pivot read five cycles earlier,
when the read flag was set, so the y writes agree when the compared pivot
reads agree, and the rest of the unit reads the flag only through the stored
results and the floor flag. The proof itself starts every register without a
reset at an independent value in each design.

``formal/mutants/planted_48.csv`` lists six planted variants, and
``prove_equivalent.py`` runs every one after the proof. A variant changes one
line of both designs or of the mutated one alone, and the row counts as proved
only when each variant makes the proof fail in the way listed. The times are
from a run with two jobs on the 8-core machine at a load of about 15.

.. list-table:: Proof of row 48 and its planted variants
   :header-rows: 1

   * - Run
     - Change
     - Designs
     - Result
     - Time (s)
   * - proof
     - the row's fault alone
     - mutated only
     - proved, three partitions
     - 31
   * - ``diagonal_not_placed``
     - the load skips entry 0 of ``chol_diag_q``
     - both
     - difference found
     - 11
   * - ``flag_held``
     - the flag holds itself, so the faulty reset value stays set
     - mutated only
     - difference found
     - 22
   * - ``floor_reads_flag``
     - the floor flag register also takes the flag
     - mutated only
     - stopped by the fan-out check
     - 2
   * - ``seed_held``
     - the third stage of the seed holds its value without the valid flag
     - both
     - stopped by the pipeline check
     - 2
   * - ``valid_inverted``
     - the third valid flag takes the inverse of the second
     - both
     - stopped by the valid chain check
     - 2
   * - ``k_written_while_running``
     - the k write enabled by ``chol_run`` instead of the read flag
     - both
     - stopped by the write enable check
     - 1

The first variant also fails for designs that differ in nothing but the
power-up contents of the unloaded entry, so ``flag_held`` is the one that
shows a difference caused by the flag itself.

Row 50 is proved with eqy through ``mutant_50.eqy``. The changed line lies in
combinational logic that reaches ``wh_out_y`` alone, through no register,
which the script checks. The proof turns every register into an input and an
output (``expose -evert-dff``) and compares ``wh_out_y`` for every state and
input, because a change in combinational logic is equivalent when the next
state and the outputs agree for every state. It takes 8 s and fails as it
should with the bound lowered to ``SAMPLE_MAX - 1``.

Row 53 set the whitening store's own bank register to 1 at reset, so the
store's writes, clears and swaps followed the other bank from reset on. No
test caught it, and it was neither killed nor proved. The whitening store now
takes its bank roles from the channel store's bank state (``ws_act_bank`` and
``ws_wr_bank``) and has no bank register of its own. The line of row 53 is
gone, and the line of row 52 now compares the bank index with
``ws_act_bank`` instead of the removed register, so its text is gone as well.
Both rows left the table. ``dv/mutants/retired_ids.txt`` lists their ids
with those of rows 10, 16, 17, 18 and 26, and the draw gives no listed id
again. The same change moved the lines of rows 11 and 47 in the channel store
and of row 49 in the covariance unit, and each row now names its new line
with unchanged text.

A sixth draw (seed name ``mutant_draw_irc_bank``) restored the two rows, in
one call of ``draw_mutants.py`` with one row per group of sources. It gave
one row of control logic and one of the datapath, so the table again holds 48
rows, 25 of control logic and 23 of the datapath. The table was committed
before the rows were run.

.. list-table:: Draw ``mutant_draw_irc_bank``
   :header-rows: 1

   * - Sources in ``rtl/front/``
     - Unit
     - Test in ``dv/tests/``
     - Row
   * - ``slv_irc.v``, ``slv_irc_chol.v``, ``slv_irc_rsqrt.v``,
       ``slv_irc_wcol.v``
     - ``irc``
     - ``unit/irc/test_irc.py``
     - 54
   * - ``slv_irc_store.v``
     - ``irc_whiten``
     - ``top/test_top_irc.py``
     - 55

Every row of ``irc`` and ``irc_whiten`` was then run with
``run_mutants.py --only 48,49,50,51,54,55`` on three jobs, while other jobs
kept the 8-core machine at a load of about 15. The run took 133 s, and the
six rows took 242 s between them, as listed below. After the last planted
variant of row 48 was added, the six rows were run again through an
active-units file that lists only the two units, the path that ``make
mutants`` takes, with the compiler cache filled. That run passed in 105 s,
with 81 s for row 48, 86 s for row 55 and 216 s for the six rows. Rows 11 and 47, whose lines had moved, were
run the same way on two jobs and were both killed, by ``retag_and_swap_clear``
and ``idle_bus_values_ignored``, in 18 s.

.. list-table:: Run of the rows of interference rejection
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Result
     - Time (s)
   * - 48
     - ``slv_irc_chol.v:521``
     - ``chol_cu_dvalid_s3`` reset to 1
     - proved equivalent, with its planted variants
     - 73
   * - 49
     - ``slv_irc.v:265``
     - a PRB's bad flag kept only while every later tile beat is wrong as
       well
     - killed by ``misplaced_covariance``
     - 22
   * - 50
     - ``slv_irc_whiten.v:162``
     - the real part saturated from ``SAMPLE_MAX`` upward instead of above it
     - proved equivalent
     - 10
   * - 51
     - ``slv_irc_whiten.v:50``
     - ``wh_valid_a`` reset to 1
     - killed by ``whiten_random``
     - 5
   * - 54
     - ``slv_irc.v:296``
     - the PRB overrun flag set at every PRB step but the last
     - killed by ``plain_packets_pass``
     - 21
   * - 55
     - ``slv_irc_store.v:66``
     - valid bits written and cleared in the active bank instead of the write
       bank
     - killed by ``irc_packet_ahead_and_late``
     - 111

Row 54 is caught by the assertion ``a_clear_range`` of ``slv_irc_chk.sv``
and row 55 by ``a_valid_rise`` of ``slv_irc_store_chk.sv``. Every row of
``irc`` and ``irc_whiten`` is now killed or proved, so both units are listed
in ``active_units.txt`` and their rows run in ``make mutants``. Of the 48
rows, 4 are proved equivalent (41, 44, 48 and 50), 2 are waived (19 and 35)
and 42 are killed in their last runs. After the merge of the shared bank
state, only the rows named above were run. Row 55 is the only row with a top-level test, and its build is
most of its time. On 8 jobs the six rows add about 30 s of wall time to
``make mutants`` if they fill free cores, and up to 111 s if row 55 starts
last. Neither figure was measured in a whole run of ``make mutants``.

The drain of a dropped PRB and the shared include of the factorization moved
the lines of rows 48, 49 and 54. Each row names its new line with unchanged
text, ``slv_irc_chol.v:515``, ``slv_irc.v:265`` and ``slv_irc.v:296``, and
no row lost its line. The six planted variants of row 48 name their new lines
as well. Their line numbers had already stopped matching their text when the
wider scale window of the factorization was merged, which was found by
reading the files. The proof was not run on that version. The harness
``slv_irc_mutant_harness.v`` now takes the widths of the k and pivot probes
from ``slv_irc.vh``.

``prove_equivalent.py 48`` with two jobs then proved row 48 in 17 s with three
partitions, and every planted variant failed as listed: ``diagonal_not_placed``
and ``flag_held`` with a difference found in 5 s and 15 s, and the other four
stopped by their checks in 1 s each. ``run_mutants.py --only 48,49,54`` on two
jobs took 44 s.

.. list-table:: Run of rows 48, 49 and 54 after the lines moved
   :header-rows: 1

   * - Row
     - Line
     - Result
     - Time (s)
   * - 48
     - ``slv_irc_chol.v:515``
     - proved equivalent, with its planted variants
     - 44
   * - 49
     - ``slv_irc.v:265``
     - killed by ``misplaced_covariance``, through ``a_good_started`` of
       ``slv_irc_chk.sv``
     - 16
   * - 54
     - ``slv_irc.v:296``
     - killed by ``plain_packets_pass``, through ``a_clear_range``
     - 16

The context queue and the vector feed of the lane moved from ``slv_lane.v``
into ``slv_lane_ctx.v``, so rows 25, 27 and 32 name their new lines with
unchanged text. ``run_mutants.py --only 25,27,32`` on two jobs took 102 s, and
each row was killed in ``lane_random_tiles`` by the lane checker, which is now
bound into ``slv_lane_ctx``.

.. list-table:: Run of rows 25, 27 and 32 after the move
   :header-rows: 1

   * - Row
     - Line
     - Result
     - Time (s)
   * - 25
     - ``slv_lane_ctx.v:215``
     - killed through ``a_search_spacing``
     - 53
   * - 27
     - ``slv_lane_ctx.v:151``
     - killed through ``a_soft_perm``
     - 54
   * - 32
     - ``slv_lane_ctx.v:214``
     - killed through ``a_window_time``
     - 49

Formal proofs
-------------

The dispatcher and the output unit are proved together with SymbiYosys in the
harness ``formal/slv_flow_harness.sv``. It builds them with a 16-beat FIFO, a
4-entry side queue and schedule queue, and a lane latency of two cycles
(``LLR_LAT_OVERRIDE``), and leaves the lanes out. The output unit takes each
vector at its scheduled cycle and never reads the lanes' valid flags, so a
lane contributes nothing but its fixed latency. Descriptors, offers,
``port_en`` and TREADY are free inputs in every cycle, so the sink is
arbitrary. The ingest is assumed to offer no tile without valid vectors and
none with more than four layers. Reset is asserted in the first cycle only.

The harness keeps a record of the tiles in flight, one entry per side-queue
credit, with the beat count from its own formula, the TLAST flag, the lane and
the age since issue. A tile's issue number modulo 8 is carried in the low RNTI
bits, which tells apart the four tiles that can be in flight. Counters follow
the tiles started on a lane, merged (side-queue entry written), fully written
into the FIFO and fully sent, and the beat within the tile being written and
the tile being sent. With a two-cycle lane, the last beat of a tile is written
at age 38 (``SLV_LANE_IN_LAT + LLR_LAT + 33``), 189 cycles at full size.

Every proof is unbounded, so it covers any number of tiles, any stall of the
sink and the whole credit loop, from issue through the fixed latency and any
time in the FIFO to the return. The lemma proof shows by induction that every
pipeline stage, queue entry, pointer, credit and read-side register agrees
with the record in every reachable state. The property proofs assume these
invariants in every cycle and prove their own properties by induction. This
is sound because the lemma proof assumes none of the properties, and
``formal/run_formal.py`` skips the property proofs and fails when the lemma
proof does not pass. The depth of a property proof is the number of cycles
over which induction runs. The loss proof needs four because its progress
property looks three cycles back.

.. list-table:: Proofs (``make formal``)
   :header-rows: 1
   :widths: 10 56 16 8 10

   * - Proof
     - Property
     - Mode, depth
     - Result
     - Time (s)
   * - ``lemmas``
     - the invariants above, among them that the beat credit equals the FIFO
       depth less the beats of the tiles in flight plus the beats of the
       oldest tile already sent, and the side credit the depth less the tiles
       in flight
     - induction, 1
     - pass
     - 66 (66)
   * - ``order``
     - every lane start carries the oldest tile not yet started, exactly
       ``SLV_LANE_IN_LAT`` after its issue and on the round-robin lane, no lane
       takes a tile within ``SLV_LANE_PERIOD`` cycles of its previous one,
       every side-queue write carries the oldest tile not yet merged, and every
       beat with TVALID belongs to the oldest tile not yet sent
     - induction, 1
     - pass
     - 5 (5)
   * - ``latency``
     - the FIFO is written exactly in the cycles in which a beat is due, beat
       ``j`` of a tile of ``B`` beats at age ``39 - B + j``, so the window ends
       at the fixed latency, and no two tiles are in the window stage at once
     - induction, 1
     - pass
     - 5 (5)
   * - ``credit``
     - the FIFO, side queue and schedule queue never hold more than their
       depth and are never written when full, and both credits stay within
       range
     - induction, 1
     - pass
     - 5 (5)
   * - ``loss``
     - every handshake takes a written beat of the oldest tile not yet sent,
       TLAST and ``out_tile_ret`` come with exactly the tile's last beat,
       ``out_beat_ret`` with every handshake, and a beat written into the FIFO
       is in the output register three cycles later
     - induction, 4
     - pass
     - 6 (6)
   * - ``cover``
     - reachable from reset: an issue held by the beat credit alone, the skid
       register in use while TREADY is low, a handshake on the LLR port
     - cover, 40
     - pass
     - 156 (154)

The times are the wall-clock times of one ``make formal`` run, 4 minutes 4
seconds in all, on the shared 8-core machine while other jobs were running,
with the processor time in parentheses. ``formal/run_formal.py`` prints one
line per proof with its mode, depth, result and times, gives each proof 300
seconds, and exits with an error on any result other than a pass. With a
one-line fault in a copy of the RTL, a beat dropped by the skid register or
the beat credit returned twice, the lemma proof no longer closes and the run
fails (``run_formal.py --rtl`` points it at the copy).

The proofs hold for the sizes of the harness only. The full-size FIFO in
register-file macros, TDATA, TKEEP and a reset in mid-traffic are not in the
proofs and are left to simulation.

The same properties are written as concurrent assertions at full size in
``rtl/checkers/slv_flow_chk.sv``, which is bound to ``slv_top`` in every
top-level simulation. The faults that make each of them fail, in a testbench
of the two units run by ``python3 formal/run_flow_faults.py``, are listed in
Output unit, section Formal proofs.

Netlist test
------------

``make gatesim`` simulates the synthesized netlist of ``slv_top`` in four
states on the ASAP7 cell models, without timing and from X. By default it
takes the flat netlist of ``make synth``. ``make gatesim-synth`` writes a
lighter netlist, synthesized with the settings of ``make synth`` but with
``slv_lane`` kept as a module of its own, built once, so that the three lanes
are instances of one module. It is simulated with ``GATESIM_NETLIST`` set to
its path. Nothing in the testbenches or the cell models gives a register an
initial value, so every register that no reset reaches starts at X. The same
steps run on the RTL first. The commands and options are given in Tools,
section Gate-level simulation.

The reset check holds ``rst_n`` low for eight cycles with every input idle.
For 400 cycles from the release, the control outputs (``s_re_tready``,
``s_ch_tready``, ``m_llr_tvalid``, TKEEP, TLAST, PREADY, PSLVERR and ``irq``)
must never be X or Z, TUSER must be known on every beat, the ports must stay
closed until the fourth rising edge, and the idle design must then hold PREADY
high with no beat and no interrupt.

The top-level tests reach the design through VPI, under which the simulator
takes about ten times the memory of the same design under a plain testbench.
Scaled from the 17.8 GB that the flat netlist of the former QR engine (2.3
million cells) took, the present netlist would need about 41 GB, more than the
24 GB of the machine. The three tests of ``dv/tests/gate/gate_top_tiles.py``
are therefore recorded on the RTL and replayed on the netlist by
``dv/tests/gate/slv_gate_replay_tb.sv``. The recording is an ordinary run of
the test, whose scoreboard checks the RTL against the model. It writes every
input at time 0, after the power-on reset and at every falling edge. Once the
scoreboard has passed, it writes the model's predictions: each LLR beat with
its cycle, TKEEP, TLAST, TUSER and LLR bytes, the cycles of the RE, channel
and APB transfers that the model was given, and the model's value of each of
the eight counters with the cycle of its read. The replay applies the inputs
at their times and checks the following 1 ps before every rising edge:

- Every offered RE beat, channel beat and APB access completes in exactly the
  cycles that the model was given, so the model's predictions hold for the
  netlist.
- TVALID is known from the first cycle in which a port may complete a
  transfer.
- Each LLR beat equals the next prediction in its cycle, TKEEP, TLAST, TUSER
  and every predicted LLR byte.
- Each counter read returns the model's value.

At the end, the numbers of beats and counter reads must equal the predicted
ones. Any error makes the replay exit with a failure. The expected values come
from the model, and the RTL run supplies only the stimulus, whose transfer
cycles are also the model's input. The sink is always ready in the three tests, so
the replay does not cover a stalled LLR stream.

The flat netlist was synthesized by ``make synth NPROC=4`` at commit 94bc625,
and ``make gatesim`` was run on it at the same commit. The lighter netlist was
synthesized from the RTL of commit 1f52826 and simulated at f597913, before
the interference rejection test was added. The times are wall times on the
shared 8-core machine, with two simulation threads. The netlist is built by
the first step and taken from the build cache by the later ones.

.. list-table:: Netlist test
   :header-rows: 1
   :widths: 30 40 12 18

   * - Run
     - Result
     - Wall time
     - Peak memory
   * - ``make synth NPROC=4``
     - 5,237,104 cells, 512,005 registers, +2.4 ps by the layout estimate
     - 14 min 30 s
     - 17.0 GB
   * - reset check
     - pass, 400 cycles checked
     - 22 s
     - 7.7 GB
   * - ``one_prb_short_symbol`` replayed
     - pass, 525 cycles, 24 of 24 beats with 384 LLR values, 49 offered
       transfers, 8 counter reads, 0 errors
     - 29 s
     - 7.8 GB
   * - ``one_allocation_one_symbol`` replayed
     - pass, 3,798 cycles, 48 of 48 beats with 768 LLR values, 3,353
       offered transfers, 8 counter reads, 0 errors
     - 60 s
     - 8.9 GB
   * - ``two_prb_irc_short_symbol`` replayed
     - pass, 745 cycles, 30 of 30 beats with 432 LLR values, 161 offered
       transfers, 11 counter reads, 0 errors
     - 39 s
     - 8.7 GB
   * - ``make gatesim`` whole (RTL, then netlist)
     - pass
     - 3 min 26 s
     - 8.9 GB
   * - ``make gatesim-synth NPROC=2``
     - 5,067,196 cells, 504,446 registers
     - 11 min 58 s
     - 4.8 GB
   * - reset check
     - pass, 400 cycles checked
     - 44 s
     - 5.9 GB
   * - ``one_prb_short_symbol`` replayed
     - pass, the same counts
     - 86 s
     - 6.1 GB
   * - ``one_allocation_one_symbol`` replayed
     - pass, the same counts
     - 72 s
     - 4.7 GB
   * - ``make gatesim`` whole (RTL, then netlist)
     - pass
     - 5 min 2 s
     - 6.1 GB

The row of ``make gatesim-synth`` is of its command, run before the target was
added. The target itself wrote the same netlist, byte for byte, in 9 min 5 s
and 5.1 GB. In the run at 94bc625 each recording on the RTL passed against the
model in 4 to 8 s and 0.8 GB, and on the RTL the three replays and the two
tests through VPI passed as well. The synthesis with the lane kept does not
time the paths across the lane's ports, so its slack is no timing figure of
the design.

In a copy of the lighter netlist with the D input of bit 7 of the soft-output
unit's LLR register tied high in the lane module, the short replay failed with
four wrong LLR bytes. The same fault on bit 0 was not seen by the test.

Before the real-valued QR engine, the short test ran through VPI on the flat
netlists of ``make synth``: at commit eae4b94 (2,291,693 cells) in 889 s with
a peak of 17.8 GB, and at 62cef9c in 906 s.

Continuous integration
----------------------

CI runs ``.ci/run`` in a fresh clone. It installs the packages of
``dv/requirements.txt`` and ccache, checks the tools with ``make
tools-check`` and runs ``make ci``, which runs lint, the tests with coverage
(``make test-coverage``), the structural check (``make elab``), the proofs,
the mutants and the coverage report, in that order. Every stage takes its
parallelism from the cores that the process may run on, as ``nproc`` and
``os.sched_getaffinity`` count them, so the same commands serve a 2-core and
an 8-core machine.

The tests run in one pytest session with one worker per core. The session
starts the top-level build in the background when it includes
``tests/top``, so that the top level compiles while the unit tests run. Every
top-level test waits on the build's lock and then runs on the shared build in
``$(BUILD)/sim/top``, which is rebuilt only when a source or a build option
changes. Workers take one test at a time, in the order of ``LONGEST_FIRST`` in
``dv/conftest.py``. That list holds the longest tests, longest first. The
session's summary gives the time of the top-level build.

Every Verilator build compiles the code that Verilator marks as hot at -O1
instead of its default -Os. Cold code stays at -O0 and the runtime library at
-Os. The lane's evaluation functions reach 14,000 to 19,000 lines each, and
one of them took 199 s of processor time at -Os against 35 s at -O1. The
simulations run slower at -O1, by about 20% in the output unit test and 30% in
the QR unit test (means of three runs each), which costs far less than the
compile time saved on the lane and the top level.

Tests see only the signals of the module under test (``--public-depth 1``),
and the K-best and soft-output unit tests, which probe their sub-modules, see
one level further. Verilator keeps every public signal as a variable of its
own. With two levels public in every build, the top level held 623 MB of
generated C++ and a 46 MB class header, whose precompiled header alone took
more than 8 minutes. With one level the same RTL gives 215 MB and a 5 MB
header, and the top level is verilated in about 2 minutes and compiled in 2
minutes on 8 cores. The followers of the QR engine are written as loops
(Sorted QR engine chapter, section Followers), so their code is generated once
per array.

Builds go through ccache when it is installed, with the cache in
``$(BUILD)/ccache``. The mutants run one row per core, each build with two
compile jobs. They start one row of each unit before the second row of any
unit, the longest units first, so the later rows of a unit take most of their
objects from the cache. The cover task of the proofs runs beside the lemma
proof, and the property proofs start once the lemmas have passed.

``.ci/run`` was run from a clean clone with an empty HOME and ``CI=true``
after the layout units of the QR engine and the interference rejection joined
the design, and again, without ``CI=true``, which nothing in the project
reads, at the closure of interference rejection. Other jobs
ran on the machine during the first. In the run at ``c861e0f`` the mutants
took 305 s for 48 rows on 8 jobs (42 killed, 2 waived, 4 proved), and the
coverage report found 96.5% of lines, 96.8% of branches and all 77 cover
points.

.. list-table:: Runs of ``.ci/run``
   :header-rows: 1

   * - Commit
     - Cores
     - Whole run
     - Tests with coverage
     - Top-level build
     - Proofs
   * - ``9323ffd``, before interference rejection
     - 2 (``taskset``)
     - 37 min 30 s, passed
     - 25 min 56 s, 156 passed
     - 639 s
     - about 2 min
   * - ``d3c2cb8``, with interference rejection
     - 8
     - 10 min 55 s, passed
     - 7 min 6 s, 199 passed and 2 expected failures
     - 146 s
     - about 1.5 min
   * - ``c861e0f``, with the bounded commit hold and the mutant rows of
       interference rejection
     - 8
     - 14 min 33 s, passed
     - 7 min 41 s, 296 passed and 2 expected failures
     - 132 s
     - about 1 min
   * - ``c861e0f``, the same
     - 2 (``taskset``)
     - 42 min 48 s, passed
     - 29 min 14 s, 296 passed and 2 expected failures
     - 515 s
     - about 2 min
   * - ``208185f``, with the allocation order rule, the restored acceptance
       checks and the per-pin reset check of the layouts
     - 8
     - 15 min 47 s, passed
     - 8 min 20 s, 353 passed and 2 expected failures
     - 145 s
     - about 1.5 min
   * - ``66105ec``, the same RTL and tests
     - 2 (``taskset``)
     - 40 min 58 s, passed
     - 27 min 42 s, 353 passed and 2 expected failures
     - 499 s
     - about 1.5 min
   * - ``b9f375a``, with the lane's context unit and the layout of every
       block whole
     - 8
     - 21 min 38 s, passed
     - 11 min 44 s, 353 passed and 2 expected failures
     - 208 s
     - not timed

In the run on two cores at ``9323ffd``, lint took about 1 minute, the
structural check and the mutants about 8 minutes together and the coverage
report less than a minute. In the run on two cores at ``c861e0f`` the mutants
took 701 s for 48 rows on 2 jobs. The two-core runs used two cores of the
8-core machine under ``taskset``, the second and third while the other six
cores were idle. In the runs at ``208185f``, ``66105ec`` and ``b9f375a`` the mutants gave 42
killed, 2 waived and 4 proved, and the coverage report 96.5% of lines, 96.8%
of branches and all 77 cover points. The two expected failures are the
accuracy points of interference rejection listed in the README's known
issues.

The run of section Results, the former latest, took 21 minutes 57 seconds with
``NPROC=6`` on the shared 8-core machine. ``.ci/run`` was also run whole on
two cores at commit 8434b06, from a clean clone with an empty HOME and
``CI=true``, under ``taskset`` on two cores of the 8-core machine while its
other cores were idle. It passed in 56 minutes 16 seconds, with the tests with
coverage on in 41 minutes 24 seconds and the same results as the run of
section Results. The stage times below are older, from the former complex QR
engine. The stages were measured on the shared 8-core machine, each restricted
to the cores given with ``taskset`` while other jobs were running. The tests
were measured in three parts. The unit tests and the top-level build ran at
the same time on two cores each, and the top-level tests followed on the
finished build.

.. list-table:: Stage times
   :header-rows: 1
   :widths: 34 10 14 14 14

   * - Stage (make target)
     - Cores
     - Load average
     - Wall time
     - Processor time
   * - ``lint``
     - 2
     - 40
     - 157 s
     - 28 s
   * - ``test-coverage``, unit tests
     - 2
     - 26 to 3
     - 26 min 8 s
     - 28 min 29 s
   * - ``test-coverage``, top-level build
     - 2
     - 26 to 7
     - 27 min 0 s
     - 20 min 14 s
   * - ``test-coverage``, top-level tests
     - 4
     - 5 to 7
     - 11 min 17 s
     - 42 min 3 s
   * - ``elab``
     - 2
     - 40
     - 10 s
     - 2 s
   * - ``formal``
     - 2
     - 30
     - 174 s
     - 250 s
   * - ``mutants``
     - 4
     - 7 to 11
     - 6 min 26 s
     - 23 min 9 s
   * - ``coverage``
     - 1
     - 10
     - 6 s
     - 5 s

The three parts of ``test-coverage`` take 91 minutes of processor time.
On 8 cores the stage is bound by the top-level build followed by
``exact_latency_random_tiles`` (480 s), about 15 minutes, and ``make ci``
takes about 25 minutes. On 8 cores the run at commit dc6c835 (Results) took
1,298 seconds up to the mutants, which take about 400 seconds more.

``.ci/run`` was also run whole on two cores, from a clean clone of commit
021f1a5 with an empty HOME and ``CI=true``, under ``taskset`` on two cores of
the 8-core machine. Other jobs ran on the other six cores, and in the first
17 minutes they could also be scheduled on the two cores of the run, so the
figures are upper bounds for an idle 2-core machine. The run passed.

.. list-table:: Stage times of ``.ci/run`` on two cores
   :header-rows: 1

   * - Stage
     - Wall time
   * - package installation and tool check
     - 33 s
   * - ``lint``
     - 30 s
   * - ``test-coverage`` (156 passed, 1 expected failure)
     - 47 min 23 s
   * - ``elab``
     - 1 s
   * - ``formal`` (6 of 6)
     - 159 s
   * - ``mutants`` (36 killed, 2 waived)
     - 13 min 1 s
   * - ``coverage``
     - 4 s
   * - whole run
     - 64 min 11 s

The longest tests on two cores were the two lane builds (``test_lane`` and
``test_lane_quality``, 16 minutes each, running side by side) and
``exact_latency_random_tiles`` (13 minutes). The top-level tests added
since (the three LLR quality tests, the counter-hypothesis test and the two
statistics drop tests) took about 6 minutes of test time together in a
4-worker run on the loaded 8-core machine, so the 2-core run is expected to
stay under 80 minutes of the 120 that CI allows. That figure was not
measured.
