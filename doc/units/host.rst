Host interface
==============

``slv_host`` is the APB4 slave of the block. It holds the control registers,
the event counters, the interrupt status, the event log and the three
allocation tables (shadow, pending and active, 16 entries each in flops). The
register map and the rules for accesses that meet other activity are given in
the interface document, section Registers. The allocation tables and their
validation live in the submodule ``slv_host_tables``, and the event log in
``slv_host_evlog``. The statistics page is held by the statistics unit and
read through this block.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``slv_host``
     - registered address decode, PSLVERR, read data multiplexer, ALLOC_COUNT,
       ARM, SLOT_NEXT load pulse, IN_DEADLINE, IRQ_STATUS, IRQ_MASK, ``irq``,
       thirteen 32-bit counters, alignment of the event records, EVLOG_STATUS,
       STATS_STATUS and STATS_ACK
   * - ``slv_host_tables``
     - shadow, pending and active tables, descriptor word packing, validation,
       invalid and valid entry counts
   * - ``slv_host_evlog``
     - 16 event records in flops, the write of several records per cycle, the
       removal of the oldest and the full and lost rules

Entries are stored in the table entry format of ``slv_alloc.vh``. The shadow
keeps only the descriptor fields. The pending and active entries add the valid
bit, and an entry that is not valid is held at all zeros.

Validation
----------

A commit can follow its capture by one cycle, so validation is done in the
capture cycle on the shadow table, which is exactly what is being copied. For
each listed entry the field checks are one 10-bit addition and one comparison
deep. The order check compares the start PRB with the end of every earlier
entry at once and ANDs the results, which equals a comparison with the largest
of those ends (register map, section Capture and commit) without a chain along
the table. The pass bits are stored
with the pending table, and the counts of failing and passing entries are
formed by a 16-input adder in the same cycle and stored too. The commit then
only selects entries, adds the stored failing count to counter INVALID_DESC and
copies the passing count into STATUS.

Address decode
--------------

The address is decoded in every cycle in which PSEL is high and no access
completes, which is the setup cycle and any access cycle held by a low PREADY.
The decode is a one-hot select of 19 register groups and the word index
``PADDR[9:2]``, both registered. The access cycle then only selects, by the
registered decode, among values of the current register state, so a read still
returns the state before the edge that completes it, and PSLVERR is formed
from the registered decode, PWRITE and, for ALLOC_COUNT, PWDATA. The table word
multiplexer (16 entries by 4 words of three tables) is addressed by the
registered word index. A setup cycle directly after an access cycle decodes the
next address in the cycle after the completion, and the decode register is
reset, so an access that follows reset is decoded in its own setup cycle or in
the held access cycle before PREADY rises. PRDATA is 0 outside a read access
cycle.

Event records
-------------

Every logged kind reaches the host as a one-cycle pulse with the record fields
beside it. Late input arrives 3 cycles after its condition (``SLV_EV_LI_LAT``)
and every other kind 1 cycle after it (``SLV_EV_LAT``). The pulses and fields
of the other kinds pass two more registers, and ``time_count`` passes three,
so all records of one condition cycle reach the log in the same cycle, 3 cycles
after the condition (``SLV_EVLOG_LAT``), with ``time_count`` of the condition
cycle as their stamp. The counters and interrupt bits are fed by the pulses as
they arrive, so counters 8 and 9 and IRQ_STATUS bits 6 and 7 change at the
edge that ends the cycle 3 (late input) or 1 (late output) cycles after the
condition. Counter STATS_DROPPED and IRQ_STATUS bit STATS_DROPPED change at
the edge that ends the cycle after the dropped record's arrival.

Counter STATS_DROPPED adds the number on ``st_ev_drop`` (0 to 3) and holds at
``0xFFFFFFFF`` instead of wrapping. Its adder keeps the carry, which selects
all ones. The other fifteen counters wrap.

.. list-table::
   :header-rows: 1

   * - Kind
     - Source
     - Fields from
   * - LATE_INPUT
     - ``ing_ev_late_input``
     - ``ing_ev_li_cause``, ``ing_ev_li_sym``, ``ing_ev_li_slot``
   * - LATE_OUTPUT
     - ``out_ev_late_output``
     - ``out_ev_alloc``, ``out_ev_rnti``, ``out_ev_slot``, ``out_ev_sym``
   * - SLOT_SKIPPED
     - ``tm_ev_slot_skipped``
     - ``tm_pend_slot``
   * - LATE_CHAN
     - ``cs_ev_late_chan``
     - ``cs_ev_alloc``, ``cs_ev_slot``
   * - TLAST_MISSING, EARLY_END, SYM_SEQ
     - ``ing_ev_tlast_missing``, ``ing_ev_early_end``, ``ing_ev_sym_seq``
     - ``ing_ev_sym``, ``ing_ev_slot``
   * - STATS_DROPPED
     - ``st_ev_drop_log``
     - ``st_ev_drop_alloc``, ``st_ev_drop_slot``
   * - IRC_MISMATCH
     - ``ing_ev_irc_mismatch``
     - ``ing_ev_irc_alloc``, ``ing_ev_irc_rnti``, ``ing_ev_sym``, ``ing_ev_slot``

Interference rejection
----------------------

Descriptor word 2 bit 28 is the allocation's IRC enable. It is stored in the
table entry (``SLV_AE_IRC_LSB``), validated with nothing else, and committed
with the rest of the descriptor, so the ingest's tile check always sees the
committed value.

IRC_CTRL (``0x080``) is read and write, reset 0. Bits 3:0 hold the load shift
``m`` and bit 8 enables the diagonal loading of 2^-m times nvar. Each field is
written under the strobe of its byte lane, and the other bits read as 0. The
register drives ``host_irc_load_shift`` and ``host_irc_load_en`` to
``slv_irc`` directly, so a change applies from the next PRB whose
factorization starts.

.. list-table::
   :header-rows: 1

   * - Event pulse
     - Counter
     - IRQ_STATUS bit
   * - ``ev_pulse[9]``, floored pivot (``cs_ev_irc_floor``)
     - 13, IRC_FLOOR
     - 11
   * - ``ev_pulse[10]``, IRC tile check failed (``ing_ev_irc_mismatch``)
     - 14, IRC_MISMATCH
     - 12
   * - ``ev_pulse[11]``, PRB dropped for its covariance (``cs_ev_cov_misplaced``)
     - 15, COV_MISPLACED
     - 13

The three interrupt bits are masked by IRQ_MASK like the others.

Event log
---------

The log is a circular buffer of 16 records with 5-bit read and write pointers,
and its level is their difference. A record is stored as bits 23 to 0 of word 0
and the RNTI (40 bits) with its 64-bit stamp. The arrivals of one cycle are
ranked by a prefix sum over the nine kinds, lowest kind first, and an arrival
is kept when its rank is below the room, which is 16 less the level plus 1 when
a read of EVLOG_DATA3 removes a record in the same cycle. The kept arrivals are
packed by rank, and entry ``e`` takes the arrival of rank ``e`` less the write
pointer, so up to nine records are written in one cycle with no search. The
ranks and the kept and lost counts are 4 bits wide, because all nine kinds can
arrive together. The write pointer advances by the number kept and the read
pointer by the removal.
The number refused is added to counter EVLOG_LOST and sets EVLOG_STATUS bit 8
and IRQ_STATUS bit EVLOG_LOST at the same edge.

EVLOG_DATA0 to EVLOG_DATA3 show the entry at the read pointer, and all four read
0 while the level is 0. Because the removal frees its entry at the edge that
writes the arrivals, a full log that is read in the cycle of an arrival keeps
the arrival in the freed entry, and the read returns the old record. Reset
clears the pointers and the lost bit. The record storage is not reset, because
nothing reads it while the level is 0.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``port_en``
     - in
     - 1
     - APB enable from the reset guard, drives PREADY
   * - ``s_apb_*``
     - in, out
     -
     - APB4 slave, 12-bit address, 32-bit data
   * - ``tm_capture``, ``tm_commit``
     - in
     - 1
     - one-cycle pulses from the timing controller, never in the same cycle
   * - ``tm_pend_valid``, ``tm_act_valid``, ``tm_deferred``
     - in
     - 1
     - STATUS bits
   * - ``tm_slot_next``, ``tm_pend_slot``, ``tm_act_slot``
     - in
     - 8
     - SLOT_NEXT readback and STATUS fields
   * - ``host_armed``
     - out
     - 1
     - the ARM bit
   * - ``host_slot_load``, ``host_slot_value``
     - out
     - 1, 8
     - one-cycle load of the slot number, the cycle after a SLOT_NEXT write
   * - ``host_act_table``
     - out
     - 16 x 87
     - active table, entry ``e`` at ``[87e+86:87e]``
   * - ``ev_pulse``
     - in
     - 9
     - event pulses, indices from ``slv_events.vh``
   * - ``time_count``
     - in
     - 64
     - radio time, the stamp of the event records
   * - ``ing_ev_sym``, ``ing_ev_slot``
     - in
     - 4, 8
     - symbol and active slot of the ingest's framing events
   * - ``ing_ev_li_cause``, ``ing_ev_li_sym``, ``ing_ev_li_slot``
     - in
     - 1, 4, 8
     - fields of a late-input event
   * - ``cs_ev_alloc``, ``cs_ev_slot``
     - in
     - 4, 8
     - TUSER allocation and slot of a late channel packet
   * - ``out_ev_alloc``, ``out_ev_rnti``, ``out_ev_slot``, ``out_ev_sym``
     - in
     - 4, 16, 8, 4
     - fields of a late-output event
   * - ``host_in_deadline``
     - out
     - 16
     - IN_DEADLINE, to the ingest
   * - ``host_st_rd_word``
     - out
     - 8
     - word index ``PADDR[9:2]`` of the statistics page, valid in the access
       cycle
   * - ``host_st_ack``
     - out
     - 1
     - pulse in the access cycle of a STATS_ACK write with bit 0 and
       ``PSTRB[0]`` set
   * - ``st_rd_data``
     - in
     - 32
     - front-page word for ``host_st_rd_word``, combinational
   * - ``st_ready``, ``st_waiting``, ``st_front_slot``, ``st_seq``
     - in
     - 1, 1, 8, 16
     - STATS_STATUS fields
   * - ``st_ev_publish``, ``st_ev_overrun``
     - in
     - 1
     - pulses for IRQ_STATUS bit STATS_READY and counter STATS_OVERRUN
   * - ``st_ev_drop``
     - in
     - 2
     - records dropped by the statistics unit, one cycle after their arrival
   * - ``st_ev_drop_log``, ``st_ev_drop_alloc``, ``st_ev_drop_slot``
     - in
     - 1, 4, 8
     - STATS_DROPPED record to log, one cycle after its condition
   * - ``ing_ev_irc_alloc``, ``ing_ev_irc_rnti``
     - in
     - 4, 16
     - IRC_MISMATCH record fields
   * - ``host_irc_load_en``, ``host_irc_load_shift``
     - out
     - 1, 4
     - IRC_CTRL fields
   * - ``irq``
     - out
     - 1
     - registered interrupt

.. list-table:: Timing
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - APB write completing
     - register, counter or shadow updated
     - 0 (same edge)
   * - SLOT_NEXT write completing
     - ``host_slot_load`` high
     - 1
   * - ``tm_capture``
     - pending table readable
     - 1
   * - ``tm_commit``
     - ``host_act_table`` and ACTIVE updated
     - 1
   * - event pulse
     - counter, IRQ_STATUS and ``irq`` updated
     - 1
   * - condition of a logged event
     - record in the log, EVLOG_LOST counted
     - 4 (the record is written at the end of cycle 3)
   * - STATS_ACK write completing
     - ``host_st_ack`` high
     - 0 (same cycle)

Verification
------------

The testbench (``dv/tests/unit/host/test_host.py``) drives ``slv_host`` alone,
one clock at a time, and compares PRDATA, PSLVERR, PREADY, ``irq``,
``host_armed``, the slot load, ``host_in_deadline``, ``host_st_ack``,
``host_st_rd_word`` and the whole active table with a register model
(``host_model.py``) in every cycle. The model is written from the register map
and from the arrival latencies above, and reads addresses and field positions
from ``slv_regs.vh`` and ``slv_events.vh``. It keeps the event log as a list of
records, each stamped with ``time_count`` of its condition cycle, which the
testbench drives as a count. The testbench stands in for the statistics unit
with a random page that it returns for ``host_st_rd_word``. The first test goes
through the cocotbext-apb master. The checker ``slv_host_chk`` is bound in
every run. It checks the APB handshake, PREADY, that ``irq`` matches the status
and mask, that ALLOC_COUNT never exceeds 16, that every valid active entry
passes the field checks and that every invalid one is zero. It also checks
that valid active entries are in PRB order without overlap, and that a commit
leaves inactive every entry whose start PRB is below the end of an earlier
pending entry. For the new logic
it checks that the registered decode equals the decode of PADDR in every access
cycle and is one-hot, that ``host_st_ack`` comes only with an error-free write,
that the log never holds more than 16 records, that its level equals the
records kept less the records removed, that a removal takes a present record,
that every arrival is either kept or counted as lost, that records are lost
only when the log is full, that a loss sets the lost bit and IRQ_STATUS bit
EVLOG_LOST, and that the stamps in the log never decrease. For counter
STATS_DROPPED it checks that every drop sets IRQ_STATUS bit STATS_DROPPED, that
the counter adds exactly the drops reported when it is not cleared, and that it
holds at ``0xFFFFFFFF`` when the sum would pass it.

.. list-table:: Results of ``cd dv && SLV_BUILD_DIR=<build> python3 -m pytest -q tests/unit/host``
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``host_reset_and_apb_master``
     - reset values, every register read and written with random PSTRB, every
       shadow word, ALLOC_COUNT above 16, writes to read-only registers, holes
       and misaligned addresses, nothing changed afterwards
     - pass
   * - ``host_port_enable``
     - no access completes while ``port_en`` is low
     - pass
   * - ``host_counter_and_irq_races``
     - counter read, clear and W1C in the cycle of an event, each interrupt bit
       masked alone
     - pass
   * - ``host_dropped_records``
     - STATS_DROPPED counting one to three drops a cycle, a read in the cycle
       of a drop, CNT_CLEAR bit 12 and its byte lane, IRQ_STATUS and IRQ_MASK
       bit STATS_DROPPED and ``irq``, the kind 8 record and its place after
       the other kinds of the same cycle
     - pass
   * - ``host_capture_commit_tables``
     - commit one cycle after capture, a count shrinking from 5 to 3, an
       unarmed slot, ARM and shadow writes in the capture cycle, a replaced
       pending table
     - pass
   * - ``host_validation_rules``
     - each validation rule alone and at its limits, ordering against invalid
       entries, sixteen random entries at one commit
     - pass
   * - ``host_order_running_maximum``
     - seven tables in which an entry is in order with the entry before it but
       starts below the end of an earlier one: behind an entry refused for its
       PRB count, its end past PRB 272 or above 511, or its layers, and entries
       back in order at the largest earlier end; INVALID_DESC, ACT_COUNT and
       every active word against values written into the test
     - pass
   * - ``host_random_soak``
     - 4,000 cycles of random accesses, events, captures and commits
     - pass
   * - ``host_reset_mid_traffic``
     - reset during a write with tables, counters and seven records in use and
       more on their way, a read on the first ready cycle
     - pass
   * - ``host_event_log_rules``
     - all eight kinds in one condition cycle, a full log with room for two of six
       arrivals, room for one with STATS_DROPPED lost, eight records lost at one edge, a read of a full log in the cycle of an arrival, removal of
       the last record in the cycle of an arrival, an arrival at an empty log
       in the cycle of a read, the lost bit in byte lane 1 and its clear in the
       cycle of a loss, 1,500 cycles of random pulses and reads
     - pass
   * - ``host_registered_decode``
     - 1,200 back-to-back transfers over the whole map, some held by a low
       ``port_en``, some followed at once by a read of the same address
     - pass
   * - ``test_model_dropped_counter_holds``
     - the register model alone: STATS_DROPPED holds at ``0xFFFFFFFF``
     - pass
   * - ``test_header_matches_include``
     - every constant of ``sw/slv_regs.h`` against ``slv_regs.vh``, and every
       field mask against its shift and width
     - pass

With ``SLV_COVERAGE=1`` set for the same command, the record that
``verilator_coverage --write-info`` writes shows 137 of 137 lines and 70 of 71
branches in ``slv_host.v``, 85 of 85 and 20 of 20 in ``slv_host_tables.v`` and
26 of 26 and 14 of 14 in ``slv_host_evlog.v``. The branch that is not reached
was not identified.

The counter wrap from ``0xFFFFFFFF`` to 0 and the saturation of STATS_DROPPED
are not reached in simulation.
