Channel store
=============

``slv_chan_store`` holds the channel estimates of two slots. Packets from the
channel stream are written into the write bank while the dispatcher reads
the active bank. The banks swap roles at ``tm_commit``. Each bank also keeps
one valid bit per tile and the noise reciprocal of each allocation, which the
ingest looks up while it forms a tile.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Implementation
   * - channel banks
     - 2 x 819 x 512 bits
     - per bank 4 deep x 2 wide ``slv_ram_sp`` of 256 x 256 bits
       (``fakeram7_256x256``)
   * - valid bits
     - 2 x 819 bits
     - flops, reset
   * - noise reciprocals
     - 2 x 16 x 22 bits
     - flops, not reset

Tile ``t`` is at address ``t[7:0]`` of depth macro ``t[9:8]``. The low macro
of a depth holds rows 0 and 1 of H, the high macro rows 2 and 3. Within
``cs_h``, row ``r`` is at bits ``r*128`` and element ``H[r][l]`` at
``(r*4+l)*32``, which is the order of the beats of a packet.

Write path
----------

Every beat of a packet is judged by the difference of its TUSER slot tag and
``tm_wr_slot``, modulo 256. Beats outside a packet are accepted and dropped
whatever their tag, so their tag never makes them wait, but they wait like any
other beat while TREADY is low for one of the reasons listed below.

.. list-table::
   :header-rows: 1

   * - Tag minus ``tm_wr_slot``
     - Action
   * - 0
     - accepted and written
   * - 1 to 127
     - waits with TREADY low
   * - 128 to 255
     - accepted and dropped, ``cs_ev_late_chan`` once per packet

A packet runs from a beat with the start-of-packet flag to a beat with TLAST.
Beat ``n`` of a packet is row ``n mod 4`` of tile ``first + n/4``, where
``first`` is the TUSER tile of the start beat. A start beat always begins a
new packet, even inside another one. Beats outside a packet and beats past
tile 818 are accepted and dropped.

Rows 0 and 2 are held in a register. The beat of row 1 or row 3 is written
together with the held row as one 256-bit half, in the cycle after its
handshake. A half is written only if every beat of the tile so far was accepted
for writing, and the tile's valid bit is cleared with its first half and set
with its second half. A tile whose beats are split by a swap or a retag can
therefore never become valid. Nor can a tile whose fourth beat is taken in the
cycle before a retag, because its second half is written in the retag cycle and
the retag's clear of the write bank wins. Writes go to the write bank only and
reads to the active bank only, so the single-port macros never see both in one
cycle.

TREADY is low while ``port_en`` is low, in every cycle in which the commit is
due (``tm_commit_due``, which includes the commit cycle), in the cycle of
``tm_wr_retag``, for a waiting beat of a packet and while ``slv_irc`` cannot
take the beat (section Covariance unit). It depends on TUSER, TLAST and
``tm_commit_due``, and never on TDATA or TVALID.

Covariance unit
---------------

``slv_irc`` sits between the admission and the write path. Every beat that is
accepted is handed to it, except a late beat of a packet whose first beat is
a covariance beat, which is dropped at the admission. Plain beats pass through
it in the same cycle, so a plain packet is written exactly as described above.
The beats of a covariance packet are held inside ``slv_irc`` while a PRB's
whitening matrix is formed, and TREADY is then also low while ``slv_irc``
cannot take a beat.

The write path frames the beats that leave ``slv_irc`` (start flag, tile
index and TLAST from its output TUSER) and judges the slot tag of each of them
again against ``tm_wr_slot`` of the cycle in which it leaves. A beat is not
written, and its tile stays invalid, when its tag no longer matches or when it
belongs to a PRB whose claim on the write bank a commit or retag has ended
(section Commit hold). A beat with ``irc_out_keep`` low counts in the tile
sequence but is not written either. The output is taken in every cycle but
those of ``tm_commit`` and ``tm_wr_retag`` and while ``port_en`` is low.

A whitening store write or valid-bit clear from ``slv_irc`` is passed on only
in the cycle of an output beat that is written, so the entry lands in the bank
that the packet's tiles are written to. No write or clear reaches the store in
a commit or retag cycle.

Commit hold
-----------

The timing controller forms the commit's due term (``tm_commit_due``) and
holds the commit itself while ``cs_irc_hold`` is high. TREADY is low in every
cycle in which the commit is due, so no channel beat is taken from the cycle
in which it becomes due up to and including the commit cycle. The output of
``slv_irc`` is still taken while the commit is due and held.

Each PRB that ``slv_irc`` takes has a claim on the write bank from its first
beat until its last output beat. Every commit and every retag ends the claims
of the PRBs inside ``slv_irc``, whatever the new slot number:

* The PRB being taken is abandoned (``irc_abandon`` is ``tm_commit`` or
  ``tm_wr_retag``). It leaves ``slv_irc`` as a dropped PRB, so none of its
  tiles becomes valid and its whitening entry is not written, whatever
  arrives for it later.
* A whole PRB in the drain keeps its place but is marked
  (``cs_claim_lost_q``) until it has left. Its beats and its whitening entry
  are not written, and it does not hold the commit.

The slot tag alone cannot tell that a claim has ended, because a replacing
capture keeps the slot number when SLOT_NEXT was loaded with the pending
slot's number, and such a retag still clears the bank.

The commit is held (``cs_irc_hold``) while ``slv_irc`` holds a PRB whose
claim stands and that it took whole, with both covariance beats and all
twelve tile beats, that is good and lies below PRB 273 (``irc_whole``), and
whose drain record is tagged for the write bank (``irc_drain_slot`` equal to
``tm_wr_slot``). The hold is formed from registers only, so no path runs from
the channel stream's TUSER to the commit. Because no beat is taken once the
commit is due, and a PRB closes only into an empty drain, ``slv_irc`` holds
at most one such PRB. The hold ends with the handshake of the PRB's twelfth
output beat, which also writes its whitening entry. The PRB's second half and
valid bit are written in the next cycle, into the bank that was the write
bank before, so the commit can take place in that cycle.

.. list-table:: Commit timing with ``ing_commit_ok`` high from the slot strobe on
   :header-rows: 1

   * - Event
     - Cycle
   * - ``slot_strobe`` high
     - ``S``
   * - ``tm_capture``
     - ``S + 1``
   * - commit due, channel TREADY low
     - ``S + 2``
   * - commit without a whole PRB in ``slv_irc``
     - ``S + 2``
   * - commit with a whole PRB in ``slv_irc``
     - the cycle after the handshake of its twelfth output beat

The commit takes place at most ``SLV_IRC_COMMIT_HOLD_MAX`` cycles after it
became due, a bound that the specification states. The longest hold is that
of a PRB whose twelfth tile beat is taken in the cycle before the commit
becomes due, eleven cycles after its factorization started, and lasts 62
cycles. A plain packet never raises the hold, so plain commits keep their
timing. A held commit counts as deferred (``tm_deferred``).

A PRB of which only part was taken when the commit became due is abandoned by
the commit. It leaves ``slv_irc`` as a dropped PRB when the next packet
starts and then pulses ``cs_ev_cov_misplaced`` once. The rest of its packet
carries the tag of the slot that is now active and is late. It is accepted,
dropped and counted once per packet (``cs_ev_late_chan``), and the tiles of
its PRBs stay invalid, so the ingest erases them.

While a whole PRB is in the drain, ``slv_irc`` keeps taking the next PRB's
covariance beats and its tile beats up to the eleventh, so a commit that
becomes due during a hold usually abandons that next PRB as well.

A slot strobe that replaces the pending table while the commit is held ends
the hold, because its retag ends the claim of the whole PRB. The commit is
not due in the capture cycle and takes place in the next cycle, within
``SLV_IRC_COMMIT_HOLD_MAX`` cycles of the cycle in which the replaced table's
commit became due. A retag outside a hold drops the PRB that it splits and
the whole PRB in the drain in the same way, and the PRBs whose beats all come
after it are written.

Whitening store
---------------

``slv_irc_store`` holds one entry of ``SLV_WS_ENTRY_W`` bits per PRB in two
banks. Each bank is 2 deep x 2 wide ``slv_ram_sp`` of 256 x 256 bits
(``fakeram7_256x256``), PRB ``p`` at address ``p[7:0]`` of depth macro
``p[8]``. The 273 valid bits of each bank are flops. A write stores the entry
and sets the PRB's valid bit in the write bank, and a clear drops the bit. A
write and a clear of the same PRB in one cycle leave the bit set.

Whole banks are cleared in the same cycles as those of the channel store. The
swap clears every valid bit of the old active bank, which becomes the write
bank, and a retag clears every valid bit of the write bank. Both take effect at
the end of their cycle, so a read in the next cycle already sees the cleared
bank.

The store keeps no bank state of its own. Its active and write bank
(``ws_act_bank``, ``ws_wr_bank``) are the channel store's ``cs_act_bank`` and
``cs_wr_bank``, ``ws_swap`` is ``tm_commit`` and ``ws_retag`` is
``tm_wr_retag``.

The ingest reads the active bank. ``ws_rd_entry`` and ``ws_rd_valid`` return
``SLV_WS_RD_LAT`` = 1 cycle after ``ws_rd_en`` and are undefined in other
cycles. A read in the swap cycle already reads the write bank, which becomes
the active bank. A read of a PRB past 272 returns the valid bit low in either
bank. Writes and clears never fall in a swap or retag cycle, because the
output of ``slv_irc`` is not taken then, so the read and the write never
address the same bank in one cycle. The macro contents are not reset, and a
reset clears every valid bit and ``ws_rd_valid``.

.. list-table:: Whitening store ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``ws_act_bank``, ``ws_wr_bank``
     - in
     - ``SLV_BANK_W``
     - active and write bank, from the channel store
   * - ``ws_swap``, ``ws_retag``
     - in
     - 1
     - clear the active bank and read the write bank, clear the write bank
   * - ``ws_wr_en``, ``ws_wr_prb``, ``ws_wr_entry``
     - in
     - 1, ``SLV_WS_AW``, ``SLV_WS_ENTRY_W``
     - entry write and valid bit set, write bank
   * - ``ws_clr_en``, ``ws_clr_prb``
     - in
     - 1, ``SLV_WS_AW``
     - valid-bit clear, write bank
   * - ``ws_rd_en``, ``ws_rd_prb``
     - in
     - 1, ``SLV_WS_AW``
     - read request of the ingest
   * - ``ws_rd_entry``, ``ws_rd_valid``
     - out
     - ``SLV_WS_ENTRY_W``, 1
     - entry and valid bit, one cycle after the request

Bank swap and retag
-------------------

``cs_act_bank_q`` is the one bank state of the channel store and the
whitening store. The write bank is the bank after the active bank, and both
are selected in one place, widened by ``SLV_NUM_BANK`` and ``SLV_BANK_W`` in
``slv_irc.vh``. At the end of the ``tm_commit`` cycle the write bank becomes
the active bank. Every valid bit of the old active bank is cleared in the same
cycle, because it becomes the new write bank. ``tm_wr_retag`` clears every
valid bit of the write bank in both stores in the same cycle, so the two
stores always agree on what the write bank holds. The slot tag of the write
bank is ``tm_wr_slot`` itself, so the store keeps no tag of its own.

After a retag, a PRB that no packet writes again has neither a channel
estimate nor a whitening entry. Its tiles are erased for the missing channel.
The tile check counts a tile of such a PRB in IRC_MISMATCH when its allocation
has IRC on, because the entry is not valid, and does not count it when the
allocation is plain.

Noise reciprocal
----------------

The start beat of a packet that is accepted for writing sends its noise
variance (unsigned, 16 bits with 12 fractional bits) through ``slv_nrec``.
A variance of 0 is taken as one LSB. The result is stored for the packet's
allocation in the bank that was the write bank at the start beat.

.. list-table:: nrec format
   :header-rows: 1

   * - Bits
     - Content
   * - ``[15:0]``
     - mantissa, unsigned Q1.15 in [1, 2)
   * - ``[21:16]``
     - exponent, two's complement, value = mantissa / 2^15 x 2^exponent

``slv_nrec`` is a three-stage pipeline that takes one variance per cycle:

1. leading-one detection and normalization to a Q1.15 mantissa ``m``, and
   the exponent ``11 - p`` for a leading one at bit ``p``;
2. a seed ``r0`` of 11 fractional bits from a 256-entry table indexed by the
   eight bits below the leading one, and the product ``m x r0``;
3. one Newton-Raphson step ``r1 = r0 x (2 - m x r0)``, with ``2 - m x r0``
   formed as the one's complement of the product's top 20 bits, then
   rounding to 16 bits and saturation at ``0xFFFF``.

A variance that is a power of two gives the mantissa ``0x8000`` and an
exponent one higher, because ``2/m`` would be exactly 2. The seed table
(``rtl/front/slv_chan_nrec_seed.v``) is generated by ``dv/gen/gen_nrec_seed.py``
from ``dv/model/nrec_model.py``, which is also the bit-exact model. The seed
of each interval is ``2/(a+b)`` for the interval ``[a, b)``.

Over all 65,536 input codes the mantissa is within 0.90 units in the last
place of the exact reciprocal, and the relative error is below 1.8e-5
(2^-15.79). 92.1% of the codes are correctly rounded.

The result is written at the end of the third cycle after the start beat's
handshake, one cycle before the valid bit of the packet's first tile can be
set, so a lookup never sees a valid tile with a stale reciprocal.

Lookup and read
---------------

The ingest presents ``ing_cs_tile`` and ``ing_cs_alloc`` in cycle ``c``.
``cs_tile_valid`` (the active bank's valid bit, 0 for tiles past 818) and
``cs_nrec`` (the active bank's reciprocal of that allocation) are registered
and valid in cycle ``c+1``.

``dsp_cs_rd`` and ``dsp_cs_tile`` in cycle ``t`` are registered. Both halves
of the tile are read from the active bank in ``t+1``, and ``cs_h`` is valid in
cycle ``t+2`` only, straight from the macro outputs through the bank and depth
select. In any other cycle ``cs_h`` is undefined.

Reset
-----

After reset both banks are empty (every valid bit clear), bank 0 is active
and the store drops beats until a start-of-packet beat. A packet cut by the
reset is therefore not written from tile 0 onward. The macro contents and the
reciprocals are not reset.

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
     - clock, asynchronous reset (low)
   * - ``port_en``
     - in
     - 1
     - port guard after reset
   * - ``s_ch_tvalid``, ``s_ch_tready``, ``s_ch_tlast``
     - in, out, in
     - 1
     - channel stream handshake and packet end
   * - ``s_ch_tdata``
     - in
     - 128
     - one row of H, four layers of 16-bit I and Q
   * - ``s_ch_tuser``
     - in
     - 46
     - allocation, first tile, noise variance, slot tag, start of packet,
       covariance beat, covariance exponent
   * - ``tm_wr_slot``
     - in
     - 8
     - slot of the write bank
   * - ``tm_wr_retag``, ``tm_commit``
     - in
     - 1
     - clear the write bank, swap the banks
   * - ``tm_commit_due``
     - in
     - 1
     - the commit is due, from the timing controller, TREADY low
   * - ``ing_cs_tile``, ``ing_cs_alloc``
     - in
     - 10, 4
     - lookup request
   * - ``cs_tile_valid``, ``cs_nrec``
     - out
     - 1, 22
     - lookup result
   * - ``dsp_cs_rd``, ``dsp_cs_tile``
     - in
     - 1, 10
     - read request in the issue cycle
   * - ``cs_h``
     - out
     - 512
     - channel matrix, two cycles after the request
   * - ``cs_ev_late_chan``
     - out
     - 1
     - late packet event
   * - ``host_irc_load_en``, ``host_irc_load_shift``
     - in
     - 1, 4
     - diagonal loading for ``slv_irc``
   * - ``cs_ws_wr_en``, ``cs_ws_wr_prb``, ``cs_ws_wr_entry``
     - out
     - 1, 9, 266
     - whitening store write
   * - ``cs_ws_clr_en``, ``cs_ws_clr_prb``
     - out
     - 1, 9
     - whitening store valid-bit clear
   * - ``cs_ev_irc_floor``, ``cs_ev_cov_misplaced``
     - out
     - 1
     - floored pivot and dropped PRB events from ``slv_irc``
   * - ``cs_irc_hold``
     - out
     - 1
     - a whole PRB inside ``slv_irc`` still claims the write bank, the commit
       waits
   * - ``cs_act_bank``, ``cs_wr_bank``
     - out
     - ``SLV_BANK_W``
     - active and write bank, also those of the whitening store

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - read request to ``cs_h``
     - 2 cycles
     - ``write_and_read``
   * - lookup to result
     - 1 cycle
     - every test
   * - start beat to stored reciprocal
     - 3 cycles, one variance per cycle
     - ``nrec_sweep``
   * - fourth beat to valid bit
     - set at the end of the next cycle
     - ``a_valid_rise`` in the checker
   * - commit due to commit, longest hold
     - 62 cycles, within ``SLV_IRC_COMMIT_HOLD_MAX``
     - ``hold_sweep_every_beat``
   * - synthesis at the slow corner, layout estimate, with ``slv_irc``, before
       the bounded commit hold
     - 63,041 cells, 8,459 registers and 16 macros, worst slack +0.1 ps on
       a path of ``slv_irc`` (``irc_issue_q`` to a product register of
       ``slv_irc_wcol``); the netlist as written, with ideal clocks, has
       -651 ps before the layout's repair
     - ``make synth SYNTH_TOP=slv_chan_store``

Verification
------------

The checker ``rtl/checkers/slv_chan_store_chk.sv`` asserts the AXI-Stream hold
rule, TREADY low without ``port_en``, while the commit is due and during a
retag, writes only to the write bank and below tile 819, the reciprocal three
cycles after an accepted start beat, and that a valid bit rises only with the
write of that tile's second half in that bank. For the commit hold it forms
the hold itself, from ``irc_whole``, the drain record's slot tag and a count
of the commits and retags since the whole PRB entered the drain. It asserts
that no beat is taken while the commit is due, that the commit falls exactly
when it is due and that hold is low, that the commit comes within the bound,
and that the whitening store is written for a whole PRB exactly when its
claim on the write bank stands. The covariance unit's checker asserts that a
PRB closes only into an empty drain. The whitening store's
checker asserts that its bank roles differ and change only with its swap, the
write bank becoming the active bank. It also asserts that no write or clear
falls in a swap or retag cycle, that a valid bit rises only with a write of
that PRB into the write bank, that the active bank's bits change only with a
swap, that the write bank is empty after a swap, and after a retag until the
next write, and that a read past PRB 272 returns invalid. The ingest's checker
asserts that its reads stay below PRB 273.

The testbench sends packets through an AXI-Stream source with random pauses
and checks the TREADY rule in every cycle. It raises the commit as the top
level does, due until ``cs_irc_hold`` is low. A transaction model fed with
the accepted beats, swaps, retags and resets predicts the valid bits, the data
and the reciprocals of plain packets. After each swap every tile is looked up,
and every valid tile is read back to back with ``cs_h`` compared in cycle
``t+2``. Every commit of the plain tests must fall in the cycle in which it
became due.

The testbench raises a broken TREADY rule after the clock edge, so that a
bound checker that sees the same cycle reports it first. The tests of the
commit hold send IRC packets and make the commit due after a
given number of accepted beats. The expected values come from
``dv/model/irc_model.py`` and the rule of section Commit hold: the PRBs whose
fourteen beats were all taken before the due cycle are written with the
model's whitened tiles and whitening entries, and every other tile of the
packet is invalid. No beat may be taken from the due cycle to the commit,
every whole PRB must be written before the commit, and the commit must fall
in the due cycle or in the cycle after the last whole PRB's store write,
within the bound. The rest of the packet must raise one late event, and every
abandoned PRB one dropped-PRB event when the next packet starts.

.. list-table:: Unit test results (``cd dv && python3 -m pytest -q tests/unit/chan_store``)
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``write_and_read``
     - seven packets, two of them late, 527 tiles read back
     - pass
   * - ``wait_then_swap``
     - a packet for the next slot waits until the swap and lands in the new
       write bank
     - pass
   * - ``retag_and_swap_clear``
     - retag clears the write bank and makes old packets late, a bank is
       empty after it has been the write bank, a retag with the same slot
       number in mid-tile leaves the split tile invalid
     - pass
   * - ``commit_mid_packet``
     - a swap after 50 beats of a 30-tile packet, the rest of the packet
       late and counted once, the split tile not valid
     - pass
   * - ``reset_mid_packet``
     - reset in a 50-tile packet, the remainder without a start beat and
       tagged for a later slot is dropped without waiting, a beat is taken in
       the first cycle of ``port_en``
     - pass
   * - ``past_last_tile``
     - a packet from tile 816 over six tiles writes 816 to 818 only
     - pass
   * - ``idle_bus_values_ignored``
     - five packets with random pauses, random TDATA, TLAST and TUSER (start
       of packet set in half of them) on every cycle with TVALID low, 44
       tiles read back against the model, one late packet
     - pass
   * - ``hold_mid_prb``
     - three 6-PRB packets with 20% pauses, commit due after 7 beats of PRB
       2, 2 beats of PRB 1 and 13 beats of PRB 3
     - pass
   * - ``hold_after_last_beat``
     - commit due right after the last beat of a 3-PRB packet, whose last PRB
       waits for its factorization
     - pass, held 62 cycles
   * - ``hold_sweep_every_beat``
     - 4-PRB packets, source always valid, commit due after each of 1 to 56
       beats, reaching a PRB waiting for its factorization, one being
       emitted and none
     - pass, longest hold 62 cycles after 14 beats
   * - ``hold_random_pauses``
     - twelve packets of 1 to 7 PRBs with 40% pauses, commit due at random
     - pass, longest hold 59 cycles
   * - ``hold_dropped_prb_in_drain``
     - commit due right after a PRB taken whole but dropped for a wrong tile
       field, while it waits for its factorization
     - pass, commit in the due cycle
   * - ``hold_past_last_prb``
     - PRBs 271 to 273, commit due after the last beat, PRB 273 in the drain
     - pass, commit in the due cycle, PRBs 271 and 272 written
   * - ``hold_retag_releases``
     - a capture that replaces the pending table 10 cycles into a hold
     - pass, commit in the cycle after the capture, the held PRB not written
   * - ``hold_abandon_rest_not_late``
     - the write bank keeps its slot number at the commit, so the rest of a
       packet interrupted after the pair of its second PRB is written
     - pass, that PRB dropped, the two after it written
   * - ``hold_retag_same_number``
     - a capture that replaces the pending table and keeps its slot number,
       10 cycles into a hold
     - pass, commit in the cycle after the capture, the held PRB not written
   * - ``retag_same_number_splits_prb``
     - the same capture with no commit due, after 11, 14, 15, 22 and 27 beats
       of a 3-PRB packet, reaching a PRB waiting for its factorization and
       one being emitted
     - pass, only the PRBs whose beats all follow the capture written, one
       dropped PRB per split
   * - ``nrec_sweep``
     - all 65,536 variances through ``slv_nrec`` one per cycle against the
       model
     - pass
   * - ``test_nrec_model_precision``
     - the model against the floating-point reciprocal, below one unit in the
       last place for every code
     - pass

``test_hold_planted.py`` plants one fault for each assertion of the commit
hold in a copy of ``rtl/`` and runs a unit test on the copy, which must stop
in that assertion. The guard of the channel stream (TREADY low while the
commit is due) implies the rule that no beat is taken then, and the simulator
names only the first failure, so the copy for that fault also takes the due
term out of the guard.

.. list-table:: Planted faults (``cd dv && python3 -m pytest -q tests/unit/chan_store/test_hold_planted.py``)
   :header-rows: 1

   * - Fault
     - Test run on the copy
     - Stopped by
   * - TREADY ignores the due term
     - ``test_chan_store``
     - ``a_due_no_beat``
   * - the hold judged by the slot tag alone
     - ``test_chan_store``
     - ``a_commit_due``
   * - a drained PRB written after a retag
     - ``test_chan_store``
     - ``a_ws_write_claimed``
   * - no drained PRB ever written
     - ``test_chan_store``
     - ``a_ws_write_kept``
   * - a cut closes a PRB into a full drain
     - ``test_irc[framing_sop_in_covariance_run]``
     - ``a_close_drain_free``
   * - the due term high in the capture cycle
     - ``test_timing``
     - ``a_due_when_allowed``
   * - the commit ignores the hold
     - ``test_timing``
     - ``a_commit_when_allowed``

All seven stopped in the named assertion.

The whitening store has a testbench of its own
(``dv/tests/unit/irc_store/test_irc_store.py``), which drives
``slv_irc_store`` alone with its checker bound. The bank roles are driven as
the channel store gives them, and each swap or retag takes a cycle with no
write or clear. A cycle model written from section Whitening store
(``irc_store_model.py``) predicts the valid bit of every read, and its entry
when the bit is set. The random runs take most PRBs from a pool of 24 that
holds PRBs 0, 1, 254 to 257, 271 and 272, so that reads find entries. Each run
must reach a floor of valid reads, of swaps or retags of a bank with valid
entries and of valid reads in a swap cycle.

.. list-table:: Unit test results (``cd dv && python3 -m pytest -q tests/unit/irc_store``)
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``random_mixed``
     - 20,000 cycles of swaps and retags (2% each), writes, clears and
       reads: 13,956 reads, 2,146 of them valid, 332 retags of a filled write
       bank, 36 valid reads in a swap cycle, 301 writes and clears of one PRB
       in one cycle, 417 reads past PRB 272
     - pass
   * - ``random_retag_heavy``
     - 20,000 cycles with retags three times as often as swaps: 12,100
       reads, 2,427 valid, 557 retags of a filled write bank
     - pass
   * - ``random_swap_reads``
     - 20,000 cycles with a swap in 8% of them: 17,958 reads, 2,272 valid,
       1,396 swaps of a filled active bank, 180 valid reads in a swap cycle
     - pass
   * - ``reset_mid_run``
     - a reset of four cycles between two runs of 2,500 cycles, every PRB of
       both banks invalid after it, ``ws_rd_valid`` low in every reset cycle
     - pass
   * - ``reads_past_last_prb``
     - every PRB written in both banks, PRBs 273 to 511 read in each bank
       and in a swap cycle, then 3,000 random cycles
     - pass
   * - ``retag_clears_write_bank``
     - a retag followed by a swap whose read sees the retagged bank, the
       active bank kept through a retag, only writes after a retag valid,
       two retags in a row
     - pass
   * - ``test_model_*``
     - three hand-worked sequences of the model: retag, write against clear,
       swap-cycle read and PRBs past 272
     - pass

Four faults were planted in copies of the store and each failed the test:
the retag clear removed, the retag clearing the active bank, a clear that
wins over a write of the same PRB, and the read of a swap cycle taken from
the active bank. The first two were stopped by ``a_retag_clears`` and
``a_active_frozen``. With the checker left out of the build, the model's read
checks failed for both as well.
