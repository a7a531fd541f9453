The registers are 32-bit words at 12-bit byte addresses on the APB4 port. Every
access takes exactly the two APB cycles (setup and access) once the ports are
enabled, because PREADY is held high from then on. Write data is merged by the
PSTRB byte enables, so a byte lane whose strobe is low keeps its old value.
This holds for every field, including the write-1-to-clear and clear bits, so
IRQ_STATUS bits 8 to 13, CNT_CLEAR bits 8 to 15 and EVLOG_STATUS bit 8 take
effect only with ``PSTRB[1]`` set. PPROT is ignored. Bits that are not listed
read as 0 and ignore writes.

An access to an unmapped address, including every hole in the map below and
any address with ``PADDR[1:0]`` other than 0, completes with PSLVERR and
changes nothing. So does a write to a read-only register, and a write to
ALLOC_COUNT whose word, after the byte enables are applied, is above 16. The
unlisted bits of ALLOC_COUNT take part in that comparison, so a count of 32 is
refused rather than taken as 0. A read of a write-only register returns 0 and
is not an error.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 16 36

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - ``0x000``
     - ID
     - RO
     - ``0x534C0100``
     - ``[31:16]`` block code ``0x534C``, ``[15:8]`` major and ``[7:0]``
       minor release number (release 1.0)
   * - ``0x004``
     - SLOT_NEXT
     - RW
     - 0
     - ``[7:0]`` number the next slot strobe will be given
   * - ``0x008``
     - ALLOC_COUNT
     - RW
     - 0
     - ``[4:0]`` number of shadow entries to capture, 0 to 16
   * - ``0x00C``
     - ARM
     - RW
     - 0
     - ``[0]`` shadow table armed for the next slot strobe
   * - ``0x010``
     - STATUS
     - RO
     - 0
     - slot and table state, see below
   * - ``0x014``
     - IRQ_STATUS
     - W1C
     - 0
     - ``[13:0]`` interrupt status, a 1 written clears the bit
   * - ``0x018``
     - IRQ_MASK
     - RW
     - 0
     - ``[13:0]`` interrupt enables, same bits as IRQ_STATUS
   * - ``0x01C``
     - CNT_CLEAR
     - WO
     - 0
     - ``[15:0]`` a 1 in bit ``n`` clears counter ``n``
   * - ``0x020``
     - IN_DEADLINE
     - RW
     - ``0xFFFF``
     - ``[15:0]`` cycles after a symbol strobe by which the symbol's first RE
       must be accepted
   * - ``0x024``
     - EVLOG_STATUS
     - RO, W1C
     - 0
     - ``[4:0]`` records in the event log (RO), ``[8]`` a record was lost
       (W1C)
   * - ``0x028``
     - STATS_STATUS
     - RO
     - 0
     - statistics page state, see Quality statistics
   * - ``0x02C``
     - STATS_ACK
     - WO
     - 0
     - ``[0]`` a 1 releases the statistics page
   * - ``0x030 + 4w``
     - EVLOG_DATA\ *w*
     - RO
     - 0
     - word ``w`` (0 to 3) of the oldest event record, a read of word 3 removes
       the record
   * - ``0x040 + 4n``
     - CNT\ *n*
     - RO
     - 0
     - event counter ``n`` (0 to 15), 32 bits, see Counters
   * - ``0x080``
     - IRC_CTRL
     - RW
     - 0
     - diagonal loading of interference rejection, see Interference rejection
   * - ``0x100 + 16e + 4w``
     - SHADOW
     - RW
     - 0
     - word ``w`` (0 to 3) of shadow entry ``e`` (0 to 15)
   * - ``0x200 + 16e + 4w``
     - ACTIVE
     - RO
     - 0
     - word ``w`` of active entry ``e``
   * - ``0x300 + 16e + 4w``
     - PENDING
     - RO
     - 0
     - word ``w`` of pending entry ``e``
   * - ``0x400 + 64a + 4w``
     - STATS
     - RO
     - 0
     - word ``w`` (0 to 15) of the published statistics of allocation ``a``

The holes are ``0x084`` to ``0x0FC`` and ``0x800`` to ``0xFFC``.

A write to SLOT_NEXT loads the slot number in the timing controller, and a read
returns the number that the timing controller holds. A write of 1 to ARM arms
the shadow table and a write of 0 disarms it. The arm bit clears itself when
the table is captured.

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[0]``
     - armed
     - the ARM bit
   * - ``[1]``
     - pending
     - a captured table waits for its commit
   * - ``[2]``
     - active
     - a table has been committed since reset
   * - ``[3]``
     - deferred
     - the commit of the pending table has been held back by the data path at
       least once, cleared by the commit
   * - ``[15:8]``
     - act_slot
     - slot number of the active table
   * - ``[23:16]``
     - pend_slot
     - slot number of the pending table, or of the last one when none is pending
   * - ``[28:24]``
     - act_count
     - number of valid entries in the active table

.. list-table:: IRQ_STATUS and IRQ_MASK
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - INVALID_DESC
     - a commit with at least one invalid entry
   * - 1
     - SLOT_SKIPPED
     - a slot strobe that replaced a pending table
   * - 2
     - LATE_CHAN
     - a channel packet for the active slot or earlier
   * - 3
     - FRAMING
     - a missing TLAST, an early end of a symbol or a symbol index out of
       sequence
   * - 4
     - ERASED_TILE
     - a tile issued without valid channel estimates
   * - 5
     - COMMIT
     - every commit
   * - 6
     - LATE_INPUT
     - a late-input event
   * - 7
     - LATE_OUTPUT
     - a late-output event
   * - 8
     - EVLOG_LOST
     - an event record that did not fit in the event log
   * - 9
     - STATS_READY
     - a statistics page that becomes readable
   * - 10
     - STATS_DROPPED
     - a quality record dropped by the statistics unit
   * - 11
     - IRC_FLOOR
     - a pivot of the covariance unit replaced by the floor
   * - 12
     - IRC_MISMATCH
     - a tile erased because its whitening store entry disagrees with its
       descriptor
   * - 13
     - COV_MISPLACED
     - a PRB of an IRC packet dropped for misplaced or missing covariance
       beats

The ``irq`` output is a flop that equals the OR of ``IRQ_STATUS & IRQ_MASK``
as both stand after each clock edge.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Name
     - Counts
   * - 0
     - INVALID_DESC
     - invalid entries, all of a commit's at once
   * - 1
     - SLOT_SKIPPED
     - pending tables replaced by a later slot strobe
   * - 2
     - LATE_CHAN
     - late channel packets
   * - 3
     - TLAST_MISSING
     - symbols without TLAST at subcarrier 3,275
   * - 4
     - EARLY_END
     - symbols ended early by TLAST or a new index
   * - 5
     - SYM_SEQ
     - symbol indices out of sequence
   * - 6
     - ERASED_TILE
     - erased tiles
   * - 7
     - TILE_ISSUED
     - tiles issued to the lanes
   * - 8
     - LATE_INPUT
     - late-input events of either cause
   * - 9
     - LATE_OUTPUT
     - late-output events
   * - 10
     - EVLOG_LOST
     - event records dropped because the event log was full
   * - 11
     - STATS_OVERRUN
     - statistics pages replaced before software could read them
   * - 12
     - STATS_DROPPED
     - quality records dropped by the statistics unit, see Dropped quality
       records
   * - 13
     - IRC_FLOOR
     - floored pivots, one per pivot
   * - 14
     - IRC_MISMATCH
     - tiles erased by the interference rejection tile check
   * - 15
     - COV_MISPLACED
     - PRBs of IRC packets dropped for misplaced or missing covariance beats,
       one per PRB

Counters 0 to 11 and 13 to 15 wrap from ``0xFFFFFFFF`` to 0. Counter
STATS_DROPPED saturates at ``0xFFFFFFFF`` and stays there until it is cleared.
Every counted event also sets its IRQ_STATUS bit.

Allocation entries
~~~~~~~~~~~~~~~~~~

The three tables have the same layout, four words per entry.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Content
   * - 0
     - ``[15:0]``
     - rnti
     - UE
   * - 0
     - ``[24:16]``
     - start_prb
     - first PRB
   * - 1
     - ``[8:0]``
     - prb_count
     - number of PRBs
   * - 1
     - ``[19:16]``
     - start_sym
     - first symbol
   * - 1
     - ``[27:24]``
     - sym_count
     - number of symbols
   * - 2
     - ``[13:0]``
     - dmrs_mask
     - bit ``s`` set for a DMRS symbol ``s``
   * - 2
     - ``[16]``
     - dmrs_mode
     - 0 no data in DMRS symbols, 1 data on odd subcarriers
   * - 2
     - ``[22:20]``
     - layers
     - 1 to 4
   * - 2
     - ``[25:24]``
     - mod
     - 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
   * - 2
     - ``[28]``
     - irc
     - detect with interference rejection, see Interference rejection
   * - 3
     - ``[7:0]``
     - scale
     - LLR scale, 4 fractional bits
   * - 3
     - ``[31:16]``
     - deadline
     - cycles after the symbol strobe

An entry of the active table that is not valid reads as all zeros. A valid
active entry always has a nonzero PRB count, so software can tell the two
apart. The pending table shows every listed entry as written, because
validation acts only at the commit (section Capture and commit), and reads as
all zeros for the other entries.

Capture and commit
~~~~~~~~~~~~~~~~~~

The slot strobe captures the shadow table one cycle after the edge that sampled
``slot_strobe`` high. If ARM is set, entries 0 to ALLOC_COUNT − 1 are copied
into the pending table as valid entries and the others are made invalid. If ARM
is clear, the pending table becomes empty. ARM is cleared, and the shadow and
ALLOC_COUNT keep their contents, so an unchanged schedule is started again by
one write to ARM. A capture while a table is still pending replaces it.

The commit copies the pending table into the active table and leaves the
pending table empty. Entries that fail validation are made invalid on the way.
The new active table is seen by the data path from the cycle after the commit.

A listed entry ``e`` is invalid when any of the following holds:

- layers is not 1 to 4;
- prb_count is 0, or start_prb + prb_count is above 273;
- sym_count is 0, or start_sym + sym_count is above 14;
- ``e`` is 1 or more and start_prb is below the largest start_prb + prb_count
  of entries 0 to ``e − 1`` as written, whether or not those entries are
  themselves valid.

Each invalid entry adds 1 to counter INVALID_DESC at the commit and sets
IRQ_STATUS bit INVALID_DESC. Every commit sets IRQ_STATUS bit COMMIT at the
edge that ends the commit cycle.

Deadlines
~~~~~~~~~

Deadlines are counted in cycles of ``clk`` from the cycle in which a symbol's
strobe is sampled high (``slot_strobe`` for symbol 0, ``symbol_strobe`` for
symbols 1 to 13), modulo 2\ :sup:`32`. The strobe of a symbol is the one whose
``time_count`` became the symbol's timestamp. A symbol whose strobe has not
been seen since reset is timed from the cycle that ends with the third rising
edge of ``clk`` after ``rst_n`` rises, one cycle before the ports open (section
Reset). Symbol indices 14 and 15 have no strobe and are never checked.

A late-input event of cause 0 is raised when the first RE beat of a symbol is
accepted more than IN_DEADLINE cycles after the symbol's strobe. A late-input
event of cause 1 is raised in every cycle in which a strobe is sampled high
while a symbol is in progress. A symbol is in progress from the cycle after the
handshake of its first beat up to and including the cycle of the handshake of
the beat by which the ingest ends it, and after an early end up to and
including the cycle in which its last erased tile is issued. Neither cause
changes the data path, so the symbol is still detected, and the commit and bank
swap are deferred as for any symbol in progress.

A late-output event is raised when the LLR beat that carries TLAST (the last
beat of an allocation in a symbol) is accepted more than the allocation's
deadline cycles after the strobe of the beat's symbol. A beat accepted exactly
deadline cycles after the strobe is on time. The deadline is the one in the
allocation entry that the tile was issued with, so a later commit does not
change it. Every late beat is delivered as usual.

Every event counts in its counter and sets its IRQ_STATUS bit.

Event log
~~~~~~~~~

The event log is a queue of 16 records, oldest first. A record is read as four
words at EVLOG_DATA0 to EVLOG_DATA3, and the read of EVLOG_DATA3 removes it, so
software reads the words in increasing order. The reads of words 0 to 2 have no
side effect. While the log is empty every word reads 0, and a read of
EVLOG_DATA3 removes nothing. Word 0 has bit 31 set whenever it shows a record.
A record that is added to an empty log between the read of word 0 and the read
of word 3 is removed by that read of word 3, so software reads word 3 only after
word 0 has shown a record.

.. list-table:: Event record
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Content
   * - 0
     - ``[3:0]``
     - kind
     - event kind, see below
   * - 0
     - ``[4]``
     - cause
     - for LATE_INPUT, 0 first RE after the input deadline and 1 symbol in
       progress at the next strobe, otherwise 0
   * - 0
     - ``[11:8]``
     - alloc
     - allocation index
   * - 0
     - ``[15:12]``
     - symbol
     - symbol index
   * - 0
     - ``[23:16]``
     - slot
     - slot number
   * - 0
     - ``[31]``
     - valid
     - 1 for a record, 0 when the log is empty
   * - 1
     - ``[15:0]``
     - rnti
     - UE
   * - 2
     - ``[31:0]``
     - time_lo
     - ``time_count[31:0]`` in the cycle of the condition
   * - 3
     - ``[31:0]``
     - time_hi
     - ``time_count[63:32]`` in the cycle of the condition

Fields that a kind does not name are 0.

.. list-table:: Event kinds
   :header-rows: 1
   :widths: 6 16 38 40

   * - Kind
     - Name
     - Fields
     - Cycle of the condition
   * - 1
     - LATE_INPUT
     - cause, slot (active slot), symbol
     - cause 0, the handshake of the symbol's first beat; cause 1, the cycle in
       which the strobe is sampled high
   * - 2
     - LATE_OUTPUT
     - alloc, rnti, slot, symbol of the beat
     - the handshake of the late beat
   * - 3
     - SLOT_SKIPPED
     - slot (number of the replaced pending table)
     - the cycle in which the slot strobe is sampled high
   * - 4
     - LATE_CHAN
     - alloc, slot (the packet's tag)
     - the handshake of the packet's first beat that is dropped as late, which
       is the start beat or, for a packet that becomes late while it streams,
       its first beat after that
   * - 5
     - TLAST_MISSING
     - slot (active slot), symbol
     - the handshake of subcarrier 3,275 without TLAST
   * - 6
     - EARLY_END
     - slot (active slot), symbol
     - the handshake of the early TLAST beat, or the first cycle in which a
       beat with another symbol index is offered during the symbol
   * - 7
     - SYM_SEQ
     - slot (active slot), symbol (the index the symbol is detected under)
     - the handshake of the symbol's first beat
   * - 8
     - STATS_DROPPED
     - alloc, slot (of the dropped quality record)
     - the cycle in which the dropped record reaches the statistics unit
   * - 9
     - IRC_MISMATCH
     - alloc, rnti, slot (active slot), symbol of the erased tile
     - the handshake of the RE beat that completes the tile

Erased tiles and invalid descriptors are counted but not logged, because there
can be one per tile or per entry. A tile erased by the interference rejection
tile check is logged as well, because it points to a descriptor that was
changed after its channel packet had arrived, and is rare in normal operation. For the same reason a STATS_DROPPED record is
written once per slot rather than once per dropped record, as described in
Dropped quality records. Records of conditions in one cycle enter the
log together, in increasing kind order, and records of different cycles enter
in the order of their cycles. A record is readable by an access whose setup
cycle follows the cycle of its condition by 3 cycles (``SLV_EVLOG_LAT``) or more.

When the log has room for fewer records than arrive in one cycle, the records
with the lowest kinds are kept. Each record that does not fit adds 1 to counter
EVLOG_LOST and sets EVLOG_STATUS bit 8 and IRQ_STATUS bit EVLOG_LOST. A record
removed by a read in the same cycle frees its place for the records arriving in
that cycle. Reset empties the log.

Quality statistics
~~~~~~~~~~~~~~~~~~

Statistics are published once per slot as a page of 16 words per allocation of
the slot's active table. The page that software sees is the front page. A newly
formed page becomes the front page at once when no front page is waiting to be
read, and otherwise waits behind it. A write of 1 to STATS_ACK releases the
front page. The waiting page, if any, then becomes the front page, and otherwise
the front page keeps its contents and STATS_STATUS bit 0 clears. A page formed while
another page is already waiting replaces the waiting one and adds 1 to counter
STATS_OVERRUN. The front page never changes while STATS_STATUS bit 0 is set,
so every word that software reads between seeing that bit set and its write to
STATS_ACK belongs to the same slot.

.. list-table:: STATS_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[0]``
     - ready
     - the front page holds a publication that has not been released
   * - ``[1]``
     - waiting
     - a newer page waits behind the front page
   * - ``[15:8]``
     - slot
     - slot number of the front page
   * - ``[31:16]``
     - seq
     - publication number of the front page, 1 for the first after reset,
       modulo 65,536

IRQ_STATUS bit STATS_READY is set in the cycle in which a page becomes the
front page.

.. list-table:: Statistics page, words of allocation ``a``
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Content
   * - 0
     - ``[15:0]``
     - rnti
     - UE of entry ``a`` of the slot's active table
   * - 0
     - ``[18:16]``
     - layers
     - layers of the entry
   * - 0
     - ``[24]``
     - valid
     - entry ``a`` was valid in the slot's active table
   * - 1
     - ``[15:0]``
     - tiles
     - tiles of the allocation that were accumulated
   * - 1
     - ``[31:16]``
     - erased
     - erased tiles of the allocation, left out of every sum
   * - 2 to 5
     - ``[21:0]``
     - sinr
     - post-detection SINR of layer ``w - 2``
   * - 6 to 9
     - ``[21:0]``
     - evm
     - EVM of layer ``w - 6``
   * - 10 to 15
     -
     -
     - read as 0

The formats of sinr and evm, the moment a page is formed and the accumulator
widths are given in the specification, section Quality statistics. A layer at
or above the allocation's layer count, or of an allocation without an
accumulated tile, reads as 0. An invalid entry reads as all zeros.

Concurrent accesses
~~~~~~~~~~~~~~~~~~~

An APB access takes effect on the clock edge that completes it (the access
cycle). Where it meets other activity in that cycle, the result is as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Meeting
     - Result
   * - Counter read in the cycle the counter increments
     - the value before the increment
   * - CNT_CLEAR bit ``n`` in the cycle counter ``n`` increments
     - cleared first, then counted, so the counter reads 1 (or the number of
       invalid entries of that commit for INVALID_DESC, or of records dropped
       in that cycle for STATS_DROPPED)
   * - IRQ_STATUS write of 1 in the cycle an event sets the same bit
     - the bit stays set
   * - IRQ_MASK write in the cycle an event sets a status bit
     - ``irq`` follows both new values at the same edge
   * - ARM write completing in the ``slot_strobe`` cycle or earlier
     - the capture uses the written value
   * - ARM write completing in the cycle after ``slot_strobe``
     - the capture uses the arm bit from before the write, and the written
       value remains afterwards (1 arms the following slot)
   * - Shadow or ALLOC_COUNT write completing in the ``slot_strobe`` cycle or
       earlier
     - included in the capture
   * - Shadow or ALLOC_COUNT write completing in the cycle after
       ``slot_strobe``
     - not included in the capture, kept in the shadow for the next one
   * - SLOT_NEXT write completing in the cycle before ``slot_strobe`` or
       earlier
     - the strobed slot takes the written number
   * - SLOT_NEXT write completing in the ``slot_strobe`` cycle or later
     - the strobed slot takes the old number, and the written number is given
       to the next slot strobe
   * - Read of STATUS, PENDING or ACTIVE in a capture or commit cycle
     - the values before the capture or commit
   * - Read of EVLOG_DATA3 that removes the last record in the cycle that an
       event record is added
     - the read returns the removed record's word, and the new record is the
       oldest from the next cycle
   * - Read of EVLOG_DATA3 of a full log in the cycle that an event arrives
     - the record is kept, in the place freed by the read
   * - EVLOG_STATUS write of 1 to bit 8 in the cycle that a record is lost
     - the bit stays set
   * - IN_DEADLINE write completing in the cycle before a first beat's
       handshake or earlier
     - the check of that beat uses the written value
   * - STATS_ACK write in the cycle that a page is formed
     - the release takes effect first, and the new page is then placed as
       described in Quality statistics
   * - Read of a STATS word in the cycle that the front page changes
     - the word of the page before the change

A SLOT_NEXT write reaches the timing controller one cycle after the access
completes. That is why its boundary is one cycle earlier than the shadow's.

Interference rejection
~~~~~~~~~~~~~~~~~~~~~~

An allocation whose entry has bit irc set is detected with interference
rejection combining. Its channel packet must carry a covariance ahead of each
PRB (interface document, section Covariance beats), and its tiles are
detected on data whitened by the PRB's whitening matrix.

.. list-table:: IRC_CTRL
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``[3:0]``
     - load_shift
     - ``m``, the loading is 2^-m times the packet's noise variance
   * - ``[8]``
     - load_en
     - 1 adds the loading to the diagonal of every covariance, 0 adds none

The covariance unit samples IRC_CTRL when it takes a PRB's second covariance
beat, so a write takes effect from the next PRB. A pivot of the factorization
at or below 1/16 of the packet's noise variance after the loading (the
smallest noise variance of the format when the noise variance is 0) is
replaced by that floor. Each such pivot adds 1 to counter IRC_FLOOR and sets
IRQ_STATUS bit IRC_FLOOR, and detection continues.

The irc bit is read from the committed entry when a tile is formed, and
compared with the whitening store entry of the tile's PRB in the active bank.
The entry is valid only when an IRC packet of the slot whitened the PRB's
channel, and it holds that packet's allocation index. The tile is erased as
for a missing channel estimate, and counted in ERASED_TILE like any erased
tile. It also adds 1 to counter IRC_MISMATCH, sets IRQ_STATUS bit
IRC_MISMATCH and is logged as kind IRC_MISMATCH. This happens when either of
the following holds:

- irc is set and the entry is not valid or holds another allocation index;
- irc is clear and the entry is valid.

A PRB of an IRC packet whose covariance beats are missing, misplaced or of
the wrong number is not written, so its tiles are erased for a missing
channel estimate. It adds 1 to counter COV_MISPLACED and sets IRQ_STATUS bit
COV_MISPLACED.
