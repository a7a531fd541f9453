Salavan-MIMO interface
======================

All ports are synchronous to ``clk`` except ``rst_n``. The three streams follow
the AXI4-Stream protocol and the host port follows APB4. Bit fields are given
as ``[msb:lsb]``. Samples are signed two's complement with 7 fractional bits
(value = code / 128), in-phase part in the low half of each 32-bit complex
word and quadrature part in the high half.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - clock, 368.64 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_apb_psel``
     - in
     - 1
     - APB select
   * - ``s_apb_penable``
     - in
     - 1
     - APB enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``s_apb_paddr``
     - in
     - 12
     - APB byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - APB read data
   * - ``s_apb_pready``
     - out
     - 1
     - APB ready, high whenever the ports are enabled
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB error response
   * - ``s_re_tvalid``, ``s_re_tready``
     - in, out
     - 1, 1
     - RE stream handshake
   * - ``s_re_tdata``
     - in
     - 128
     - one RE: antenna ``a`` at ``[32a+31:32a]``
   * - ``s_re_tlast``
     - in
     - 1
     - last beat of a symbol (subcarrier 3,275)
   * - ``s_re_tuser``
     - in
     - 4
     - symbol index 0 to 13
   * - ``s_ch_tvalid``, ``s_ch_tready``
     - in, out
     - 1, 1
     - channel stream handshake
   * - ``s_ch_tdata``
     - in
     - 128
     - one row of a tile's channel matrix: layer ``l`` at ``[32l+31:32l]``
   * - ``s_ch_tlast``
     - in
     - 1
     - last beat of a channel packet
   * - ``s_ch_tuser``
     - in
     - 46
     - packet fields, see below
   * - ``m_llr_tvalid``, ``m_llr_tready``
     - out, in
     - 1, 1
     - LLR stream handshake
   * - ``m_llr_tdata``
     - out
     - 128
     - sixteen 8-bit LLRs, LLR ``k`` at ``[8k+7:8k]``
   * - ``m_llr_tkeep``
     - out
     - 16
     - valid bytes, the lowest ``n`` bytes of a partial beat
   * - ``m_llr_tlast``
     - out
     - 1
     - last beat of an allocation in a symbol
   * - ``m_llr_tuser``
     - out
     - 93
     - beat fields, see below
   * - ``slot_strobe``
     - in
     - 1
     - one-cycle pulse at the start of every slot
   * - ``symbol_strobe``
     - in
     - 1
     - one-cycle pulse at the start of every symbol
   * - ``time_count``
     - in
     - 64
     - radio time count, latched at every symbol strobe
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of the unmasked interrupt status bits

Reset
-----

While ``rst_n`` is low, and until the fourth rising edge of ``clk`` after
``rst_n`` rises, ``s_apb_pready``, ``s_re_tready``, ``s_ch_tready`` and
``m_llr_tvalid`` are low, so no port accepts or offers a transfer. The first
transfer can complete on that fourth edge. An APB access that is in progress
when ``rst_n`` falls is abandoned.

Radio timer
-----------

``symbol_strobe`` marks the start of each of the 14 symbols of a slot, and
``slot_strobe`` marks the start of a slot. The slot strobe coincides with the
strobe of symbol 0, so ``symbol_strobe`` must be high in every cycle in which
``slot_strobe`` is high. A slot strobe alone is not supported, because a symbol
0 offered in its cycle or the next, after a slot that started no symbol, would
be matched against the old slot's table. Symbol ``k`` of a slot is expected on
the RE stream after its strobe and before the next one. The detector counts
strobes, not cycles, so a test may use a shortened symbol period as long as a
symbol's REs fit in it. ``time_count`` is sampled on the edge that samples
``symbol_strobe`` high, and the value becomes the timestamp in TUSER of every
LLR beat of that symbol.

RE stream
---------

The RE stream carries every subcarrier (0 to 3,275) of every symbol in
increasing order, one subcarrier per beat. TUSER holds the symbol index and
must be constant over a symbol. TLAST marks subcarrier 3,275. TREADY is low for
a symbol's first beat until the symbol may start (see the specification,
section Symbol framing), for the beat that completes a tile until the tile can
be issued, and after an early end of a symbol up to and including the cycle
after the issue of its last erased tile (or the cycle after the end, when no
erased tile is left). TREADY never depends on TDATA.

Channel stream
--------------

One packet per allocation per slot carries the channel estimates of the
allocation's tiles in increasing order, four beats per tile. Beat ``r`` of a
tile is receive antenna ``r`` and holds the four layers. TUSER is constant over
a plain packet except ``sop``. In an IRC packet the tile field and, on
covariance beats, ``cov`` and ``cexp`` vary as section Covariance beats
describes.

.. list-table:: Channel stream TUSER
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[3:0]``
     - alloc
     - allocation index in the slot's table
   * - ``[13:4]``
     - tile
     - tile index of the packet's first tile, 0 to 818. In an IRC packet,
       the beat's own tile, and on a covariance beat the first tile of its PRB
   * - ``[29:14]``
     - nvar
     - noise variance per complex sample, unsigned, 12 fractional bits
   * - ``[37:30]``
     - slot
     - slot number the estimates are for
   * - ``[38]``
     - sop
     - set on the first beat of a packet only
   * - ``[39]``
     - cov
     - set on a covariance beat
   * - ``[45:40]``
     - cexp
     - covariance exponent of the PRB, two's complement, on covariance beats

A beat is written, held or dropped according to its slot tag, as the
specification's section Channel store describes. After reset, beats are
dropped until a beat with ``sop`` set.

TREADY never depends on TDATA or TVALID. It depends on TUSER and TLAST, and
through the commit condition (section Slot boundary) on TVALID and TUSER of
the RE stream: the waiting first beat of symbol 0 makes the commit due in the
cycle in which it is offered, and channel TREADY is low in that cycle. TREADY
is also low in the cycle in which the write bank is retagged, by a slot strobe
that replaces a pending table or by a write of SLOT_NEXT that changes its
number while no table is pending.

A source that drives ``cov`` and ``cexp`` to zero sends plain packets, which
are processed as in earlier releases.

Covariance beats
~~~~~~~~~~~~~~~~

The packet of an allocation detected with interference rejection (descriptor
bit IRC) starts with a covariance beat. Ahead of the twelve beats of each PRB's
three tiles it carries that PRB's covariance of interference plus noise over
the four receive antennas in two beats, beat 0 then beat 1. Both beats have
``cov`` set, the PRB's exponent in ``cexp`` and the first tile index of their
own PRB in the tile field, 3p for PRB p. The first beat of the packet
therefore carries the packet's first tile index, which must be a multiple of
3. Each tile beat of an IRC packet carries the index of its own tile, unlike
a plain packet, whose beats all carry the packet's first tile index. The
other TUSER fields stay constant over the packet. A packet whose first beat
does not have ``cov`` set is a plain packet.

A covariance beat that names a PRB already passed is discarded together
with the tile beats that follow it, and one that names a later PRB drops the
PRBs it skips. A tile beat with another tile's index drops its PRB. A lost or
misplaced beat therefore cannot put a PRB's channel or covariance at another
PRB's index. Beat 0 and beat 1 carry no number of their own and must be sent
in that order.

.. list-table:: Covariance beat data
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 0
     - ``[63:0]``
     - diagonal entries (0,0), (1,1), (2,2), (3,3), entry ``k`` at
       ``[16k+15:16k]``
   * - 0
     - ``[127:64]``
     - real and imaginary part of (1,0), then of (2,0)
   * - 1
     - ``[63:0]``
     - real and imaginary part of (2,1), then of (3,0)
   * - 1
     - ``[127:64]``
     - real and imaginary part of (3,1), then of (3,2)

Every entry is a signed 16-bit code with value ``code / 2^14 x 2^cexp`` in
squared sample units, the units of ``nvar``. Entry (i,j) is the covariance of
antenna ``i`` with antenna ``j``, E[n_i conj(n_j)], and the entries above the
diagonal, their conjugates, are not sent. The source sets ``cexp`` so that the
largest diagonal code lies in [2^14, 2^15) and rounds every entry to the
nearest code. Interference from 0 to 30 dB above the noise is then held. The
covariance unit chapter of the specification gives the arithmetic and the
handling of damaged packets.

The noise variance in ``nvar`` sets the diagonal loading (register IRC_CTRL)
and the floor of the factorization, so it must be the noise alone, without the
interference. The channel stream carries 14 beats per PRB for an IRC packet
against 12 for a plain packet, and a PRB's beats may be held for up to 64
cycles while its whitening matrix is formed.

Slot boundary
~~~~~~~~~~~~~

The commit of a slot (specification, section Allocations and the slot timeline) is due in
every cycle in which a table is pending and the ingest allows it. When no
symbol is in progress at the slot strobe and the active slot's symbol 13 has
ended, no slot is active, or the first beat of the next slot's symbol waits
at the RE port, it becomes due in the second cycle after the cycle in which
``slot_strobe`` is high. From the cycle in which the commit becomes due up to
and including the commit cycle, channel TREADY is low.

The commit is held only while the covariance unit still holds PRBs of an IRC
packet that it took whole (both covariance beats and all twelve tile beats
accepted at the port) before the commit became due, that are good and lie
below PRB 273, until each of them has been written into the write bank of the
channel store and of the whitening store. The commit takes place at most
``SLV_IRC_COMMIT_HOLD_MAX`` cycles after it became due (specification, section
Channel store). A plain packet never holds the commit.

The hold delays the start of symbol 0, whose first beat is taken in the cycle
after the commit at the earliest. When the commit becomes due two cycles
after the slot strobe, as above, the hold can keep the first beat of symbol 0
waiting at the RE port until ``3 + SLV_IRC_COMMIT_HOLD_MAX`` = 67 cycles after
the strobe. IN_DEADLINE must allow this, or the hold raises late-input events
for symbol 0.

A PRB of which only part was taken when the commit became due is abandoned.
None of its tiles becomes valid and its whitening entry stays invalid, so its
tiles are erased as for a missing estimate. The beats of the interrupted
packet that arrive after the commit carry the tag of the slot that is now
active. They are late, so they are accepted, dropped and counted with one
event per packet, and the tiles of their PRBs are erased and counted as
erased tiles.

A slot strobe that comes while a table is pending replaces it and retags the
write bank, even when the slot number stays the same. A retag ends the hold,
drops the PRB whose beats it splits and keeps every PRB that the covariance
unit holds at that cycle from being written, so only the PRBs whose beats all
follow the retag become valid.

LLR stream
----------

LLRs leave in codeword order: data RE in increasing subcarrier order, then
layer, then bit index b0 first. A tile's LLRs start a new beat, and only the
last beat of a tile may be partial. An LLR is a signed 8-bit value in the
range −127 to 127 with 2 fractional bits, positive for a bit that is more
likely 0. TUSER is constant over a tile.

.. list-table:: LLR stream TUSER
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[15:0]``
     - rnti
     - UE of the allocation
   * - ``[23:16]``
     - slot
     - slot number
   * - ``[27:24]``
     - symbol
     - symbol index
   * - ``[91:28]``
     - time
     - symbol timestamp
   * - ``[92]``
     - erase
     - the tile was erased and its LLRs are zero

Latency
-------

With the sink always ready, the last LLR beat of a tile is accepted exactly
``SLV_TILE_LAT`` cycles after the handshake of the RE beat that completes the
tile, and the tile's beats are accepted in consecutive cycles ending there.
The figure is stated in the specification, section Latency.

Registers
---------

.. include:: registers.rst

Dropped quality records
-----------------------

Every tile that a lane detects, erased or not, gives one quality record. The
record reaches the statistics unit ``SLV_LANE_IN_LAT + SLV_ST_REC_LAT`` cycles
after the tile is issued (194 cycles with the current latencies), and it
belongs to the accumulator set of its slot number's parity. After the commit
that ends slot ``S`` in cycle ``C``, the set of ``S`` drains for 256 cycles and
is then closed until the page of ``S`` is placed, 2,336 cycles after the
commit, or later while another page is still being formed. The states and
their cycles are given in the quality statistics unit chapter, section Set
states.

A record is dropped when, in the cycle in which it arrives, one of the
following holds for its set:

- the set is closed (cycles ``C + 257`` up to and including the placement
  cycle of the page of ``S``);
- the set is in drain (cycles ``C + 1`` to ``C + 256``) and the record's slot
  is not ``S``;
- the set is open and the record's slot is the set's ignored slot.

A commit of a slot of the set's parity that finds at least one valid entry in
its table while the set is draining or closed forms no page, and its slot
becomes the set's ignored slot. The next commit that forms a page for the set
removes the ignored slot.

With slots of normal length no record is ever dropped. Drops occur only when
commits of slots of the same parity come closer together than the drain and
the formation of a page.

Every dropped record adds 1 to counter STATS_DROPPED and sets IRQ_STATUS bit
STATS_DROPPED, whether the record is erased or not. The records of up to three
lanes can arrive in one cycle, and all of a cycle's dropped records are counted
together. The counter and the status bit change at the edge that ends the cycle
after the arrival. The counter saturates at ``0xFFFFFFFF``, and the status bit
is set by every drop, also when the counter is saturated.

The event log takes one STATS_DROPPED record per slot rather than one per
dropped record. In a cycle with dropped records, the record of the lowest lane
among them is the candidate. The candidate is sent to the log when no
STATS_DROPPED record has been sent since reset, or when its slot differs from
the slot of the last one sent, whether that one was kept or lost. The record
holds the candidate's allocation and slot, and its stamp is ``time_count`` of
the arrival cycle. The other dropped records of that cycle are counted but not
considered for the log. A slot number that is dropped again 256 slots later,
with no other slot dropped in between, is therefore not logged a second time.

A dropped record adds to no sum and to neither the tiles nor the erased count
of any page, and the page of ``S`` is not affected. The slot of the dropped
records loses them. If its own commit found its set draining or closed, no page
is formed for it. Otherwise its page is formed from the records that its set
accepted, so the tiles and erased words of its allocations fall short by the
dropped records.
