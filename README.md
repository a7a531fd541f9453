# Salavan-MIMO

Salavan-MIMO is a soft-output MIMO detector for 5G NR uplink PUSCH on a
273-PRB, 30 kHz carrier received on four antennas. It detects one to four
layers of QPSK, 16-QAM, 64-QAM or 256-QAM per resource element with three
lanes, each running a real-valued sorted CORDIC QR decomposition and an
on-demand K-best search (K=10) with soft output. 8-bit max-log LLRs leave in
codeword order exactly 200 cycles after the tile that produced them entered.
The RTL is Verilog-2005 with bound SystemVerilog checkers, for ASAP7 at
368.64 MHz.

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
- Real-valued sorted QR in real SQRD order over the eight real columns, with
  Householder CORDIC steps on carry-save arrays, K-best with PE-I, PE-II and a
  streaming PED sorter, completed discarded paths (the best of every level, and
  the second and third of levels 4 to 7 on a third candidate lane) and a
  counter-hypothesis for every bit of the last two real levels, max-log LLRs
  mapped per real column, with relaxed clipping.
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
| Tile latency, sink always ready | 200 cycles on all 11,868 tiles, no variation | at most 200, fixed | `make test` (`test_accept_latency.py`) |
| Full band, 273 PRB, 4 layers, 256-QAM | 11,099 cycles from first RE to last LLR | at most 11,200 | `make test` (`test_accept_fullband.py`) |
| Four symbols, sink ready 80% of cycles | every deadline met, smallest margin 90 cycles | no deadline missed | `make test` (`test_accept_fullband.py`) |
| 16-QAM sign agreement with exhaustive ML at 9, 12, 15 dB | 0.9947, 0.9983, 0.9998 | at least 0.99 | `make test` (`test_accept_soft.py`) |
| Raw BER over reference, 16/64/256-QAM, three SNRs each | 1.04, 1.04, 1.10 / 1.06, 1.04, 1.00 / 1.05, 1.10, 1.14 | at most 1.25 | `make test` (`test_accept_soft.py`) |
| The same with the QR engine's bit-exact model and the floating-point search, on the ten-times sample of the detection order study | 1.01, 1.00, 1.02 / 1.02, 1.04, 1.31 / 1.01, 1.03, 1.19 | at most 1.25 | `make order-study` |
| Bit errors of that model against a floating-point QR in the same order, summed over the nine SNRs | 108,722 against 108,859, 0.98 to 1.02 times at each SNR | none stated | `make order-study` |
| LLR quality: LLRs at the clip value where the reference is below half of it, worst bit position over three SNRs | 1.12% (16-QAM, b0), 1.08% (64-QAM, b3), 1.46% (256-QAM, b3) | at most 2% at every bit position | `make test` (`test_accept_llr_quality.py`) |
| Last-two-level LLRs at the clip value with the column-1 alternatives, against the model without them | 0 against 9.9% (16-QAM), 0 against 11.5% (64-QAM), 6.5% against 20.3% (256-QAM) | at most half | `make test` (`test_top_counter.py`) |
| One layer against py3gpp's demodulator | within 0.63 LSB | within quantization | `make test` (`test_accept_py3gpp.py`) |
| Synthesis of `slv_qr`, slow corner, 2.713 ns | 1,045,163 cells, +59 ps by the layout estimate | no negative slack, 650,000 cells | `make synth SYNTH_TOP=slv_qr` |
| Synthesis of `slv_top`, slow corner, 2.713 ns | 5,282,163 cells, -5 ps by the layout estimate | no negative slack | `make synth` |
| Line and branch coverage of the RTL over the whole suite | 94.3% of lines, 96.2% of branches (the lines of constant functions, which run only at elaboration, count as missed), all 67 cover points of `slv_cover_chk.sv` reached | at least 90% each, every point | `make test-coverage`, `make coverage` |
| Proofs of order, exact latency, credit and loss on the dispatcher and output unit | pass, unbounded (k-induction) | pass | `make formal` |
| Mutants, 42 one-line faults | 38 killed, 2 waived as equivalent in use, 2 proved equivalent | every fault killed, proved equivalent or at most 2 waived | `make mutants` |
| Layout of 19 units and sub-units (table in `doc/synthesis.rst`) | every net routed, no router DRC violation, each routed netlist equivalent to its RTL, no negative setup or hold slack at WC and BC but for the QR engine's leader unit, which misses setup at WC by 63 ps from input to output | no violation, no negative slack | `make pnr` |
| Netlist of `slv_top` from X in four states, former complex QR engine | control outputs known from the release, one top-level test of one PRB passes against the model | both | `make gatesim` |

The lane and the statistics unit are laid out by the sub-units that hold
their deepest paths, the QR engine by its leader, front-end and output units,
the units under 40,000 cells whole, and the covariance unit and the channel
store that contains it whole as well (`doc/synthesis.rst`). Figures of
`make pnr`, `make synth` and `make gatesim` were taken at the commits that
`doc/synthesis.rst` and `tools/README.rst` name. The test figures were
measured on the real-valued QR engine (`doc/acceptance.rst`).

## Known issues

| Issue | Reason |
|---|---|
| The QR engine takes 1,045,163 cells per lane against a budget of 650,000, a miss by 61% (`make synth SYNTH_TOP=slv_qr`) | Every coordinate of the rotation arrays is a carry-save follower with two micro-step trees and a compensation tree, so that no carry-propagate add falls in a step's cycles |
| The QR engine is laid out only by its leader, front-end and output units, and the leader unit misses setup at WC by 63 ps on a path from input to output (`make pnr`) | The follower arrays (about 730,000 cells) and the conversion units have no sub-module small enough for the layout flow here, and the leader unit's failing path runs through the array in the engine, where its ports are not timed at 0.30 of the period. Its paths from register to register close with 208 ps |
| BER ratio 1.31 at 64-QAM and 22 dB against 1.25 on the ten-times sample of the detection order study with the engine's bit-exact model (`make order-study`) | The floating-point real SQRD order gives 1.32 at this point, so the loss comes from the order and the K=10 search and not from the engine's arithmetic. The acceptance test's own vectors give 1.00 there |
| `slv_top` misses 2.713 ns by 5 ps by the layout estimate (`make synth`), on a step of the statistics unit's SINR divider, after -102, -71 and -61 ps in three earlier builds with the real-valued engine | The path closes in the layout of `slv_stats_form`. `slv_top` has not been built with a higher effort or for speed |
| The netlist test was not run with the real-valued QR engine (`make gatesim`) | The netlist of `slv_top` has 5.4 million cells, and at 2.5 million the simulator already took about 18 GB of the machine's 24 GB |
| The netlist runs only the short top-level test (one PRB, about 500 cycles) | The netlist simulates at about 0.7 cycles per second in about 18 GB, so the full-symbol test (3,800 cycles) runs on the RTL only |
| `make pnr` was not run after the counter-hypothesis, dropped-record and third-lane changes but for the QR engine's units, and the modules `slv_kbest_alt` and `slv_kbest_rank` are not among the layout units | The changed units were synthesized (`doc/synthesis.rst`). The layout figures above are from the commits named there |
