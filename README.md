# Salavan-MIMO

Salavan-MIMO is a soft-output MIMO detector for 5G NR uplink PUSCH on a
273-PRB, 30 kHz carrier received on four antennas. It detects one to four
layers of QPSK, 16-QAM, 64-QAM or 256-QAM per resource element with three
lanes, each running a sorted CORDIC QR decomposition and an on-demand K-best
search (K=10) with soft output. 8-bit max-log LLRs leave in codeword order
exactly 197 cycles after the tile that produced them entered. The RTL is
Verilog-2005 with bound SystemVerilog checkers, for ASAP7 at 368.64 MHz.

```
               APB4        slot/symbol strobes, time_count
                 |                  |
           +-----v-----+      +-----v------+
           | slv_host  |<---->| slv_timing |  cycle stamps, late-input check
           | event log |      +-----+------+
           +-----+-----+            | capture, commit, bank tags
                 | tables           |
   RE stream +---v-------+    +-----v----------+   channel stream
  ---------->| slv_ingest|<-->| slv_chan_store |<-----------------
             +---+-------+    +-----+----------+
                 | tiles            | H (SRAM banks)
             +---v------------------v---+
             |       slv_dispatch       |  round robin, 40/8-cycle cadence, credit
             +---+---------+---------+--+
                 |         |         |
            +----v---+ +---v----+ +--v-----+   slv_lane x3: slv_qr -> slv_kbest
            | lane 0 | | lane 1 | | lane 2 |   (slv_ped_sort) -> slv_soft, and
            +----+---+ +---+----+ +--+-----+   slv_lane_quality records
                 |         |         |
                 |  tile records     +-------> slv_stats: SINR and EVM per slot,
                 |         |         |         page read through slv_host
             +---v---------v---------v--+
             |        slv_output        |  fixed windows, packing, 128-beat FIFO,
             +------------+-------------+  late-output check
                          | LLR stream (AXI4-Stream, TUSER: UE, slot, symbol, time)
                          v
```

## Features

- AXI4-Stream inputs for REs (four antennas of 16-bit I and Q) and channel
  estimates (one 4x4 matrix per four-subcarrier tile), AXI4-Stream LLR output
  with TKEEP, TLAST per allocation and symbol, and TUSER.
- APB4 registers: shadow, pending and active tables of 16 allocations
  committed at the slot boundary, validation, counters, interrupt. The C
  header is `sw/slv_regs.h`.
- Symbol framing by the ingest's own count, with erased tiles for early ends,
  late channel estimates and a skipped slot.
- Channel store in two banks of `fakeram7_256x256` macros with per-tile valid
  bits and an on-chip Newton-Raphson noise reciprocal.
- Sorted CORDIC QR with the V-BLAST detection order computed from the minors
  of the Gram matrix, K-best with PE-I, PE-II and a streaming PED sorter,
  completed discarded paths (the best of every level, and the second and
  third of levels 4 to 7 on a third candidate lane) and a counter-hypothesis
  for every bit of the last two real levels, max-log LLRs mapped per real
  column, with relaxed clipping.
- One fixed latency for every mode and channel, with credit-based issue so
  the lanes never stall.
- Late-input and late-output checks counted in cycles from each symbol
  strobe, and a 16-record event log of late, framing, late-channel and
  skipped-slot events and dropped quality records, stamped with the radio
  time of the cycle they arose in.
- Quality statistics: per-UE, per-layer post-detection SINR and EVM from
  every tile's R diagonal, noise reciprocal and best path, published once per
  slot on a double-buffered register page. Records that arrive while their
  set is being formed are counted in STATS_DROPPED with an interrupt bit.

The design is described in `doc/specification.rst` (with a chapter per unit),
the ports and registers in `doc/interface.rst`, the review findings in
`doc/design_review.rst`, and the tests in `doc/verification.rst` and
`doc/acceptance.rst`. The tools that run each step are listed in
`tools/README.rst`.

## Testing

```
make lint test elab
```

`.ci/run` installs the Python packages of `dv/requirements.txt` and ccache and
runs `make ci`: `lint`, the tests with coverage on (`test-coverage`), `elab`,
`formal`, `mutants` and the coverage report (`coverage`). `make synth`,
`make pnr` and `make gatesim` run outside CI.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Tile latency, sink always ready | 197 cycles on all 11,868 tiles, no variation | at most 200, fixed | `make test` (`test_accept_latency.py`) |
| Full band, 273 PRB, 4 layers, 256-QAM | 11,096 cycles from first RE to last LLR | at most 11,200 | `make test` (`test_accept_fullband.py`) |
| Four symbols, sink ready 80% of cycles | every deadline met, smallest margin 92 cycles | no deadline missed | `make test` (`test_accept_fullband.py`) |
| 16-QAM sign agreement with exhaustive ML at 9, 12, 15 dB | 0.9937, 0.9982, 0.9995 | at least 0.99 | `make test` (`test_accept_soft.py`) |
| Raw BER over reference, 16/64/256-QAM, three SNRs each | 1.05, 1.05, 1.08 / 1.09, 1.04, 0.99 / 1.05, 1.17, 1.60 | at most 1.25 | `make test` (`test_accept_soft.py`) |
| LLR quality: LLRs at the clip value where the reference is below half of it, worst bit position over three SNRs | 1.49% (16-QAM, b0), 1.20% (64-QAM, b2), 1.81% (256-QAM, b2) | at most 2% at every bit position | `make test` (`test_accept_llr_quality.py`) |
| Last-two-level LLRs at the clip value with the column-1 alternatives, against the model without them | 0 against 6.2% (16-QAM), 0.3% against 16.7% (64-QAM), 8.1% against 19.5% (256-QAM) | at most half | `make test` (`test_top_counter.py`) |
| One layer against py3gpp's demodulator | within 1.08 LSB | within quantization | `make test` (`test_accept_py3gpp.py`) |
| Synthesis of `slv_top`, slow corner, 2.713 ns | 2,540,463 cells, +88 ps by the layout estimate | no negative slack | `make synth` |
| Line and branch coverage of the RTL over the whole suite | 98.8% of lines, 99.2% of branches, all 63 cover points of `slv_cover_chk.sv` reached | at least 90% each, every point | `make test-coverage`, `make coverage` |
| Proofs of order, exact latency, credit and loss on the dispatcher and output unit | pass, unbounded (k-induction) | pass | `make formal` |
| Mutants, 38 one-line faults | 36 killed, 2 waived as equivalent in use | every fault killed or at most 2 waived | `make mutants` |
| Layout of 15 units and sub-units (table in `doc/synthesis.rst`) | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, each routed netlist equivalent to its RTL | no violation, no negative slack | `make pnr` |
| Netlist of `slv_top` from X in four states | control outputs known from the release, one top-level test of one PRB passes against the model | both | `make gatesim` |

The lane and the statistics unit are laid out by the sub-units that hold
their deepest paths, the QR engine whole (213,633 cells, because no smaller
module holds its rotation path), and the units under 40,000 cells whole
(`doc/synthesis.rst`). Figures of `make pnr`, `make synth` and
`make gatesim` were taken at the commits that `doc/synthesis.rst` and
`tools/README.rst` name.

## Known issues

| Issue | Reason |
|---|---|
| BER ratio 1.60 at 256-QAM and 28 dB against 1.25 (`test_accept_soft.py`, expected failure) | The V-BLAST detection order brought 16-QAM and 64-QAM within the target. The floating-point search with that order gives 1.45 at this point, and the fixed-point QR at eight CORDIC iterations adds the rest. A real-valued interleaved order (a pivoted Cholesky in place of the CORDIC QR that the requirements name) would reach 1.10 on the test's vectors, but is not built (QR engine chapter, detection order study) |
| The netlist runs only the short top-level test (one PRB, about 500 cycles) | The netlist simulates at about 0.7 cycles per second in about 18 GB, so the full-symbol test (3,800 cycles) runs on the RTL only |
| The QR engine uses 2-D Givens pairs on complex layers, not the multi-dimensional Givens and Householder steps over the eight real columns that the requirements and the detection order study call for | The real-valued plan (chapter Real-valued sorted QR plan) meets the 5% fixed-point rule with ten micro-steps and a correction step, but its resolve cycle misses 2.713 ns within the 52 cycles that the latency limit leaves, and its rotation arrays are estimated at 3.9 million cells per lane, so it is not built |
| `make pnr` and `make gatesim` were not run after the counter-hypothesis, dropped-record and third-lane changes, and the new modules `slv_kbest_alt` and `slv_kbest_rank` are not among the layout units | The whole design and the changed units were synthesized after the third-lane change, with 88 ps to spare on `slv_top`, 3 ps on `slv_kbest` and 2 ps on `slv_soft` by the layout estimate (K-best search and soft-output unit chapters, section Synthesis). The layout and netlist figures above are from the commits named in `doc/synthesis.rst` |
| The CI time on a two-core machine was measured at 64 minutes before the tests of the counter-hypotheses and the LLR quality were added, and is expected under 80 minutes with them | `doc/verification.rst`, Continuous integration |
