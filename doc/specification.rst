Salavan-MIMO specification
==========================

Salavan-MIMO detects 5G NR PUSCH on a 273-PRB, 30 kHz carrier received on four
antennas. Up to four layers are detected per resource element (RE) with QPSK,
16-QAM, 64-QAM or 256-QAM. Three identical lanes each run a sorted QR
decomposition and an on-demand K-best search with K=10 and soft output. LLRs
leave in codeword order, eight bits each, a fixed number of cycles after the
tile that produced them entered.

The design follows the receiver of "A WiMAX/LTE Compliant FPGA Implementation
of a High-Throughput Low-Complexity 4x4 64-QAM Soft MIMO Receiver" (section
III.A for the soft K-best detector, section III.B for the QR decomposition).
Its word lengths were taken as starting points and are confirmed or changed by
the fixed-point study in the fixed-point chapter.

The ports and registers are specified in the interface document. This
document describes the design behind them.

Clock and reset
---------------

The design runs on one clock, ``clk``, at 368.64 MHz (2.713 ns). There is one
active-low asynchronous reset, ``rst_n``. It is synchronized by a two-stage
reset synchronizer, so the internal reset is asserted at once and released on
the second rising edge of ``clk`` after ``rst_n`` rises. There is no other
clock or reset domain.

Every TREADY, PREADY and TVALID output is low while ``rst_n`` is low and stays
low until one cycle after the internal reset releases. The first transfer on
any port can therefore complete on the fourth rising edge of ``clk`` after
``rst_n`` rises, and not earlier.

After reset the shadow, pending and active allocation tables are empty, every
channel valid bit is clear, the slot number is 0 and every counter is 0. The
ingest drops RE beats until a beat with TLAST has passed or a symbol strobe
has been seen, so detection resumes at a symbol boundary. The channel store
drops channel beats until a beat that carries the start-of-packet flag.
A packet of LLRs that was in progress ends without TLAST.

Rates
-----

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Subcarriers per symbol
     - 3,276 (273 PRB x 12)
   * - Tiles per symbol
     - 819 (4 subcarriers each, 3 per PRB)
   * - Symbol period
     - 13,166 cycles
   * - Lane cadence
     - one tile per 40 cycles
   * - K-best cadence
     - one vector per 10 cycles
   * - Detector rate
     - 3 tiles per 40 cycles (0.3 vectors per cycle)

A tile is four adjacent subcarriers of one symbol that share one channel
matrix. Tile ``t`` holds subcarriers ``4t`` to ``4t+3`` and always uses channel
entry ``t``. Because a PRB holds exactly three tiles and allocations are whole
PRBs, a tile never holds REs of two allocations.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Host interface
     - ``slv_host``
     - APB4 registers, shadow, pending and active allocation tables, descriptor
       validation, status, counters, interrupt, event log
   * - Timing controller
     - ``slv_timing``
     - slot and symbol tracking from the strobes, slot numbering, capture and
       commit of the allocation table, symbol timestamps, cycle count and
       cycle stamps for the deadline checks, channel bank tagging
   * - RE ingest
     - ``slv_ingest``
     - symbol framing, data RE selection, tile formation, the tile descriptor,
       flow control on the RE stream
   * - Channel store
     - ``slv_chan_store``
     - two banks of 819 x 512 bits, per-tile valid bits, per-allocation noise
       variance and its reciprocal
   * - Covariance unit
     - ``slv_irc``
     - per-PRB covariance of an IRC packet, diagonal loading, Cholesky
       factorization and whitening matrix with its exponent, whitening of the
       channel beats, framing of covariance beats
   * - Whitening store
     - ``slv_irc_store``
     - two banks of 273 whitening matrices with exponent, allocation index and
       valid bit, swapped with the channel banks
   * - RE whitening
     - ``slv_irc_whiten``
     - product of every data RE of an IRC allocation with its PRB's whitening
       matrix, on the same pipeline for every RE
   * - Tile dispatcher
     - ``slv_dispatch``
     - round-robin issue to the lanes, cadence and spacing, output credit
   * - Lane
     - ``slv_lane``
     - one sorted QR engine, one K-best search and one soft-output unit
   * - Sorted QR engine
     - ``slv_qr``
     - detection order and the real-valued 8x8 CORDIC QR with four Z vectors
   * - K-best search
     - ``slv_kbest``
     - eight real levels with PE-I and PE-II, discarded-path completion
   * - PED sorter
     - ``slv_ped_sort``
     - streaming insertion sorter and candidate merge used by every level
   * - Soft-output unit
     - ``slv_soft``
     - max-log LLRs from the candidate list, scaling, clipping, unsorting
   * - Output unit
     - ``slv_output``
     - lane merge, codeword packing, 8-bit quantization, output FIFO, LLR
       stream master
   * - Quality statistics
     - ``slv_stats``
     - per-slot SINR and EVM of every layer from the lanes' tile records,
       statistics page

RAMs and the reset synchronizer sit behind wrappers (``slv_ram_sp``,
``slv_ram_1r1w``, ``slv_sync_reset``). Arrays over 4,096 bits map to the
ASAP7 macros ``fakeram7_256x256`` (single port, no write mask) and
``fakeregfile_128x64`` (one read and one write port).

Tile schedule
-------------

Every stage after the dispatcher runs on a fixed schedule, and no lane ever
stalls. Cycle ``t`` below is the cycle in which a tile is issued, which is the
handshake cycle of the RE beat that completes the tile.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``t``
     - issue, channel read request, credit reserved
   * - ``t + SLV_LANE_IN_LAT``
     - lane start with H, the four received vectors and the descriptor
   * - lane start ``+ SLV_QR_LAT``
     - R, the four Z vectors and the column permutation are valid
   * - QR valid ``+ 10v``
     - vector ``v`` enters the K-best search
   * - vector in ``+ SLV_KB_LAT``
     - first cycle of the vector's ten-cycle candidate window
   * - window start ``+ SLV_SOFT_LAT``
     - the vector's 32 internal LLRs are valid at the lane output
   * - vector 3 LLRs ``+ SLV_OUT_LAT``
     - the tile's last LLR beat is on the port with TVALID, sink ready

The fixed tile latency is stated once, in the section on latency, and is the
sum of these figures.

Latency
-------

The tile latency is **200 cycles**. It is counted from the handshake of the RE
beat that completes a tile to the handshake of the tile's last LLR beat, with
the sink always ready, and it is the same for every layer count, modulation,
noise level and channel. The tile's beats are accepted in consecutive cycles
that end there. It is the sum of the following figures, each held by a
localparam in the include files.

.. list-table::
   :header-rows: 1

   * - Step
     - Localparam
     - Cycles
   * - Issue to lane start (channel read)
     - ``SLV_LANE_IN_LAT``
     - 3
   * - Detection order and QR with four Z vectors
     - ``SLV_QR_LAT``
     - 52
   * - Wait of the tile's fourth vector for the search
     - ``3 x SLV_VEC_PERIOD``
     - 30
   * - K-best search to the candidate window
     - ``SLV_KB_LAT``
     - 94
   * - Soft output, scaling, clipping, unsorting
     - ``SLV_SOFT_LAT``
     - 15
   * - Packing, output FIFO and port
     - ``SLV_OUT_LAT``
     - 6
   * - Total
     - ``SLV_TILE_LAT``
     - 200

The figure is checked on every tile of the exact-latency acceptance test
(``dv/tests/top/test_accept_latency.py``, run by ``make test``).

With tiles of eight beats, the 128-beat output credit covers 208 cycles of
tiles in flight, so a latency of 200 cycles keeps the full issue rate with the
sink always ready.

Allocations and the slot timeline
---------------------------------

There are three tables of 16 entries in flops. Software writes the next slot's
descriptors into the shadow table, writes the number of valid entries, and
arms it. Each descriptor gives the UE (16-bit RNTI), start PRB, PRB count,
start symbol, symbol count, DMRS symbol mask, DMRS data mode, layers,
modulation, LLR scale and deadline.

The slot strobe copies an armed shadow table into the pending table, tags it
with the slot number, advances the slot number and clears the arm. The shadow
keeps its contents, so an unchanged schedule is re-armed by one write. An
unarmed shadow gives an empty pending table.

The pending table becomes the active table, together with the channel bank
swap, at the data path's slot boundary (the commit). The commit waits until the
ingest is between symbols and either no active slot exists, the active slot's
symbol 13 has ended, or the RE beat waiting at the ingest belongs to the
pending slot. A late symbol of the active slot with an index of 1 to 13 that
arrives after the next slot strobe is therefore still detected under its own
slot. A symbol 0 that arrives after the next slot strobe belongs to the next
slot (section Symbol framing), because the RE stream carries no slot number. If
a second slot strobe arrives before the pending table has been taken, the newer
table replaces it, the skipped slot is counted, and the channel write bank is
retagged to the newer slot with its valid bits cleared.

Descriptors are validated at commit. An entry is invalid when its layers are
not 1 to 4, its PRB count is 0, it reaches past PRB 272, its symbol count is 0
or it reaches past symbol 13, or its start PRB is below the end of any entry
before it in the table, valid or not. An invalid entry is not activated. Each
invalid entry is counted and sets an interrupt status bit.

Tiles already issued carry their own copy of the descriptor fields, so a
commit never changes a tile in flight.

Symbol framing
--------------

The RE stream carries every subcarrier of every symbol in increasing order.
The ingest counts subcarriers itself and ends each symbol by its own count
after subcarrier 3,275. The TUSER symbol index of a symbol's first beat names
the symbol.

A symbol's first beat waits at the port (TREADY low) until it may start. A
symbol whose index is above the last symbol started in the active slot, other
than index 0 while a pending table exists, belongs to the active slot and
starts once that symbol's strobe has been seen, or at once if a later slot
strobe has been seen. Any other symbol belongs to the next slot and waits for
its commit. A source that runs ahead of the strobes therefore waits, and no RE
is ever matched against another slot's table.

When the index of a symbol's first beat is not the one after the last symbol
started (0 after a commit), the event is counted and the ingest takes the
index from TUSER.

REs outside every active allocation, and REs of symbols that an allocation does
not cover, are accepted and dropped at one beat per cycle. In a DMRS symbol an
allocation with data mode 0 has no data. With data mode 1 the odd subcarriers
carry data, so each tile holds two data REs (valid mask ``1010``).

Tiles and the descriptor
------------------------

A tile holds four vectors. Vectors that carry no data are zero and are marked
in the four-bit valid mask (bit ``i`` for subcarrier ``4t+i``). Padded vectors
run through the lane unchanged and yield no LLRs.

.. list-table:: Tile descriptor
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - alloc
     - 4
     - index of the allocation in the active table
   * - rnti
     - 16
     - UE
   * - layers
     - 3
     - 1 to 4
   * - mod
     - 2
     - 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
   * - scale
     - 8
     - LLR scale, unsigned with 4 fractional bits
   * - nrec
     - 22
     - noise reciprocal, 16-bit mantissa and 6-bit signed exponent
   * - vmask
     - 4
     - valid vectors
   * - first
     - 1
     - first tile of the allocation in this symbol
   * - last
     - 1
     - last tile of the allocation in this symbol
   * - slot
     - 8
     - slot number
   * - sym
     - 4
     - symbol index
   * - time
     - 64
     - ``time_count`` latched at the symbol's strobe
   * - erase
     - 1
     - erased tile, its LLRs are zero
   * - deadline
     - 16
     - the allocation's deadline
   * - tile
     - 10
     - tile index, 0 to 818
   * - cycle
     - 32
     - the cycle count latched at the symbol's strobe

The field order and positions are those of the descriptor include file.

The ingest accepts the beat that completes a tile only when the dispatcher can
issue the tile in the same cycle. This is the one point at which the RE stream
is stalled, and it is what makes the latency fixed from the RE port. TREADY
depends only on internal state and on the TUSER of a symbol's first beat,
never on TDATA.

Channel store
-------------

The channel stream writes estimates for the next slot into the write bank while
the lanes read the other bank. Each bank records the slot it holds. The
write bank's slot is the pending slot while a pending table exists, and
otherwise the slot of the next slot strobe. Each beat is judged by its TUSER
slot tag against that slot:

.. list-table::
   :header-rows: 1

   * - Tag minus write-bank slot (mod 256)
     - Action
   * - 0
     - written
   * - 1 to 127
     - waits with TREADY low until the bank is retagged or swapped
   * - 128 to 255
     - late, accepted and dropped, counted once per packet

A tile's four beats (rows 0 to 3 of H, one receive antenna each) are
assembled into two 256-bit halves, and each half is written once. A tile's
valid bit is set when its fourth beat is written. Every valid bit of a bank is
cleared when it becomes the write bank or is retagged.

The first beat of a packet carries the start-of-packet flag. Its noise
variance is stored for the packet's allocation in the write bank, and its
reciprocal is computed by an iterative Newton-Raphson unit with a constant
seed table. The reciprocal is ready within the four beats of the packet's
first tile.

No channel beat is taken while the commit is due. The commit is held only
while the covariance unit still holds PRBs of an IRC packet that it took whole
before the commit became due, until they are written into the write banks of
the channel store and the whitening store, and it takes place at most
``SLV_IRC_COMMIT_HOLD_MAX`` = 64 cycles after it became due. A PRB that was
only partly taken is abandoned, and the rest of its packet is late. The
interface document, section Slot boundary, gives the cycles.

A tile read whose valid bit is clear gives an erased tile. It is processed
normally, its LLRs are zero, the erasure flag is set in TUSER and the event is
counted.

Dispatcher and credits
----------------------

Tile ``n`` of the stream goes to lane ``n mod 3``. A tile is issued when all of
the following hold.

- Its lane started its previous tile at least 40 cycles ago.
- The previous tile (any lane) was issued at least 8 cycles ago.
- The output FIFO's free beats cover the beats reserved by every tile in
  flight plus this tile's beats, and the side queue has a free entry for every
  tile in flight plus this one.

A tile's beat count is ``ceil(n x layers x bits / 16)``, where ``n`` is the
number of valid vectors. Beat credit returns as each beat leaves the LLR port,
and the side-queue entry returns with the tile's last beat.

Lane
----

The sorted QR engine puts the eight real columns of the active layers in real
SQRD order, the column with the smallest residual norm first, so the
strongest column is detected at the root, and decomposes the permuted
matrix. The Sorted QR engine chapter gives the integer rule (section Column
order). The real columns of inactive layers are forced to zero, excluded from
the ordering and kept in their own positions after the active ones, so their
real levels are idle.

Real column ``2l`` is the in-phase part and ``2l+1`` the quadrature part of
layer ``l``, and the permutation gives the original real column at each
sorted real position. Tree level ``l`` (8 at the root, 1 at the leaf) detects
sorted real position ``l-1``. The received vectors are scaled by the
inverse of the modulation's NR normalization (square roots of 2, 10, 42 and
170) as they are rotated, so that ``z = R a + w`` with ``a`` an odd integer
PAM point of {±1, ±3, ..., ±(√M−1)}.

The K-best search keeps K=10 survivors at each active level. The soft-output
unit receives a list of up to 20 full-length candidate paths per vector: the
ten survivors of the last level and the relevant discarded paths of every
level, each completed to full length by its Schnorr-Euchner first child at
every remaining level. Only full-length distances are compared. For every bit
it keeps the smallest distance with the bit at 0 and at 1, and forms the
max-log LLR with the sign convention ln(P(b=0)/P(b=1)). A bit with no
counter-hypothesis in the list takes the clip value with the sign of the best
path's bit.

The LLR of a bit is ``(d1 − d0) x c² x nrec x scale``, where ``c²`` is the
square of the modulation's normalization, clipped to the 13-bit internal
format. Bits are numbered as in TS 38.211 section 5.1: the in-phase PAM value
carries b0, b2, b4, b6 and the quadrature value b1, b3, b5, b7, with
``a = (1 − 2b0)(2^(m−1) − (1 − 2b2)(2^(m−2) − ...))`` for ``m`` bits per
component.

Fixed-point formats
-------------------

The paper's word lengths were the starting point. The fixed-point study of
the QR (``python3 -m model.qr_real_study`` from ``dv/``, results in the
Sorted QR engine chapter) keeps them for R and z and works in 30 bits with 14
fractional bits, because eight iterations in a 16-bit word fail at every
modulation. Compared with a floating-point QR, the hard symbol error rate of
the fixed-point R and Z, pooled over seven seeds, is 1.013, 1.016, 1.002 and
1.025 times that of floating point for QPSK, 16-QAM, 64-QAM and 256-QAM.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Fractional bits
     - Note
   * - Received samples, channel estimates
     - 16
     - 7
     - signed
   * - R
     - 16
     - 7
     - signed, nonnegative diagonal
   * - Z
     - 18
     - 7
     - signed, in symbol units, saturating
   * - PAM point
     - 5
     - 0
     - odd integer, 0 on idle levels
   * - Partial Euclidean distance
     - 24
     - 8
     - unsigned, saturating
   * - Noise variance
     - 16
     - 12
     - unsigned, per complex sample
   * - Noise reciprocal
     - 16 + 6
     - 15
     - mantissa in [1, 2) and signed exponent
   * - LLR scale
     - 8
     - 4
     - unsigned
   * - Internal LLR
     - 13
     - 7
     - signed, clipped at ±4095
   * - Output LLR
     - 8
     - 2
     - signed, clipped at ±127

Each unit chapter gives the rounding of its own steps, which the bit-exact
model in ``dv/model/`` follows.

Output
------

Every LLR beat belongs to exactly one tile. A tile's LLRs are packed densely in
codeword order (RE, then layer in original order, then bit index b0 first).
Each internal LLR ``x`` becomes the 8-bit ``clamp((x + 16) >> 5, −127, 127)``.
Only a tile's last beat may be partial, and TKEEP marks its bytes. TLAST marks
the last beat of each allocation in each symbol. TUSER is constant over a
tile.

Each tile's beats enter the output FIFO in the window of cycles that ends
exactly at a fixed offset after issue. The 8-cycle issue spacing keeps the
windows disjoint and in RE order, so the lanes merge with no arbitration. The
FIFO holds 128 beats of TDATA in two register-file macros and adds a fixed
delay when the sink is ready. TUSER, the beat count and the end-of-packet flag
of each tile wait in a 16-entry side queue in flops.

Quality statistics
------------------

Each lane measures every tile it detects: the R diagonal, the noise
reciprocal, and the residual and signal energy of the best path at each real
level. The quality statistics unit sums these per allocation and original
layer over a slot, in one of two accumulator sets selected by the slot
number's parity. A fixed time after the commit that ends a slot, it forms the
post-detection SINR and the EVM of every layer from the sums and publishes
them, with the tile and erased-tile counts, as the page described in the
register map. SINR and EVM use the 22-bit format of the noise reciprocal.

The record, the accumulator widths, the value formats with their rounding,
and the moment at which a page is formed are specified in the quality
statistics unit chapter.

Deadlines and the event log
---------------------------

The timing controller counts cycles of ``clk`` in 32 bits and stamps every
symbol strobe with the count, next to its timestamp. The ingest checks each
symbol's first beat against the input deadline and raises a late-input event
for every strobe that meets a symbol still in progress. The output unit checks
the beat that carries TLAST against the allocation's deadline, which the tile
carries with the symbol's cycle stamp. The events do not change the data path,
so a late symbol is still detected and a late beat is still delivered. The
rules are given in the register map, sections Deadlines and Event log.

Late inputs, late outputs, skipped slots, late channel packets, the three
framing errors and dropped quality records are also written to the event log in the host interface, a
queue of 16 records in flops. Each record holds the kind, the fields that name
the allocation, symbol and slot, and ``time_count`` of the cycle of its
condition. The sources report their events with fixed delays, and the host
delays the faster ones and ``time_count``, so that the records of one cycle
enter together, 3 cycles after their condition.

Error policy
------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - TLAST missing at subcarrier 3,275
     - Counted and logged. The symbol ends by count. Further beats with the same index
       are dropped until TLAST or a new index.
   * - TLAST early, or a new symbol index before subcarrier 3,275
     - Counted and logged. The symbol ends there. Its remaining allocated tiles are
       issued as erased tiles, so every packet keeps its length.
   * - Symbol index out of sequence at a symbol's first beat
     - Counted and logged. The index is taken from TUSER.
   * - Missing or late channel estimate
     - Erased tile with zero LLRs, flag in TUSER, counted.
   * - Channel packet tagged for the active slot or earlier
     - Dropped, counted and logged.
   * - Second slot strobe while a commit is pending
     - Newer table replaces the pending one, counted, logged, write bank
       retagged.
   * - Invalid descriptor at commit
     - Entry not activated, counted, interrupt status bit.
   * - APB access to an unmapped address or a write to a read-only register
     - PSLVERR, no state change.
   * - Output FIFO overflow
     - Cannot happen by the credit rule.
   * - First RE of a symbol after the input deadline, or a symbol in progress
       at the next strobe
     - Late-input event, counted, logged, interrupt status bit. The symbol is
       detected as usual.
   * - Last beat of an allocation in a symbol after the allocation's deadline
     - Late-output event, counted, logged, interrupt status bit. The beat is
       delivered.
   * - Quality record of a slot whose statistics set is closed, or still
       draining or open for another slot
     - Record dropped, counted in STATS_DROPPED, interrupt status bit, logged
       once per slot. The rule is given in the interface document, section
       Dropped quality records.
   * - Event record that does not fit in the event log
     - Dropped, counted, lost bit and interrupt status bit. The records of the
       lowest kinds are kept.

Unit chapters
-------------

.. toctree::
   :glob:

   units/*
