Output unit
===========

``slv_output`` takes the LLR vectors of the three lanes, packs each tile's
LLRs in codeword order into 128-bit beats of sixteen 8-bit LLRs, writes the
beats into a 128-beat FIFO and sends them on the LLR stream. Every tile's last
beat enters the FIFO a fixed number of cycles after the tile's vector 3 leaves
its lane, and a tile's beats enter in consecutive cycles. Because the
dispatcher issues tiles at least 8 cycles apart and no tile has more than 8
beats, the tiles' write windows never overlap and follow issue order, so the
lanes are merged without arbitration.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``slv_output``
     - cycle counter, tile schedule queue, window, select and mux stages
   * - ``slv_output_lane``
     - one per lane: tile queue, vector capture, quantization, packing of a
       vector into codeword order, four vector slots
   * - ``slv_output_port``
     - beat FIFO in ``slv_ram_1r1w``, side queue, read pipeline, output and
       skid registers, credit returns

Each lane keeps a queue of up to 8 tiles (start time, valid mask and
modulation), pushed by ``dsp_lane_start``. A lane holds at most five tiles
between start and its vector 3, because it takes one tile per 40 cycles. The
vectors of the tile at the head arrive at fixed ages after its start, and
``lane_llr_valid`` is not used to capture them. The bound checker compares the
flag with the schedule in every cycle.

The schedule queue holds 16 tiles in lane start order with the fields that
the window and the LLR stream need. Its depth equals the side queue's,
because every tile in it holds a side-queue credit.

Datapath
--------

A captured vector is quantized and packed in the same cycle and stored in the
lane's next free slot, so the valid vectors of a tile sit in slots 0 to
``n - 1``. Each 13-bit internal LLR ``x`` becomes
``clamp((x + 16) >>> 5, -127, 127)``. Packing takes layer ``l``, bit ``b`` from
position ``(l*8 + b)`` of the lane vector to position ``l*bits + b`` of the
slot, where ``bits`` is 2, 4, 6 or 8.

A tile's window opens when the cycle counter reaches the start time stored
with the tile, which is its lane start plus a fixed age less its beat count.
In each window cycle one beat passes three stages:

- window: beat index ``j`` and the tile's figures (beat count, LLRs per vector
  ``m``, ``2m``, ``3m``, total LLRs, lane);
- select: for byte ``k`` the LLR index ``q = 16j + k`` gives the slot
  ``r = floor(q / m)`` by three comparisons and the position ``q - r*m``, and
  bytes at or past the tile's LLR count are masked;
- mux: the sixteen bytes are read from the lane's 1024-bit slot buffer and
  the beat is registered for the FIFO write in the next cycle.

Only the last two beats of a tile can hold LLRs of its vector 3, and the mux
stages of those beats fall in the first two cycles after the vector is stored.
Bytes past the tile's last LLR are zero.

Schedule
--------

Cycle ``A`` is the cycle in which the tile's vector 3 is on ``lane_llr``, that
is ``A = start + SLV_LANE_LLR_LAT + 30``. ``B`` is the tile's beat count.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``A - 30 + 10v``
     - vector ``v`` quantized, packed and stored if its ``vmask`` bit is set
   * - ``A + 2 - B + j``
     - window stage of beat ``j``
   * - ``A + 4 - B + j``
     - FIFO write of beat ``j``
   * - ``A + 3``
     - FIFO write of the last beat (``SLV_OUT_WR_LAT``)
   * - ``A + 4``
     - FIFO read of the last beat, sink ready
   * - ``A + 6``
     - last beat on the port with TVALID (``SLV_OUT_LAT``)

The tile latency ``SLV_TILE_LAT`` of ``rtl/include/slv_latency.vh`` is the sum
of ``SLV_LANE_IN_LAT``, ``SLV_LANE_LLR_LAT``, 30 and ``SLV_OUT_LAT``. With the
lane figures in the include files when the unit test last ran
(``SLV_LANE_LLR_LAT`` = 153) it is 192 cycles.

FIFO and side queue
-------------------

The FIFO holds 128 beats of TDATA in two ``fakeregfile_128x64`` macros. The
read side keeps an output register and one skid register. It reads the macro
only when the beats held in those two registers and the read in flight, less
a beat leaving in the same cycle, leave room, so a beat is never lost under
backpressure and the sink sees one beat per cycle when it is always ready. A
beat is read no earlier than the cycle after its write, because the macro
returns the old word for a read of the word being written.

The side queue has 16 entries in flops, one per tile. An entry is written
when the tile's first beat is in the select stage, two cycles before that beat
enters the FIFO, and is freed when the tile's last beat leaves the port.

.. list-table:: Side-queue entry
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - user
     - 93
     - TUSER of every beat of the tile (rnti, slot, sym, time, erase)
   * - beats
     - 4
     - beat count, 1 to 8
   * - last LLRs
     - 4
     - LLR count of the last beat modulo 16, 0 for a full beat
   * - eop
     - 1
     - descriptor ``last``, TLAST on the tile's last beat
   * - deadline
     - 16
     - descriptor ``deadline``, kept for the late-output check

TKEEP, TLAST and TUSER are formed from the entry when a beat is read from the
macro and travel with it through the output registers. TKEEP has the lowest
``n`` bits set on a tile's last beat and all bits set otherwise.

Credit returns
--------------

``out_beat_ret`` is asserted for every beat handshake and ``out_tile_ret``
for the handshake of a tile's last beat. The dispatcher reserves a tile's
beats and one side-queue entry at issue and takes them back from these pulses,
so neither the FIFO nor the side queue can overflow. A tile with no valid
vector has no beats, is dropped from the schedule queue when its window would
open and uses no side-queue entry.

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
     - clock, asynchronous active-low reset
   * - ``port_en``
     - in
     - 1
     - port guard, TVALID is low while it is low
   * - ``dsp_lane_start``, ``dsp_lane_desc``
     - in
     - 3, ``SLV_TD_W``
     - one-hot lane start and the tile's descriptor
   * - ``lane_llr_valid``
     - in
     - 3
     - vector flags of the lanes, checked against the schedule only
   * - ``lane_llr``
     - in
     - 3 x ``SLV_LLR_VEC_W``
     - lane ``i`` at ``i*SLV_LLR_VEC_W``, layer ``l`` bit ``b`` at ``(l*8+b)*13``
   * - ``m_llr_tvalid``, ``m_llr_tready``
     - out, in
     - 1, 1
     - LLR stream handshake
   * - ``m_llr_tdata``, ``m_llr_tkeep``
     - out
     - 128, 16
     - LLR ``k`` of the beat at ``[8k+7:8k]``, valid bytes
   * - ``m_llr_tlast``, ``m_llr_tuser``
     - out
     - 1, 93
     - end of the allocation's LLRs in the symbol, tile fields
   * - ``out_beat_ret``, ``out_tile_ret``
     - out
     - 1, 1
     - credit returns to the dispatcher

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``LLR_LAT_OVERRIDE``
     - 0
     - lane start to vector 0, 0 takes ``SLV_LANE_LLR_LAT``
   * - ``FIFO_BEATS``, ``FIFO_AW``
     - 128, 7
     - FIFO depth and address width
   * - ``SIDE_DEPTH``, ``SIDE_AW``
     - 16, 4
     - side and schedule queue depth and address width

The parameters are changed only by the formal harness.

Reset clears every queue and pointer. Tiles in the lanes and beats in the FIFO
are dropped, and a packet in progress ends without TLAST.

Timing
------

.. list-table:: Synthesis at the slow corner (``make synth SYNTH_TOP=slv_output``)
   :header-rows: 1

   * - Cells
     - Registers
     - Area (um2)
     - Worst setup slack (ps)
   * - 31,589
     - 8,206
     - 4,967
     - +245

Most of the area is the three 1,024-bit slot buffers and the 16 byte
multiplexers of the mux stage, each of which selects from 128 LLRs.

Verification
------------

The checker ``rtl/checkers/slv_output_chk.sv`` asserts the AXI4-Stream rules
(TVALID held and the beat stable while stalled, TVALID low without
``port_en``, contiguous TKEEP), the FIFO, side-queue, schedule-queue and lane
queue bounds, that a window never opens while another runs, that every lane
flags its vectors exactly on the schedule, and that a tile's last beat is
written exactly ``SLV_LANE_LLR_LAT + 33`` cycles after its lane start.

The testbench issues tiles under a Python model of the dispatcher's issue
rule and credit, driven by the returns of the unit itself, starts them on the
lanes three cycles later and drives their LLR vectors at the lane schedule,
with random values on padded vectors and between vectors. Every beat is
compared with a Python model of packing and quantization (TDATA under TKEEP,
TKEEP, TLAST, TUSER and the tile return).

.. list-table:: Unit test results (``cd dv && python3 -m pytest -q tests/unit/output``)
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``output_random_backpressure``
     - random tiles, sink ready 70% of cycles with stalls of 200 to 900
       cycles, 329 tiles
     - pass
   * - ``output_exact_timing``
     - sink always ready, 600 tiles, every beat in its exact cycle, the last
       one ``SLV_TILE_LAT`` after issue
     - pass
   * - ``output_mixed_one_eight``
     - 1-beat and 8-beat tiles at the highest issue rate with long stalls
     - pass
   * - ``output_reset_mid_traffic``
     - three resets with tiles in flight, then exact timing again
     - pass

Formal proofs
-------------

The harness ``formal/slv_credit_harness.sv`` connects the dispatcher and the
output unit with the lanes replaced by a fixed delay (vector 0 two cycles after
the lane start), a 16-beat FIFO and a 4-entry side queue. Descriptors, offers
and the sink are free inputs. The ingest is assumed never to offer a tile
without valid vectors. The first tile reaches the FIFO 38 cycles after the
reset ends, so the depths below cover several tiles in flight, full credits
and credit returns that meet new issues. Each proof is run from the repository
root and is bounded.

.. list-table::
   :header-rows: 1

   * - Command
     - Property
     - Engine, depth
     - Result
   * - ``sby -f formal/order.sby``
     - lane starts follow issue order and the round robin, and every beat on
       the port belongs to the oldest tile not yet returned
     - smtbmc bitwuzla, 64 cycles
     - pass
   * - ``sby -f formal/credit.sby``
     - FIFO, side queue and schedule queue never exceed their depth, no write
       into a full FIFO or side queue, both credits within range
     - smtbmc bitwuzla, 60 cycles
     - pass
   * - ``sby -f formal/latency.sby``
     - the last beat of any tile enters the FIFO exactly
       ``SLV_LANE_IN_LAT + LLR_LAT + 33`` cycles after its issue
     - smtbmc bitwuzla, 100 cycles
     - pass

An unbounded proof of the credit property with abc pdr did not converge, and
a 64-cycle run checked steps 0 to 62 without a counterexample but was stopped
at its time limit in the last step. Neither is claimed. Each bounded run took
8 to 45 minutes on a loaded 8-core machine. ``make formal`` runs the three proofs through
``formal/run_formal.py``, which fails unless every one passes.
