RE ingest
=========

``slv_ingest`` receives the RE stream, counts the subcarriers of each symbol
itself, picks out the data REs of the active allocations and groups them into
tiles of four subcarriers. For every tile that carries data it builds the tile
descriptor and hands the tile to the dispatcher in the cycle in which the
tile's last beat is accepted. All other beats are accepted and dropped at one
beat per cycle.

Symbol framing
--------------

A symbol starts with its first beat, whose TUSER names the symbol. The ingest
then counts subcarriers 0 to 3,275 and ends the symbol after subcarrier 3,275,
also when TLAST is missing there. The first beat waits at the port until the
symbol may start. It belongs to the active slot when ``tm_act_valid`` is high,
its index is above the last symbol started since the commit (or no symbol has
started since the commit), and it is not index 0 while ``tm_pend_valid`` is
high. Such a symbol starts once ``tm_strobe_seen`` has its bit set. Any other
first beat belongs to the next slot and waits for ``tm_commit``. Indices 14 and
15 carry no data and start without a strobe, so that they cannot hold the port.

Index 0 is also held in a cycle with ``symbol_strobe`` and in the cycle after
it. The pending table of a slot strobe shows in ``tm_pend_valid`` only two
cycles after the strobe, and a symbol 0 offered in between would otherwise be
matched against the old table when the old slot has started no symbol.

A first beat whose index is not the one after the last symbol started, or not
0 for the first symbol after a commit, raises ``ing_ev_sym_seq``. The symbol
is still processed under the index in TUSER.

The timestamp of a symbol is ``tm_ts`` one cycle after its first beat, when
``ing_ts_sym`` already names the symbol.

Data selection and tiles
------------------------

When a symbol starts, every valid entry of ``host_act_table`` is marked if it
has data in that symbol: the symbol lies in its symbol range, and the symbol is
not a DMRS symbol of an entry with DMRS data mode 0. Validation leaves the
valid entries in increasing PRB order without overlap (interface document,
section Capture and commit), so the lowest marked entry is always the next
allocation in subcarrier order. Its mark is cleared when its last tile has been
issued, which replaces a search of the table by a 16-bit priority encoder.

Tile ``t`` holds subcarriers ``4t`` to ``4t+3`` and belongs to the current
allocation when ``t`` is at or past the allocation's first tile (three tiles
per PRB). Its valid mask is ``1111``, or ``1010`` in a DMRS symbol of an entry
with data mode 1. Vectors outside the mask are zero in ``ing_tile_y``.

Tile pipeline
-------------

Each tile is prepared while its first three beats arrive. Counting from the
cycle that ends the previous tile, or from the first beat of a symbol:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - previous tile ends, or the symbol's first beat is accepted
   * - 1
     - tile planned (allocation, first and last flags), channel lookup on
       ``ing_cs_tile`` and ``ing_cs_alloc``
   * - 2
     - ``cs_tile_valid`` and ``cs_nrec`` return, descriptor assembled
   * - 3
     - ``ing_tile_desc`` valid and held until the tile is issued

The completing beat of a tile cannot arrive before cycle 3, so the port never
waits for the descriptor. The bound checker asserts this.

The descriptor copies rnti, layers, mod, scale and deadline from the table
entry, takes nrec from the lookup, slot from ``tm_act_slot`` and time from
the symbol's timestamp. ``erase`` is set when the channel tile is invalid or
the tile belongs to the rest of an early-ended symbol, or when the tile fails
the IRC tile check below.

RE whitening
------------

Every RE of a symbol passes ``slv_irc_whiten``, a pipeline of two register
stages behind the beat register: the 32 exact products of the PRB's whitening
matrix with the RE, then the sums, the rounding and the saturation given in
the specification's chapter on interference rejection (section Whitening
products). A PRB whose whitening store entry is not valid passes its REs
unchanged through the same registers. Vectors 0 to 2 of a tile are held as
they leave the pipeline, and vector 3 joins them in ``ing_tile_y`` in cycle
``t+2``, so the lane starts in cycle ``t+3`` as before and the tile latency
does not change. Vectors outside the valid mask are zeroed there.

The ingest reads the whitening store ahead of the REs. With a PRB's first RE
it reads the next PRB's entry, which is back 11 beats before it is needed.
Between symbols and with the last beat of a symbol it reads PRB 0 in every
cycle, and a symbol's first RE takes PRB 0 from the read of the cycle before.
A read in the commit cycle already sees the bank that the commit makes active,
so a symbol 0 accepted in the cycle after the commit gets the new slot's
entry. The entry (W, e, valid bit and allocation index) is loaded with the
PRB's first RE and travels with its REs, so a bank swap never meets REs in
flight.

IRC tile check
--------------

When the descriptor is assembled (cycle 2 of the tile pipeline), the entry of
the tile's PRB is compared with the committed descriptor: the entry that came
with the PRB's first RE, or the prefetched entry when that RE has not arrived
yet.

.. list-table::
   :header-rows: 1

   * - Descriptor IRC bit
     - Entry
     - Result
   * - set
     - valid and written by this allocation index
     - IRC tile
   * - set
     - not valid, or written by another index
     - mismatch
   * - clear
     - not valid
     - plain tile
   * - clear
     - valid
     - mismatch

A mismatch sets the tile's erase bit, and ``ing_ev_irc_mismatch`` is high one
cycle after the tile's issue with ``ing_ev_irc_alloc``, ``ing_ev_irc_rnti``,
``ing_ev_sym`` and ``ing_ev_slot`` for the event record. The check is made for
every tile with data, whatever its channel valid bit, and not for the erased
tiles that an early end issues. The descriptor of a tile whose allocation has
IRC on carries the IRC bit, the entry's e and the noise reciprocal 2^(-2e)
(mantissa ``0x8000``, exponent ``-2e``) in place of the channel store's.

Issue
-----

``ing_issue`` is high for one cycle, the issue cycle ``t``. For a tile with
data it is the handshake cycle of the tile's fourth beat (subcarrier ``4t+3``,
also when that subcarrier is padding). An erased tile after an early end
issues in a cycle with no beat, the first cycle with ``dsp_can_issue`` high
that is at least three cycles after the cycle that ends the symbol, or after
the issue of the previous erased tile. ``ing_tile_y``
is registered at the end of cycle ``t+2``, as the tile's last RE leaves the
whitening stages, and is valid from cycle ``t+3``, the lane's first cycle,
until two cycles after the next issue. Vector ``v``
of antenna ``a`` is at bits ``(v*4+a)*32``. Erased tiles after an early end
carry zero vectors. ``ing_ev_erased`` is high one cycle after the issue of
every tile whose erase bit is set.

``ing_issue`` is combinational from ``s_re_tvalid``, ``s_re_tuser`` and
``dsp_can_issue``.

Flow control
------------

``s_re_tready`` depends on internal state, on ``dsp_can_issue``,
``tm_commit`` and ``symbol_strobe``, and on the TUSER of a beat that would
start a symbol. It never depends on TDATA. It is low only in these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - TREADY
   * - ``port_en`` low
     - low
   * - commit cycle (``tm_commit``)
     - low
   * - first beat of a symbol that may not start yet
     - low until the strobe or the commit
   * - fourth beat of a tile with data
     - ``dsp_can_issue``
   * - after an early end, up to and including the cycle after the issue of
       the last erased tile (or the cycle after the end, when no erased tile
       is left)
     - low
   * - a beat whose index differs from the symbol in progress
     - low, the symbol ends early

The cycle after the last erased tile, or after an end that leaves no erased
tile, does not count as a symbol in progress for a late-input event of cause
1 (interface document, section Deadlines).

Commit window
-------------

``ing_commit_ok`` is high when no symbol is in progress, no tile is partly
formed and the ingest is not in the cycles after an early end given under
Flow control, and one of these holds:
``tm_act_valid`` is low, symbol 13 of the active slot has ended, or the beat
waiting at the port is a first beat that belongs to the next slot. It is
combinational from ``s_re_tvalid``, ``s_re_tuser`` and ``symbol_strobe``. While
a symbol is being dropped after a missing TLAST, the ingest counts as between
symbols.

Framing errors and reset
------------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Event
   * - no TLAST on subcarrier 3,275
     - The symbol ends by count. Later beats with the same index are accepted
       and dropped up to and including a beat with TLAST. A beat with another
       index starts the next symbol.
     - ``ing_ev_tlast_missing``
   * - TLAST before subcarrier 3,275
     - The beat is taken and the symbol ends with it. The rest of its data
       tiles, including a partly received tile, are issued as erased tiles
       with their normal valid mask and first and last flags.
     - ``ing_ev_early_end``
   * - new index before subcarrier 3,275
     - The beat waits, the symbol ends before it and its remaining data tiles
       are issued as erased tiles. The beat then starts the next symbol.
     - ``ing_ev_early_end``
   * - reset
     - Beats are accepted and dropped until a beat with TLAST has passed or
       ``symbol_strobe`` has been high.
     - none

Every control register is reset by ``rst_n``. The tile buffer, the vectors and
the timestamp hold data only and are not reset.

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
   * - ``s_re_tvalid``, ``s_re_tready``, ``s_re_tlast``
     - in, out, in
     - 1
     - RE stream handshake and symbol end
   * - ``s_re_tdata``
     - in
     - 128
     - four antennas of 16-bit I and Q
   * - ``s_re_tuser``
     - in
     - 4
     - symbol index
   * - ``symbol_strobe``
     - in
     - 1
     - ends the drop after reset, holds index 0
   * - ``tm_act_valid``, ``tm_pend_valid``, ``tm_commit``
     - in
     - 1
     - slot state from the timing controller
   * - ``tm_strobe_seen``
     - in
     - 14
     - strobes seen for the active slot
   * - ``tm_act_slot``
     - in
     - 8
     - slot number for the descriptor
   * - ``ing_commit_ok``
     - out
     - 1
     - the slot may change now
   * - ``ing_ts_sym``, ``tm_ts``
     - out, in
     - 4, 64
     - timestamp lookup
   * - ``host_act_table``
     - in
     - 16 x 88
     - active allocation table
   * - ``ing_cs_tile``, ``ing_cs_alloc``
     - out
     - 10, 4
     - channel lookup request
   * - ``cs_tile_valid``, ``cs_nrec``
     - in
     - 1, 22
     - channel lookup result, one cycle later
   * - ``ing_tile_desc``
     - out
     - 203
     - descriptor of the next tile
   * - ``dsp_can_issue``
     - in
     - 1
     - the dispatcher accepts the tile in this cycle
   * - ``ing_issue``
     - out
     - 1
     - tile issued
   * - ``ing_tile_y``
     - out
     - 512
     - the tile's four vectors, whitened, from the third cycle after the issue
   * - ``ws_rd_en``, ``ws_rd_prb``
     - out
     - 1, 9
     - whitening store read of the active bank
   * - ``ws_rd_entry``, ``ws_rd_valid``
     - in
     - 266, 1
     - entry and valid bit, one cycle after the read
   * - ``ing_ev_irc_mismatch``, ``ing_ev_irc_alloc``, ``ing_ev_irc_rnti``
     - out
     - 1, 4, 16
     - IRC tile check event and its record fields
   * - ``ing_ev_tlast_missing``, ``ing_ev_early_end``,
       ``ing_ev_sym_seq``, ``ing_ev_erased``
     - out
     - 1
     - event pulses for the host counters

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - completing beat to ``ing_issue``
     - 0 cycles (same cycle)
     - ``full_band_rate``
   * - ``ing_issue`` to ``ing_tile_y``
     - 3 cycles
     - every test
   * - 273-PRB symbol at 8-cycle issue spacing, first beat to last issue
     - 6,547 cycles (819 tiles, 3 + 8 x 818)
     - ``full_band_rate``
   * - synthesis at the slow corner, layout estimate, with the RE whitening
     - 24,267 cells, 3,526 registers, worst slack +52 ps on the product
       stage of ``slv_irc_whiten`` (16 x 16 bit products); the netlist as
       written, with ideal clocks, has -150 ps on the late-input path from
       ``tm_cycle_ts`` and -131 ps on the product stage before the layout's
       repair
     - ``make synth SYNTH_TOP=slv_ingest``

Verification
------------

The checker ``rtl/checkers/slv_ingest_chk.sv`` asserts the AXI-Stream hold
rule on the input, TREADY low without ``port_en`` and in the commit cycle,
that every issue is allowed by ``dsp_can_issue`` and comes from a completing
beat or an erased tile, that the plan and descriptor are ready whenever a
completing beat is offered, that the descriptor and ``ing_tile_y`` hold
between issues, and that ``ing_commit_ok`` is only high between symbols.

The testbench drives the port with an AXI-Stream source and stands in for
the timing controller, the channel store, the whitening store and the
dispatcher. The whitening store's stand-in answers each read one cycle later
and drives random entries in the cycles after no read. A transaction
model written from the specification predicts every issued descriptor, the
vectors and the event counts from the beat stream. In every cycle the
testbench also checks that TREADY is low only for a first beat or a
completing beat, and that a commit is taken only with ``ing_commit_ok``.

.. list-table:: Unit test results (``cd dv && python3 -m pytest -q tests/unit/ingest``)
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``selection_shapes``
     - seven symbols of a slot, 9 valid entries of many shapes with invalid
       entries between them, both DMRS modes, six invalid channel tiles
     - pass
   * - ``start_rules``
     - source ahead of the strobes, late symbol 13 under the old slot after
       the next slot strobe, symbol 0 held until the commit, a commit while
       dropped beats arrive
     - pass
   * - ``zero_after_empty_slot``
     - symbol 0 offered in the cycle after a slot strobe, with no symbol
       started in the old slot, waits for the commit
     - pass
   * - ``dispatcher_backpressure``
     - ``dsp_can_issue`` held low for 150 cycles twelve times and low half
       of the cycles in between
     - pass
   * - ``framing_errors``
     - two missing TLASTs, early TLAST on a tile's second and fourth beat,
       new index mid-allocation and at a tile boundary, a one-beat symbol, an
       index out of sequence
     - pass
   * - ``reset_mid_symbol``
     - reset during a full-band symbol, a beat taken in the first cycle of
       ``port_en``, drop up to TLAST, second reset left by a symbol strobe
     - pass
   * - ``tready_independent_of_data``
     - the same traffic with two data seeds gives the same TREADY in every
       cycle
     - pass
   * - ``full_band_rate``
     - 819 tiles at exactly 8-cycle spacing
     - pass
   * - ``irc_tile_check``
     - three symbols with IRC allocations at PRBs 0 to 9, 20 to 29 and 263
       to 272 around a plain one, a missing entry, entries of another
       allocation, entries in the plain allocation and outside every
       allocation, 10% source pauses and 20% dispatcher stalls; each tile's
       erase bit, IRC bit, exponent, reciprocal and whitened vectors against
       the transaction model and ``irc_model``, and the mismatch events
     - pass
   * - ``irc_slot_change_and_early_end``
     - symbol 0 of a slot whose table and whitening store differ from the
       last one's, taken in the cycle after the commit, then TLAST on
       subcarrier 129 inside an IRC PRB and a full symbol after it
     - pass
