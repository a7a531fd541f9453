A priori input plan
===================

The a priori input is not built, and this chapter fixes its interfaces ahead of
the RTL. None of the ports, registers, fields and unit signals below exists in
the RTL, the include files, the register header or the interface document yet.
They move into the interface document, the register map and the unit chapters
as the RTL lands, and this chapter then shrinks to what is still planned. The
arithmetic of the search with priors is that of the prior-aware search chapter,
and its bit-exact model (``dv/model/prior_model.py``) is the reference for
every value that the lanes compute from priors.

Replays
-------

A replay is a second detection of the REs of one allocation in one symbol,
with a priori LLRs that the decoder returns for the bits of that symbol. The
upstream sends the REs again on the RE stream as a replay packet and the
priors on the new prior stream as a prior packet. The ingest joins the two
tile by tile. The lane ranks the search's paths by distance plus a penalty
formed from the priors, and the soft-output unit subtracts the tile's own
priors, so the replay's LLR packet carries extrinsic LLRs. A live symbol
carries no priors and is detected as before, bit for bit.

Each symbol period of the RE stream has two sections. The live section starts
at the symbol strobe and holds the live symbol, all 3,276 subcarriers. The
replay section follows it and holds zero or more replay packets, one after the
other. A replay packet holds every subcarrier of one allocation's PRB range in
one symbol of the current or the previous slot, in increasing order, with TLAST
on its last beat. Its TUSER names the allocation, the symbol, the source slot
and a sequence number that the upstream increments by one from one replay
packet to the next, modulo 256.

The replay section opens in the cycle after the live symbol has ended, which is
the cycle after the handshake of the beat by which the ingest ends it, or the
cycle after the issue of its last erased tile when it ended early. It stays open
up to the cycle before the next symbol strobe (or slot strobe) is sampled high.
The live symbol of a period is the one whose index is that of the period's
strobe, in the active slot, so a late live symbol or one detected under another
index opens no replay section.

The prior stream carries one prior packet per replay packet, in the same order.
A prior packet leads its replay. Its first beat should be at the head of the
prior stream when the replay's first beat reaches the RE port, and a register
(PRIOR_WAIT) bounds how long the ingest waits for it otherwise.

The detector keeps the allocation table and the channel and whitening banks of
the previous slot, so the last symbols of a slot can still be replayed during
the first symbols of the next one.

Ports
-----

The prior stream is new, and the RE and LLR streams get wider TUSER. The other
ports do not change.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_re_tuser``
     - in
     - 18
     - symbol index, and for a replay the replay flag, source, allocation and
       sequence number (was 4 bits wide)
   * - ``s_prior_tvalid``, ``s_prior_tready``
     - in, out
     - 1, 1
     - prior stream handshake
   * - ``s_prior_tdata``
     - in
     - 128
     - sixteen 8-bit a priori LLRs, LLR ``k`` at ``[8k+7:8k]``
   * - ``s_prior_tkeep``
     - in
     - 16
     - valid bytes, the lowest ``n`` bytes of a partial beat, not used by the
       detector
   * - ``s_prior_tlast``
     - in
     - 1
     - last beat of a prior packet
   * - ``s_prior_tuser``
     - in
     - 18
     - packet fields, see below
   * - ``m_llr_tuser``
     - out
     - 103
     - beat fields, with the replay flag, the no-prior flag and the sequence
       number added (was 93 bits wide)

``s_prior_tready`` follows the reset rule of the other ready outputs. It is
low while ``rst_n`` is low and until the fourth rising edge of ``clk`` after
``rst_n`` rises, and the first prior beat can be taken on that edge.

RE stream TUSER
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[3:0]``
     - symbol
     - symbol index of a live symbol, or the replayed symbol of a replay
   * - ``[4]``
     - replay
     - 1 on the beats of a replay packet, 0 on a live symbol
   * - ``[5]``
     - source
     - slot of a replay: 0 the current slot, 1 the previous slot
   * - ``[9:6]``
     - alloc
     - allocation index of a replay in its source slot's table
   * - ``[17:10]``
     - seq
     - sequence number of a replay

TUSER is constant over a packet. On a live symbol bits ``[17:5]`` are ignored,
so a source that drives bits ``[17:4]`` to zero sends live symbols as in
earlier releases.

Prior stream TUSER
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[3:0]``
     - symbol
     - the replay's symbol
   * - ``[4]``
     - sop
     - set on the first beat of a packet only
   * - ``[5]``
     - source
     - the replay's source
   * - ``[9:6]``
     - alloc
     - the replay's allocation index
   * - ``[17:10]``
     - seq
     - the replay's sequence number

The fields other than sop repeat those of the replay and are constant over the
packet. The start flag lets the ingest find the next packet after a reset or
after a packet that lost its TLAST, without dropping the whole next packet. A
beat with sop always starts a new packet, also inside another one.

LLR stream TUSER
~~~~~~~~~~~~~~~~

Bits ``[92:0]`` keep their meaning for live tiles. For a replay tile they hold
the fields listed here.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content for a replay tile
   * - ``[15:0]``
     - rnti
     - UE of the allocation in the source slot's table
   * - ``[23:16]``
     - slot
     - source slot number
   * - ``[27:24]``
     - symbol
     - the replayed symbol
   * - ``[91:28]``
     - time
     - timestamp of the symbol period in which the replay's first beat was
       taken (``time_count`` at that period's symbol strobe)
   * - ``[92]``
     - erase
     - the tile was erased and its LLRs are zero
   * - ``[93]``
     - replay
     - 1 for a replay tile, 0 for a live tile
   * - ``[94]``
     - noprior
     - the tile was detected without its priors (zero priors), 0 for a live
       tile
   * - ``[102:95]``
     - seq
     - the replay's sequence number, 0 for a live tile

The sequence number lets the decoder tell which replays were dropped without
counting packets.

Localparams
~~~~~~~~~~~

These localparams are planned for ``rtl/include/slv_axis.vh``,
``slv_params.vh``, ``slv_tile_desc.vh`` and ``slv_irc.vh``. Existing names keep
their values unless the table gives a new one.

.. list-table::
   :header-rows: 1
   :widths: 30 40 10 20

   * - Localparam
     - Definition
     - Value
     - Meaning
   * - ``SLV_SEQ_W``
     - 8
     - 8
     - sequence number
   * - ``SLV_RU_SYM_LSB``
     - 0
     - 0
     - RE TUSER symbol
   * - ``SLV_RU_REPLAY_LSB``
     - ``SLV_RU_SYM_LSB + SLV_SYM_W``
     - 4
     - RE TUSER replay flag
   * - ``SLV_RU_SRC_LSB``
     - ``SLV_RU_REPLAY_LSB + 1``
     - 5
     - RE TUSER source
   * - ``SLV_RU_ALLOC_LSB``
     - ``SLV_RU_SRC_LSB + 1``
     - 6
     - RE TUSER allocation
   * - ``SLV_RU_SEQ_LSB``
     - ``SLV_RU_ALLOC_LSB + SLV_ALLOC_W``
     - 10
     - RE TUSER sequence number
   * - ``SLV_RE_USER_W``
     - ``SLV_RU_SEQ_LSB + SLV_SEQ_W``
     - 18
     - RE TUSER width (was ``SLV_SYM_W``)
   * - ``SLV_PU_SYM_LSB``
     - 0
     - 0
     - prior TUSER symbol
   * - ``SLV_PU_SOP_LSB``
     - ``SLV_PU_SYM_LSB + SLV_SYM_W``
     - 4
     - prior TUSER start flag
   * - ``SLV_PU_SRC_LSB``
     - ``SLV_PU_SOP_LSB + 1``
     - 5
     - prior TUSER source
   * - ``SLV_PU_ALLOC_LSB``
     - ``SLV_PU_SRC_LSB + 1``
     - 6
     - prior TUSER allocation
   * - ``SLV_PU_SEQ_LSB``
     - ``SLV_PU_ALLOC_LSB + SLV_ALLOC_W``
     - 10
     - prior TUSER sequence number
   * - ``SLV_PRIOR_USER_W``
     - ``SLV_PU_SEQ_LSB + SLV_SEQ_W``
     - 18
     - prior TUSER width
   * - ``SLV_LU_REPLAY_LSB``
     - ``SLV_LU_ERASE_LSB + 1``
     - 93
     - LLR TUSER replay flag
   * - ``SLV_LU_NOPRIOR_LSB``
     - ``SLV_LU_REPLAY_LSB + 1``
     - 94
     - LLR TUSER no-prior flag
   * - ``SLV_LU_SEQ_LSB``
     - ``SLV_LU_NOPRIOR_LSB + 1``
     - 95
     - LLR TUSER sequence number
   * - ``SLV_LLR_USER_W``
     - ``SLV_LU_SEQ_LSB + SLV_SEQ_W``
     - 103
     - LLR TUSER width (was 93)
   * - ``SLV_PRIOR_LLR_W``
     - 8
     - 8
     - prior LLR code, signed
   * - ``SLV_PRIOR_LLR_FRAC``
     - 2
     - 2
     - fractional bits of a prior code
   * - ``SLV_PRIOR_VEC_W``
     - ``SLV_LLR_VEC_N * SLV_PRIOR_LLR_W``
     - 256
     - priors of one vector
   * - ``SLV_PRIOR_TILE_W``
     - ``SLV_TILE_VEC * SLV_PRIOR_VEC_W``
     - 1024
     - prior word of one tile
   * - ``SLV_PGAIN_W``
     - 8
     - 8
     - prior gain mantissa
   * - ``SLV_PGAIN_EXP_W``
     - 6
     - 6
     - prior gain exponent, signed
   * - ``SLV_PRIOR_SCALED_W``
     - 22
     - 22
     - scaled prior magnitude, 8 fractional bits
   * - ``SLV_PEN_TABLE_W``
     - ``SLV_KB_POINTS * SLV_PED_W``
     - 384
     - penalty word of one level
   * - ``SLV_KB_PAIRS``
     - ``SLV_KB_POINTS * (SLV_KB_POINTS - 1) / 2``
     - 120
     - point pairs of one level
   * - ``SLV_POFF_W``
     - 26
     - 26
     - prior offset of one pair, signed
   * - ``SLV_POFF_TABLE_W``
     - ``SLV_KB_PAIRS * SLV_POFF_W``
     - 3120
     - prior offset word of one level
   * - ``SLV_PSTEP_TABLE_W``
     - ``2 * SLV_KB_PAIRS``
     - 240
     - penalty step signs of one level
   * - ``SLV_THR_W``
     - 25
     - 25
     - child threshold, signed, 7 fractional bits
   * - ``SLV_DREC_W``
     - 3
     - 3
     - reciprocal of a diagonal element, significant bits
   * - ``SLV_RPL_START_LAT``
     - 6
     - 6
     - cycles from a replay's first examination to its first beat, at least
   * - ``SLV_SREC_LAT``
     - 20
     - 20
     - cycles from a commit until the scale reciprocals are ready
   * - ``SLV_RPL_PRB_CYCLES``
     - ``SLV_LANE_PERIOD * SLV_TILES_PER_PRB / SLV_NUM_LANE``
     - 40
     - cycles per replayed PRB at the lane rate
   * - ``SLV_NUM_BANK``
     - 3
     - 3
     - channel and whitening banks (was 2)
   * - ``SLV_BANK_W``
     - 2
     - 2
     - bank index (was 1)

Prior packets
-------------

A prior packet has the beats of the LLR packet that the replay produces, one
for one. Tiles follow in increasing order. Within a tile the priors are in
codeword order, data RE in increasing subcarrier order, then layer, then NR bit
index b0 first, packed densely. Each tile starts a new beat, and only a tile's
last beat may be partial. A tile with ``n`` valid vectors has ``ceil(n x layers
x bits / 16)`` beats, the count of ``slv_tile_beats``, where bits is 2, 4, 6 or
8. Prior ``k`` of beat ``j`` of a tile is LLR ``q = 16j + k`` of the tile,
which belongs to the ``floor(q / (layers x bits))``-th valid vector, layer
``floor((q mod (layers x bits)) / bits)`` and NR bit ``q mod bits``. Bytes past
the tile's last prior are ignored. No priors are sent for padded vectors (the
even subcarriers of a DMRS symbol with data mode 1).

A prior is a signed 8-bit code with 2 fractional bits in the format and scale
of the allocation's output LLRs, so the decoder can return code ``c`` for the
bit that it received as code ``c``. Code ``c`` stands for ``c / 4`` times the
LLR scale of the allocation's entry in the source slot's table, and a positive
code favours bit 0. Code −128 is not produced by the output unit and is used as
it stands.

Replay start
------------

A replay's first beat is examined in cycle ``s0``, the first cycle in which all
of the following hold:

- the replay section is open;
- the beat at the RE port is valid and has the replay flag set;
- the previous replay, if any, has issued its last tile, its cut tail included;
- at least ``SLV_SREC_LAT`` cycles have passed since the last commit.

The ingest then resolves the source, latches the descriptor, forms the prior
gain and settles the priors, and takes the first beat in cycle ``h``. It takes
no RE beat of the replay before ``h``.

Resolution and latch
~~~~~~~~~~~~~~~~~~~~

In cycle ``s0`` the source flag is resolved to an absolute slot and bank:
current names the active slot and bank, and previous names the previous slot
and bank. The entry at the replay's allocation index in that slot's table is
latched with the slot number, the bank index, the timestamp and cycle stamp of
the latest symbol strobe, the symbol and the sequence number. Every tile of the
replay is built from the latch, a cut tail included, so a commit during the
replay changes none of them. A commit cannot fall between ``s0`` and ``h``,
because a commit needs a slot strobe and the strobe closes the replay section.

The replay is invalid when any of the following holds:

- the source is previous and no previous table exists;
- the entry is not valid in the source table;
- the symbol lies outside the entry's symbol range or is 14 or 15;
- the symbol is a DMRS symbol of an entry with DMRS data mode 0.

An invalid replay is dropped as the error table describes, and its first beat
is taken in cycle ``h = s0 + SLV_RPL_START_LAT``.

Prior gain
~~~~~~~~~~

The prior gain brings a prior code to distance units, as ``prior_gain`` of the
model computes it, ``nvar / (c^2 x scale)``, or ``2^(2e) / (c^2 x scale)``
for a tile of an allocation with IRC on. The gain
is an 8-bit mantissa ``G`` and a signed 6-bit exponent ``g``, and a scale code
of 0 or a noise variance code of 0 gives ``G = 0``. The exponent range of every
plain and IRC gain of the formats is −16 to 14.

The reciprocal of each entry's LLR scale is formed by the host after every
commit, through one Newton-Raphson reciprocal unit for the 16 entries of the
new active table, and is ready ``SLV_SREC_LAT`` cycles after the commit. It
stays with the entry when the entry moves to the previous table. The ingest
reads the noise variance code of the allocation from the source bank of the
channel store, forms the mantissa and the exponent without ``2e`` from the
latch, and adds ``2e`` of each tile's PRB for an IRC tile when it assembles
the tile's descriptor. The entry and channel store reads and three stages of
products and normalization fit in the ``SLV_RPL_START_LAT`` cycles before
``h``. The scale reciprocal is formed once per entry rather
than per replay, because a replay's start should not wait for a reciprocal
unit.

Settlement
~~~~~~~~~~

A valid replay's priors are settled once, in cycle ``e``, by the first of the
following to happen at or after ``s0``:

- join: a prior packet whose first beat carries the replay's sequence number,
  source, allocation and symbol is at the head of the prior stream;
- later packet: a packet that is 1 to 127 sequence numbers after the replay is
  at the head, and the ingest is not resynchronizing after a reset;
- bound: cycle ``s0 + PRIOR_WAIT`` is reached.

A joined replay uses the packet's priors. Otherwise the replay is detected with
zero priors, its tiles carry the no-prior flag, and the later packet, if
any, stays at the head for its replay. A later packet ends the wait at once
because the prior stream is in replay order, so the replay's own packet can no
longer arrive. A packet that arrives exactly in cycle ``s0 + PRIOR_WAIT`` is
still joined.

The first beat is taken in cycle ``h = max(e, s0 + SLV_RPL_START_LAT)``. A
first beat is never taken in a strobe cycle, so a symbol strobe sampled high in
a cycle from ``s0`` to ``h`` leaves the replay unstarted, and it is dropped as
a replay beat where the live symbol is expected. The replay is admitted when

``(h − c) + SLV_RPL_PRB_CYCLES x prb_count <= REPLAY_WINDOW``

where ``c`` is the cycle of the latest symbol strobe, the difference is taken
modulo 2\ :sup:`32` and ``prb_count`` comes from the latched entry. Three tiles
per PRB at three tiles per 40 cycles give one PRB per 40 cycles. The test is
made at ``h`` and not at ``s0``, so that the wait for the priors cannot push an
admitted replay past the window. A replay that is not admitted is dropped
whole, its joined prior packet with it.

Sequence numbers
----------------

The ingest keeps the sequence number of the last replay whose first beat it has
taken, dropped replays included. It is updated in cycle ``h`` of every replay,
and in the first-beat handshake of a replay dropped as a section error. A
number ``x`` is behind a number ``y`` when ``(y − x) mod 256`` is 1 to 128, and
after ``y`` when ``(x − y) mod 256`` is 1 to 127.

A prior packet is examined in the first cycle in which its first beat (sop set)
is valid at the head of the stream. While no replay is being settled, a head
packet whose sequence number equals or is behind the last one is stale and is
dropped, one beat per cycle from that cycle up to and including its TLAST
beat. Any other head packet waits. While replay ``N`` is being settled, a
head packet behind ``N`` is stale and dropped, one with sequence number ``N``
but another source, allocation or symbol is dropped as stale too, and the
others settle the replay as above. The wait bound keeps counting while stale
packets are dropped.

After a reset no sequence number is known, and the ingest resynchronizes. A
stale head is recognized only once a replay's first beat has been taken, and
during the settlement of a replay a head packet that does not join it is
dropped, a later one included. The first join ends the resynchronization. This
is the rule that priors are dropped after a reset until one matches the first
admitted replay, decided at the join, because admission is only decided after
the settlement.

Tiles and the join
------------------

A replay packet has ``12 x prb_count`` beats, the subcarriers of the entry's
PRB range from ``12 x start_prb`` on. The ingest counts them and forms tiles
by the rules of a live symbol. Each tile of the range carries data, with the
valid mask ``1111``, or ``1010`` in a DMRS symbol of an entry with data mode
1. Channel valid bits, noise reciprocals and whitening entries are read from
the latched bank. The IRC tile check uses the latched entry's IRC bit and the
whitening entry of the latched bank.

The prior beats of tile ``k`` are taken into a one-tile buffer in the ingest,
from the cycle after the issue of tile ``k − 1``, or from ``h`` for tile 0. The
tile's last prior beat and the RE beat that completes the tile are taken
together, in one cycle in which the dispatcher can issue the tile. That cycle
is the issue cycle ``t``. The prior beats before the last one can arrive before
or after the tile's RE beats.

.. list-table:: Ready of a joined replay's beats
   :header-rows: 1

   * - Beat
     - TREADY is high when
   * - RE beat of tile ``k`` that does not complete it
     - tile ``k − 1`` has been issued
   * - prior beat of tile ``k`` other than its last
     - tile ``k − 1`` has been issued
   * - completing RE beat of tile ``k``
     - ``s_prior_tvalid`` with the tile's last prior beat, the tile's other
       beats taken, and ``dsp_can_issue``
   * - last prior beat of tile ``k``
     - ``s_re_tvalid`` with the completing RE beat, the tile's other beats
       taken, and ``dsp_can_issue``

The two ready outputs of the join depend on the other stream's TVALID in the
same cycle, and neither depends on TDATA. The upstream must drive each
stream's TVALID without waiting for a handshake on the other stream, or the
join can deadlock. A replay settled without priors takes no prior beats, and
its completing beats wait only for the dispatcher.

At issue the ingest unpacks the tile's priors into the prior word, with vector
``v``, layer ``l`` and NR bit ``b`` at bits ``[8(32v+8l+b)+7 : 8(32v+8l+b)]``,
the order of ``soft_llr`` per vector. Padded vectors, inactive layers, bits
beyond the modulation, live tiles and tiles without priors give zero codes.

The beat size allows one tile of eight prior beats every eight cycles, which is
the dispatcher's spacing, so a prior stream at one beat per cycle never slows a
replay below the lane rate.

LLR packets and latency
-----------------------

A replay gives one LLR packet, its tiles in increasing order, with TLAST on
the last beat of the replay's last tile. Packets leave in issue order, live and
replay packets alike. The deadline of a replay is the latched entry's deadline,
counted from the latest symbol strobe at ``s0``, and the late-output check
compares the TLAST beat with it as for a live allocation.

The tile latency of a replay tile is ``SLV_TILE_LAT``, 200 cycles, the figure
of a live tile. It is counted from the handshake of the RE beat that
completes the tile, which is also the handshake of the tile's last prior beat.
An erased tile of a cut tail is counted from its issue cycle, as an erased tile
after an early end.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Prior packet at the head in cycle ``s0`` or earlier
     - joined in ``s0``, first beat taken in ``s0 + SLV_RPL_START_LAT``
   * - Prior packet reaching the head ``d`` cycles after ``s0``,
       ``d <= PRIOR_WAIT``
     - joined in ``s0 + d``, first beat taken in
       ``max(s0 + d, s0 + SLV_RPL_START_LAT)``
   * - Prior packet reaching the head after ``s0 + PRIOR_WAIT`` (late)
     - replay without priors. The packet is stale when it reaches the head
       and is dropped
   * - Prior packet lost, no later packet
     - replay without priors, settled in ``s0 + PRIOR_WAIT``
   * - Packet of a later replay at the head (lost packet in between)
     - replay without priors, settled in the cycle the later packet is
       examined. The later packet waits for its replay
   * - Stale packets at the head during the settlement
     - dropped one beat per cycle, the next head examined after each TLAST
   * - Prior packet ending early (TLAST before the replay's last prior beat)
     - the beat with TLAST is taken as an ordinary beat. The tile in which it
       falls, unless it is that tile's last beat, and the later tiles of the
       replay get zero priors and the no-prior flag, and their completing
       beats wait only for the dispatcher
   * - Beat with sop inside a joined packet
     - the packet ended before it, as a packet ending early. The sop beat is
       not taken and is examined as the next head
   * - Prior packet running long, or its TLAST missing
     - the replay's last tile joins as usual, and the beats after it are
       dropped up to and including a TLAST beat, or up to a sop beat, which
       is not taken
   * - Replay dropped (invalid, not admitted or section error) with its packet
       at the head
     - the packet is dropped too when it carries the replay's sequence number
       in the cycle of the replay's first-beat handshake (invalid, section
       error), or when it was joined (not admitted, or a section error after
       the join)
   * - Replay in progress at a symbol strobe (first beat taken, last tile not
       issued)
     - cut. Tiles issued up to and including the strobe cycle are normal. The
       rest, a partly received tile included, are issued as erased tiles with
       the no-prior flag from the latch, from the cycle after the strobe, as
       the dispatcher allows. The replay's remaining RE beats and the rest of
       its prior packet are dropped up to their TLAST beats, also while the
       tail is issued. The next live symbol's first beat waits until the last
       tail tile has been issued
   * - Replay at a symbol strobe in a cycle from ``s0`` to ``h``, ``h``
       included
     - the replay has not started, because a first beat is never taken in a
       strobe cycle. It is a replay beat where the live symbol is expected and
       is dropped as a section error, its joined packet with it
   * - Replay cut at a slot strobe, commit due during the tail
     - the cut replay does not hold the commit, which takes place while the
       tail is issued. The tail uses the latch, and its tiles make no channel
       store or whitening store read, so they never read the bank that the
       commit turned into the write bank
   * - Commit and a replay's source
     - the source is resolved in ``s0``. At a commit the banks rotate (active
       to previous, write to active, previous to write and cleared), and the
       tables rotate likewise (active to previous, pending to active). A
       replay in progress at a commit is always a cut tail, because the slot
       strobe cuts it
   * - Retag of the write bank (second slot strobe before a commit)
     - no effect on replays. The active and previous banks are never retagged
   * - Replay whose first beat arrives less than ``SLV_SREC_LAT`` cycles after
       a commit
     - waits at the port until then. This happens only after a live symbol 0
       that ended early
   * - Replay beat where the live symbol is expected
     - the replay packet is dropped up to its TLAST at one beat per cycle,
       counted once per packet
   * - First beat of the next live symbol in the replay section
     - waits at the port for its strobe or commit, as a source that runs
       ahead of the strobes always does, and holds the replays behind it
   * - Live beat inside a replay (replay flag clear before the replay's count
       ends)
     - the replay ends early and its remaining tiles are issued as erased
       tiles with the no-prior flag. The live beat then waits as the first
       beat of a live symbol
   * - Replay beat with another sequence number, source, allocation or symbol
       before the count ends
     - the replay ends early as above, and the beat is examined as the next
       replay's first beat
   * - TLAST before the replay's last beat
     - the beat is taken and the replay ends with it. The remaining tiles are
       issued as erased tiles with the no-prior flag
   * - No TLAST on the replay's last beat
     - the replay ends by count. Later beats with the same TUSER are dropped up
       to and including a TLAST beat
   * - Admission exactly at the window
     - ``(h − c) + 40 x prb_count = REPLAY_WINDOW`` is admitted, one cycle
       more is not
   * - Reset during a replay, a settlement or a prior packet
     - the ingest drops RE beats until a beat with TLAST has passed or a
       symbol strobe has been seen, and prior beats until a beat with sop. The
       tables and the last sequence number are cleared and the ingest
       resynchronizes. An LLR packet in progress ends without TLAST
   * - Replay tile whose channel tile is not valid in the latched bank, or
       that fails the IRC tile check
     - erased, its priors are still joined and taken, and its no-prior flag is
       clear
   * - Replay tiles and the quality statistics
     - replay tiles give quality records as live tiles do. Their records
       carry a replay flag and the statistics unit ignores them before any
       drop rule, so they are neither accumulated nor counted as dropped

A cut or early-ended replay keeps its LLR packet length, because all tiles of
its range are issued. The rest of its joined prior packet is dropped up to its
TLAST beat, or up to a sop beat, which is not taken, and this is not counted as
a prior packet of the wrong length. A replay raises no late-input event, and a
cut is not a symbol in progress for the late-input check. The live symbol that
waits behind a cut tail can raise a late-input event of cause 0.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Condition
     - Action
     - Reported
   * - Invalid replay (see Resolution and latch)
     - Dropped up to TLAST, its prior packet with it if at the head
     - REPLAY_INVALID counter, event and IRQ bit REPLAY_DROPPED
   * - Replay not admitted by the window
     - Dropped whole at ``h``, with its joined prior packet
     - REPLAY_WINDOW counter, event and IRQ bit REPLAY_DROPPED
   * - Replay beat where the live symbol is expected
     - Dropped up to TLAST, its prior packet with it if at the head
     - REPLAY_SECTION counter, IRQ bit REPLAY_DROPPED
   * - Stale prior packet, or one with the replay's sequence number and other
       fields, or one dropped while resynchronizing
     - Dropped up to TLAST
     - PRIOR_STALE counter, IRQ bit PRIOR
   * - No prior packet settled (bound reached or a later packet at the head)
     - Replay detected with zero priors, no-prior flag on its tiles
     - PRIOR_MISSING counter, event and IRQ bit PRIOR
   * - Prior packet ending early, running long or without TLAST
     - As in Where requests meet
     - PRIOR_LENGTH counter, IRQ bit PRIOR
   * - Replay ended early (early TLAST, a live beat, another replay's beat) or
       without TLAST
     - As in Where requests meet
     - REPLAY_FRAMING counter, IRQ bit REPLAY_FRAMING
   * - Replay in progress at a symbol strobe
     - Cut, erased tail from the latch
     - REPLAY_CUT counter, event and IRQ bit REPLAY_CUT
   * - Reset during a replay or a prior packet
     - Drop until the next start on both streams
     - none

Erased replay tiles count in ERASED_TILE, and all replay tiles count in
TILE_ISSUED and REPLAY_TILE. A tile erased by the IRC tile check counts in
IRC_MISMATCH as a live tile does.

Registers
---------

The additions go into the holes ``0x084`` to ``0x0FC`` and ``0x800`` to
``0xFFC`` of the present map. They follow the map's conventions of 32-bit
words, PSTRB merging, PSLVERR for a write to a read-only register and unlisted
bits reading as 0. Counters, interrupt bits and event records keep their
present numbers, and the new ones follow them. The minor release number in ID
becomes 1 (``0x534C0101``) when the feature lands, so software can tell whether
replays are supported.

.. list-table:: Register map additions
   :header-rows: 1
   :widths: 16 20 10 14 40

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - ``0x084``
     - REPLAY_WINDOW
     - RW
     - 0
     - ``[15:0]`` cycles after a symbol strobe by which a replay's tiles must
       be issued at the lane rate
   * - ``0x088``
     - PRIOR_WAIT
     - RW
     - 0
     - ``[15:0]`` cycles a replay waits for its prior packet
   * - ``0x08C``
     - REPLAY_STATUS
     - RO
     - 0
     - previous table and sequence number state, see below
   * - ``0x0C0 + 4(n − 16)``
     - CNT\ *n*
     - RO
     - 0
     - event counter ``n`` (16 to 24), 32 bits, wrapping
   * - ``0x800 + 16e + 4w``
     - PREVIOUS
     - RO
     - 0
     - word ``w`` (0 to 3) of previous entry ``e`` (0 to 15), layout of the
       allocation entries

The holes are then ``0x090`` to ``0x0BC``, ``0x0E4`` to ``0x0FC`` and
``0x900`` to ``0xFFC``. CNT_CLEAR widens to ``[24:0]``, bit ``n`` clearing
counter ``n``, and IRQ_STATUS and IRQ_MASK widen to ``[17:0]``.

REPLAY_WINDOW is 0 after reset, so all replays are dropped as not admitted
until software sets it. No default fits, because the symbol period is the
radio timer's and tests shorten it. The window should close before the next
symbol strobe by the margin that software allows for stalls of the RE source
and the sink, and by at least 40 cycles, because an admitted replay's first
tile can wait up to 40 cycles for its lane behind a live symbol and a replay
still issuing at the strobe is cut. PRIOR_WAIT is 0 after reset, which asks
the prior packet to lead its replay.

The ingest samples REPLAY_WINDOW in cycle ``h`` and PRIOR_WAIT in cycle
``s0``.

.. list-table:: REPLAY_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[7:0]``
     - prev_slot
     - slot number of the previous table, 0 when none exists
   * - ``[8]``
     - prev
     - a previous table exists, set by the second commit after reset
   * - ``[23:16]``
     - last_seq
     - sequence number of the last replay whose first beat was taken
   * - ``[24]``
     - seq_seen
     - a replay's first beat has been taken since reset
   * - ``[25]``
     - synced
     - a prior packet has been joined since reset, which ends the
       resynchronization

The previous table is read-only and holds what the active table held before
the last commit, an invalid entry reading as all zeros. It is visible so that
software and tests can check what a replay of the previous slot resolves to.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Name
     - Counts
   * - 16
     - REPLAY_INVALID
     - invalid replays
   * - 17
     - REPLAY_WINDOW
     - replays not admitted by the window
   * - 18
     - REPLAY_CUT
     - replays cut by a symbol strobe
   * - 19
     - REPLAY_SECTION
     - replay packets dropped where the live symbol was expected
   * - 20
     - REPLAY_FRAMING
     - replays ended early or without TLAST
   * - 21
     - PRIOR_STALE
     - prior packets dropped at the head
   * - 22
     - PRIOR_MISSING
     - replays detected without priors
   * - 23
     - PRIOR_LENGTH
     - prior packets that ended early, ran long or had no TLAST
   * - 24
     - REPLAY_TILE
     - replay tiles issued, cut tails included

Each counts one per packet or replay, and REPLAY_TILE one per tile. Counters
16 to 24 wrap from ``0xFFFFFFFF`` to 0.

.. list-table:: IRQ_STATUS and IRQ_MASK additions
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 14
     - REPLAY_DROPPED
     - an invalid replay, a replay not admitted, or a replay packet dropped as
       a section error
   * - 15
     - REPLAY_CUT
     - a cut replay
   * - 16
     - PRIOR
     - a stale prior packet, a replay without priors, or a prior packet of the
       wrong length
   * - 17
     - REPLAY_FRAMING
     - a replay ended early or without TLAST

REPLAY_TILE, like TILE_ISSUED, sets no status bit.

.. list-table:: Event kinds additions
   :header-rows: 1
   :widths: 6 18 36 40

   * - Kind
     - Name
     - Fields
     - Cycle of the condition
   * - 10
     - REPLAY_INVALID
     - cause (source flag), alloc, symbol, slot (resolved source slot, 0 when
       no previous table exists), rnti (0 for an invalid entry), seq
     - ``h``
   * - 11
     - REPLAY_WINDOW
     - as REPLAY_INVALID
     - ``h``
   * - 12
     - PRIOR_MISSING
     - as REPLAY_INVALID
     - ``e``
   * - 13
     - REPLAY_CUT
     - as REPLAY_INVALID
     - the cycle in which the strobe is sampled high

The records of kinds 10 to 13 carry the sequence number in word 1, bits
``[23:16]``, which is 0 for the other kinds, so a stored record grows by 8
bits. A LATE_OUTPUT or IRC_MISMATCH record of a replay tile has cause 1, its
slot and symbol are those of the tile's TUSER, and it carries the sequence
number as well. Replay framing errors, section errors and prior packet errors
are counted but not logged, because the erase and no-prior flags of the LLR
packet already show the damage per tile.

.. list-table:: Concurrent accesses
   :header-rows: 1
   :widths: 45 55

   * - Meeting
     - Result
   * - REPLAY_WINDOW write completing in cycle ``h − 1`` or earlier
     - the admission at ``h`` uses the written value
   * - PRIOR_WAIT write completing in cycle ``s0 − 1`` or earlier
     - the replay's bound uses the written value
   * - Read of PREVIOUS or REPLAY_STATUS in a commit cycle
     - the values before the commit
   * - CNT_CLEAR bit ``n`` (16 to 24) in the cycle counter ``n`` increments
     - cleared first, then counted, so the counter reads 1

Unit interfaces
---------------

Host and timing controller
~~~~~~~~~~~~~~~~~~~~~~~~~~

``slv_host_tables`` gets the previous table (16 entries of ``SLV_AE_W`` bits in
flops) and a scale reciprocal of 22 bits per entry of the active and previous
tables, in the noise reciprocal format. At a commit the active table and its
reciprocals move to the previous table and the pending table becomes active.
The reciprocals of the new active table are formed in the ``SLV_SREC_LAT``
cycles after the commit, and ``host_srec_ready`` is low until then. After
reset, and until the second commit, no previous table exists.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Width
     - Content
   * - ``host_prev_table``
     - host, ingest
     - 16 x ``SLV_AE_W``
     - previous table
   * - ``host_act_srec``, ``host_prev_srec``
     - host, ingest
     - 16 x 22
     - scale reciprocals of the active and previous entries
   * - ``host_srec_ready``
     - host, ingest
     - 1
     - the active reciprocals are formed
   * - ``host_replay_window``, ``host_prior_wait``
     - host, ingest
     - 16, 16
     - REPLAY_WINDOW and PRIOR_WAIT
   * - ``tm_prev_valid``, ``tm_prev_slot``
     - timing, ingest and host
     - 1, 8
     - a previous table exists, and its slot number

Channel store and whitening store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both stores get a third bank and keep one bank state, ``cs_act_bank_q``,
counting modulo 3. The write bank is the bank after the active bank and the
previous bank the one before it. At the end of a commit cycle the write bank
becomes active, the active bank becomes previous, and the previous bank
becomes the write bank with every valid bit cleared in both stores. A retag
clears the write bank only. The channel store also keeps each allocation's
16-bit noise variance code per bank, next to its reciprocal, because the prior
gain of a plain tile needs nvar itself.

.. list-table::
   :header-rows: 1

   * - Signal
     - Change
   * - ``ing_cs_bank``
     - new, the bank of the ingest's lookup (``SLV_BANK_W``)
   * - ``cs_nvar``
     - new, the allocation's noise variance code in the looked-up bank, with
       ``cs_tile_valid`` and ``cs_nrec``
   * - ``dsp_cs_bank``
     - new, the bank of the dispatcher's read, from the tile's descriptor
   * - ``ws_rd_bank``
     - new, the bank of the ingest's whitening read
   * - ``cs_act_bank``, ``cs_prev_bank``
     - the active bank as before, and the new previous bank, for the ingest's
       resolution

Writes go to the write bank and reads to the active or previous bank, so the
single-port macros never see a read and a write in one cycle. An erased tile
of a cut tail makes no read (``dsp_cs_rd`` low), and the ingest makes no
whitening read for it, because its latched bank can be the new write bank.

RE ingest
~~~~~~~~~

The ingest keeps the section state, the replay latch, the last sequence number
and the resynchronization flag. Its one-tile prior buffer holds up to seven
beats, and the eighth is taken at issue. The prior gain is formed by a small
pipeline (``slv_prior_gain``) in the cycles between ``s0`` and ``h``.

.. list-table:: Tile descriptor additions
   :header-rows: 1

   * - Field
     - Localparam of the position
     - Bits
     - Content
   * - replay
     - ``SLV_TD_REPLAY_LSB = SLV_TD_WEXP_LSB + SLV_WEXP_W``
     - ``[203]``
     - replay tile
   * - noprior
     - ``SLV_TD_NOPRIOR_LSB``
     - ``[204]``
     - detected without priors
   * - bank
     - ``SLV_TD_BANK_LSB``
     - ``[206:205]``
     - channel and whitening bank of the tile (the active bank for a live
       tile)
   * - seq
     - ``SLV_TD_SEQ_LSB``
     - ``[214:207]``
     - sequence number, 0 for a live tile
   * - pgain
     - ``SLV_TD_PGAIN_LSB``
     - ``[222:215]``
     - prior gain mantissa ``G``
   * - pexp
     - ``SLV_TD_PEXP_LSB``
     - ``[228:223]``
     - prior gain exponent ``g``, signed, ``2e`` included for an IRC tile

``SLV_TD_W`` becomes 229. For a replay tile the existing fields hold: alloc
from the replay's TUSER, rnti, layers, mod, scale and deadline from the
latched entry, slot the source slot, sym the replayed symbol, time and cycle
from the latest symbol strobe at ``s0``, and nrec, irc and wexp from the
latched bank. pgain and pexp are 0 for live tiles and tiles without priors.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Content
   * - ``s_prior_*``
     - in, out
     -
     - prior stream port
   * - ``ing_tile_prior``
     - out
     - ``SLV_PRIOR_TILE_W``
     - prior word of the issued tile, from cycle ``t + 1`` until the next
       issue
   * - ``ing_ev_replay_*``, ``ing_ev_prior_*``
     - out
     -
     - event pulses of the counters 16 to 24, with the record fields of kinds
       10 to 13

Dispatcher
~~~~~~~~~~

The dispatcher passes ``ing_tile_prior`` to the lane bus as
``dsp_lane_prior``, valid with ``dsp_lane_start`` in ``t + 3``, and reads the
channel store in the tile's bank. Its issue rule and credits do not change.

Lane prior store
~~~~~~~~~~~~~~~~

Each lane holds the prior words of its tiles in flight, written from
``dsp_lane_prior`` at ``lane_start`` for each tile (zero for live tiles). The
store shares the descriptor queue's write and soft pointers and has its depth
of 8. It is held in flops as four arrays of 8 x 256 bits, one per vector,
because the vectors are read separately and each array then stays below the
4,096-bit limit for flop arrays. Sharing the pointers keeps one order for the
descriptor fields and the priors of a tile.

.. list-table::
   :header-rows: 1

   * - Access
     - Cycle
     - Content
   * - write
     - ``lane_start``
     - the tile's prior word, and its gain from the descriptor
   * - read by the prior-table unit
     - four cycles, one per vector, after the QR front end has fixed the last
       sorted position and before the next ``lane_start``
     - the newest entry
   * - read by the soft-output unit
     - at each ``kb_cand_start`` of the tile
     - vector ``v``'s 256 bits, on ``soft_in_prior``
   * - free
     - at the fourth ``kb_cand_start`` of the tile, with the soft pointer
     -

Prior-table unit
~~~~~~~~~~~~~~~~

``slv_prior_table`` forms, for each vector of the tile and each active
sorted position ``j``, the level's penalty word and prior offset word, bit-exact
with ``vector_prior`` of the model. Each prior magnitude is scaled by the tile's
gain and saturated to ``SLV_PRIOR_SCALED_W`` bits. The penalty of point ``p``
is the sum of the scaled magnitudes of the level's PAM bits whose prior sign
disagrees with the point's bit, as ``penalty_table`` gives it. The offsets are
the part of the model's thresholds that depends on the diagonal element only
through its reciprocal.

.. list-table::
   :header-rows: 1

   * - Word
     - Layout
     - Content
   * - penalty
     - point ``p`` (``a = 2p − 15``) at ``[24p+23:24p]``
     - unsigned, 8 fractional bits, 0 for points outside the modulation and
       for idle levels
   * - prior offset
     - pair ``(p, p')``, ``p < p'``, at index ``i = p'(p' − 1)/2 + p``, bits
       ``[26i+25:26i]``
     - ``ceil((u(p') − u(p)) / (p' − p))`` saturated at ±2\ :sup:`24`,
       signed, 7 fractional bits, with ``u`` from the diagonal's 3-bit
       reciprocal as in the model. 0 for pairs outside the modulation
   * - penalty step
     - pair ``i`` at ``[2i+1:2i]``
     - sign of ``P(p') − P(p)``: ``01`` positive, ``11`` negative, ``00``
       equal

The words of vector ``v`` are valid from the ``kb_in_valid`` of vector ``v``
until the next one, on one bus per sorted position (``pt_pen[j]``,
``pt_poff[j]``, ``pt_pstep[j]``). For a live tile and a tile without priors
every word is zero. See finding P1 for the timing of vector 0, which the model's
rule for the reciprocal does not meet.

K-best search
~~~~~~~~~~~~~

Each level takes the words of its sorted position when a vector enters the
search and keeps them in a set register indexed by a running vector count
modulo 4, which the paths carry as they carry the tile parity. A set is
used by PE-II, the completion stages, the ranked paths and the last-level
alternatives of that vector at that position, and must be used up within 40
cycles of its load. The K-best chapter must confirm that bound against its
schedule with priors. With the tile constants the level forms the thresholds

``T(p, p') = sat(r (p + p' − 15) + D(p, p'), ±2^23)``

when ``r`` is not 0, and ``T = 2^23 x step(p, p')`` when ``r`` is 0, with
``r`` the diagonal code and ``D`` the prior offset, which is ignored when
``r`` is 0. This equals the model's threshold, because ``|r (p + p' − 15)|``
is below 2\ :sup:`19` and a saturated offset therefore keeps the sum beyond
±2\ :sup:`23`. A
parent ranks point ``p`` ahead of ``p'`` when its cancelled value ``b`` is below
``T(p, p')``, and its children are the first 11 points in rank order. A child's
distance is ``min(parent + floor(e^2 / 64) + P(p), 2^24 − 1)``. With zero words
the thresholds are the midpoints and the order is the Schnorr-Euchner order,
ties included, so live tiles keep their paths. The zero test stays in the
level, because only the level has the final diagonal in time.

Soft-output unit
~~~~~~~~~~~~~~~~

``soft_in_prior`` (256 bits, the vector's 32 prior codes in ``soft_llr``
order) is sampled with ``kb_cand_start``. In the last stage, after unsorting,
each LLR of an active bit of a vector that is not erased becomes
``clamp(x − 32 c, −4095, 4095)``, with ``c`` the bit's prior code. Other LLRs
stay 0. ``SLV_SOFT_LAT`` stays 15. For a live tile the codes are 0, so the
LLRs do not change.

Output unit and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~

The side queue's user field grows to ``SLV_LLR_USER_W`` bits and carries
replay, noprior and seq from the descriptor. The late-output event of a replay
tile has cause 1 and the sequence number. The lane's quality record gets the
descriptor's replay bit, and ``slv_stats`` discards a record with it set
before it applies any drop rule.

Tests
-----

The tests below are required before the feature counts as built. The top-level
tests compare every LLR beat, TKEEP, TLAST and TUSER with the top-level model
extended by this chapter and by ``lane_model`` with ``prior_model``, and read
the counters, status bits and event records at the end.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Test
     - Checks
     - Covers
   * - ``accept_prior_16qam``
     - four layers, three SNRs and priors of mutual information 0.3, 0.6 and
       0.9, 2,000 vectors each: at least 99% of extrinsic signs agree with
       ``ml_maxlog_prior`` and the a posteriori BER is at most 1.25 times the
       reference's
     - acceptance
   * - ``accept_prior_64qam``, ``_256qam``
     - the same against ``kbest_prior`` at K=64, BER ratio only
     - acceptance
   * - ``accept_prior_irc_scale``
     - an IRC allocation at LLR scale 0.75 (code 12) with nonzero priors, at
       16-QAM, held to the figures above against ``whitened_ml_prior``
     - A5, acceptance
   * - ``replay_zero_priors_equal_live``
     - every layer count, modulation, DMRS mode and IRC: a replay with all
       priors zero gives the live pass's LLRs bit for bit, and the no-prior flag
       is clear
     - acceptance
   * - ``replay_exact_latency``
     - 10,000 random live and replay tiles mixed, each last beat
       ``SLV_TILE_LAT`` after its completing RE beat, which is the handshake
       of its last prior beat
     - A1, acceptance
   * - ``replay_full_band_load``
     - a 200-PRB live symbol, 4 layers, 256-QAM, and 60 PRBs of replays in
       each of four symbols, sink ready 80%: no deadline missed, no cut, no
       drop
     - A1, A2, acceptance
   * - ``replay_across_slot``
     - symbols 12 and 13 replayed in symbols 0 and 1 of the next slot while
       estimates for the slot after arrive, with a different table and with
       IRC allocations on both sides of the boundary
     - acceptance, bank rotation
   * - ``kbest_level_latency_with_priors``
     - K-best unit test: per-level and total latency with prior words,
       bit-exact windows against ``kbest_model`` with a prior
     - A1
   * - synthesis of one K-best level
     - one level with the rank logic at the slow corner, before its RTL is
       merged
     - A1
   * - ``prior_lost_late_and_window``
     - a lost prior packet, a late one within and one beyond PRIOR_WAIT, a
       later packet at the head, and a replay too long for the window, each
       followed by a full-band live symbol checked against its deadline
     - A2, PRIOR_MISSING, REPLAY_WINDOW
   * - ``replay_window_boundary``
     - replays whose ``(h − c) + 40 x prb_count`` equals REPLAY_WINDOW and
       exceeds it by one, and REPLAY_WINDOW 0 after reset
     - REPLAY_WINDOW
   * - ``prior_wait_boundary``
     - the prior packet reaching the head in ``s0 + PRIOR_WAIT`` (joined) and
       one cycle later (no priors, then dropped as stale), PRIOR_WAIT 0
     - PRIOR_MISSING, PRIOR_STALE
   * - ``reset_with_replays_in_flight``
     - reset mid-slot during a replay, a settlement and a prior packet, a run
       of dropped replays whose prior packets outrun them, pre-reset packets
       whose numbers look later, then admitted replays against the model, and
       a beat offered in the first cycle of each port after the reset
     - A3, reset
   * - ``replay_cut_by_slot_strobe``
     - a replay of the previous slot cut by a slot strobe with a different
       entry at the same index in the next slot, the commit during the tail,
       and channel packets for the next slot written meanwhile: LLR count and
       TUSER of every beat, and the next slot's estimates intact
     - A4, P2, REPLAY_CUT
   * - ``replay_cut_by_symbol_strobe``
     - a replay cut by a stalled RE source and one cut by a stalled sink, with
       the next live symbol waiting behind the tail
     - REPLAY_CUT
   * - ``replay_invalid``
     - an invalid entry, a symbol outside the range, a DMRS symbol with data
       mode 0, the previous slot before the second commit, each with its
       prior packet at the head and not at the head
     - REPLAY_INVALID
   * - ``prior_stale_and_wrap``
     - stale packets behind by 1 and by 128, a later one by 127, numbers
       wrapping through 255, and a packet with the replay's number but
       another allocation
     - PRIOR_STALE
   * - ``prior_length_errors``
     - TLAST on a tile's middle beat, on a tile's last beat before the end,
       missing, late by three beats, and a sop beat inside a packet
     - PRIOR_LENGTH, P6
   * - ``replay_section_errors``
     - a replay before the live symbol, a replay at the port when the strobe
       closes the section during its settlement, and a live symbol that runs
       ahead in the replay section and must wait, not be dropped
     - REPLAY_SECTION, P4
   * - ``replay_framing_errors``
     - early TLAST, missing TLAST, a live beat and another replay's beat
       inside a replay
     - REPLAY_FRAMING, P5
   * - ``replay_after_short_symbol0``
     - a live symbol 0 ended by TLAST on its second beat right after a
       commit, followed at once by a replay, whose first beat is not taken
       before ``SLV_SREC_LAT`` cycles after the commit
     - P10
   * - ``replay_deadline_and_tuser``
     - replays whose TLAST beat is accepted at and one cycle after the
       deadline counted from the current strobe, the late-output record with
       cause 1 and the sequence number, and the time, slot and symbol fields
       of every replay beat
     - deadlines, P13
   * - ``replay_join_timing``
     - prior source slower and faster than the RE source, random pauses on
       both, and the same traffic with other TDATA giving the same ready
       outputs in every cycle
     - join
   * - ``replay_registers``
     - the previous table after commits and a skipped slot, REPLAY_STATUS,
       counters 16 to 24 with CNT_CLEAR, the new IRQ bits and event records
       with their fields and sequence numbers
     - registers
   * - ``replay_statistics``
     - replays of both slots mixed with live tiles give the pages of the same
       slots without replays, and STATS_DROPPED does not move
     - P8
   * - ``prior_store_and_table``
     - lane unit test: the prior store's pointers and the prior-table words
       against ``prior_model`` for every layer count and modulation, a reset
       mid-tile
     - lane
   * - ``soft_extrinsic``
     - soft-output unit test: the subtraction and clip against
       ``soft_model.soft_vector`` with a prior, erased vectors left at 0
     - soft output

Review findings
---------------

These cases break the first plan of the feature or find it silent.
Fixes marked as taken are part of this chapter. The others need a decision
before the RTL of the units named.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Vector 0 enters the search in the cycle of ``qr_out_valid``, and the
       root's F1 stage compares with its thresholds two cycles later, level 7
       about six cycles later. Rows 6 and 7 of R, whose diagonals those
       levels need, are final only after step 8 of the QR, two cycles
       before. The model takes
       the diagonal's reciprocal from the Newton-Raphson unit (three stages)
       on the final R and then needs ``u`` and an exact division by
       ``p' − p``, about seven cycles before the level can add the midpoint.
       The thresholds of the root and level 7 for vector 0 are therefore
       late, and the latency cannot grow.
     - High
     - Open. Proposed: take the 3-bit reciprocal of every sorted position
       from the QR front end's pivot diagonal, known by cycle 28 of the
       QR, so that the
       offsets are ready when vector 0 enters, and keep only the midpoint sum
       and the zero test in the level. The model and the study must follow
       the new reciprocal before the K-best RTL.
     - ``kbest_level_latency_with_priors``, ``replay_exact_latency``
   * - P2
     - A replay of the previous slot is cut by a slot strobe and the commit
       falls during its tail. The latched bank is now the write bank. The
       tail's channel reads and whitening prefetches hit that bank while
       channel packets for the next slot are written into it, so a
       single-port macro sees a read and a write in one cycle and the next
       slot's estimates can be lost without an error.
     - High
     - Taken: erased tiles of a cut tail make no channel or whitening read.
     - ``replay_cut_by_slot_strobe``
   * - P3
     - The first plan admits a replay first and settles its priors after.
       A replay that fits the window with no time to spare waits PRIOR_WAIT
       cycles for a lost packet and is then cut at the strobe.
     - Medium
     - Taken: admission is judged at the first beat's handshake, after the
       settlement.
     - ``prior_lost_late_and_window``
   * - P4
     - The first plan drops a live beat in the replay section up to TLAST. A
       source that runs ahead sends symbol ``k + 1`` right after the last
       replay of period ``k``, and the whole live symbol is dropped, where
       the framing rules make such a source wait.
     - Medium
     - Taken: the first beat of a live symbol waits for its strobe as before.
       A live beat inside a replay ends the replay early and then waits.
     - ``replay_section_errors``
   * - P5
     - No rule covers a replay whose TLAST comes early or is missing, or whose
       TUSER changes inside the packet. The ingest would take the next
       replay's beats as this replay's subcarriers.
     - Medium
     - Taken: the replay ends by count, an early end erases its tail as for
       a live symbol, and counter REPLAY_FRAMING.
     - ``replay_framing_errors``
   * - P6
     - After a reset, or after a prior packet that lost its TLAST, the prior
       stream has no mark of a packet start. Dropping up to the next TLAST
       loses the next packet whole, and a missing TLAST merges two packets.
     - Medium
     - Taken: a sop bit in the prior TUSER.
     - ``prior_length_errors``, ``reset_with_replays_in_flight``
   * - P7
     - The first plan sizes the prior store but not the thresholds. A
       level's set is 120 thresholds of 25 bits and 16 penalties of 24 bits,
       3,384 bits, and four sets in each of eight levels are about 108,000
       flops per lane,
       against 121,635 registers of the whole search today. The offsets need
       960 exact divisions by 1 to 15 per vector, about 96 per cycle per lane.
     - Medium
     - Open. Measure the live range of a set in the K-best schedule (two sets
       per level halve the flops), and synthesize the prior-table unit before
       the lane's area is committed.
     - synthesis of one K-best level and of ``slv_prior_table``
   * - P8
     - Replays are not to be accumulated, but the quality record has no
       replay mark. A replay of the current slot is accumulated into the
       slot's page, so its tiles count twice and its priors move the EVM. A
       replay of the previous slot arrives after that slot's set has closed
       and is counted in STATS_DROPPED.
     - Medium
     - Taken: the record carries the replay bit and the statistics unit
       discards it first.
     - ``replay_statistics``
   * - P9
     - The prior gain of a plain tile is nvar over ``c^2`` times the scale,
       but the channel store keeps only the reciprocal of nvar.
     - Low
     - Taken: nvar per allocation and bank in the channel store.
     - ``accept_prior_16qam``
   * - P10
     - The scale reciprocals are formed at the commit through one reciprocal
       unit in 20 cycles. A live symbol 0 ended by an early TLAST opens the
       replay section a few cycles after the commit, and a replay then reads
       a reciprocal that is not formed yet.
     - Low
     - Taken: a replay is not examined before ``SLV_SREC_LAT`` cycles after
       the commit.
     - ``replay_after_short_symbol0``
   * - P11
     - A prior packet with the replay's sequence number but another source,
       allocation or symbol has no rule and would be joined.
     - Low
     - Taken: dropped as stale, and the replay goes on waiting for its packet.
     - ``prior_stale_and_wrap``
   * - P12
     - The join couples the two ready outputs. An upstream that holds a
       tile's completing RE beat until the tile's last prior beat is taken
       (or the reverse) deadlocks.
     - Low
     - Taken: the interface requires each stream's TVALID to be independent
       of the other stream's handshakes.
     - ``replay_join_timing``
   * - P13
     - The LLR stream names a replay only by UE, slot and symbol. When a
       replay is dropped, the decoder cannot tell which of two replays of
       the same symbol came back.
     - Low
     - Taken: the sequence number in the LLR TUSER.
     - ``replay_deadline_and_tuser``, ``replay_invalid``
   * - P14
     - After a reset, priors are dropped until one matches the first admitted
       replay, but admission is decided only after the settlement, so the
       rule cannot be applied while the packet is at the head.
     - Low
     - Taken: resynchronization ends at the first join.
     - ``reset_with_replays_in_flight``
