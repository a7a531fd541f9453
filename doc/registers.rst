The registers are 32-bit words at 12-bit byte addresses on the APB4 port. Every
access takes exactly the two APB cycles (setup and access) once the ports are
enabled, because PREADY is held high from then on. Write data is merged by the
PSTRB byte enables, so a byte lane whose strobe is low keeps its old value. All
control registers sit in byte lane 0, and a write with ``PSTRB[0]`` low leaves
them unchanged. PPROT is ignored. Bits that are not listed read as 0 and
ignore writes.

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
     - block identifier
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
     - ``[5:0]`` interrupt status, a 1 written clears the bit
   * - ``0x018``
     - IRQ_MASK
     - RW
     - 0
     - ``[5:0]`` interrupt enables, same bits as IRQ_STATUS
   * - ``0x01C``
     - CNT_CLEAR
     - WO
     - 0
     - ``[7:0]`` a 1 in bit ``n`` clears counter ``n``
   * - ``0x040 + 4n``
     - CNT\ *n*
     - RO
     - 0
     - event counter ``n`` (0 to 7), 32 bits, wraps to 0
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

The holes are ``0x020`` to ``0x03C``, ``0x060`` to ``0x0FC`` and ``0x400`` to
``0xFFC``.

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
   * - 3
     - ``[7:0]``
     - scale
     - LLR scale, 4 fractional bits
   * - 3
     - ``[31:16]``
     - deadline
     - cycles after the symbol strobe

An entry of the pending or active table that is not valid reads as all zeros.
A valid entry always has a nonzero PRB count, so software can tell the two
apart.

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
- ``e`` is 1 or more and start_prb is below start_prb + prb_count of entry
  ``e − 1`` as written, whether or not entry ``e − 1`` is itself valid.

Each invalid entry adds 1 to counter INVALID_DESC at the commit and sets
IRQ_STATUS bit INVALID_DESC. Every commit sets IRQ_STATUS bit COMMIT.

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
       invalid entries of that commit for INVALID_DESC)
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

A SLOT_NEXT write reaches the timing controller one cycle after the access
completes. That is why its boundary is one cycle earlier than the shadow's.
