# Salavan-MIMO

Salavan-MIMO is a soft-output MIMO detector for 5G NR uplink PUSCH on a
273-PRB, 30 kHz carrier received on four antennas. It detects one to four
layers of QPSK, 16-QAM, 64-QAM or 256-QAM per resource element with three
lanes, each running a sorted CORDIC QR decomposition and an on-demand K-best
search (K=10) with soft output. 8-bit max-log LLRs leave in codeword order
exactly 192 cycles after the tile that produced them entered. The RTL is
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
- Sorted QR with column ordering, K-best with PE-I, PE-II and a streaming PED
  sorter, completed discarded paths and last-level counter-hypotheses, max-log
  LLRs with relaxed clipping.
- One fixed latency for every mode and channel, with credit-based issue so
  the lanes never stall.
- Late-input and late-output checks counted in cycles from each symbol
  strobe, and a 16-record event log of late, framing, late-channel and
  skipped-slot events stamped with the radio time of the cycle they arose in.
- Quality statistics: per-UE, per-layer post-detection SINR and EVM from
  every tile's R diagonal, noise reciprocal and best path, published once per
  slot on a double-buffered register page.

The design is described in `doc/specification.rst` (with a chapter per unit),
the ports and registers in `doc/interface.rst`, the review findings in
`doc/design_review.rst`, and the tests in `doc/verification.rst` and
`doc/acceptance.rst`. The tools that run each step are listed in
`tools/README.rst`.

## Testing

```
make lint test elab
```

`.ci/run` installs the Python packages of `dv/requirements.txt` and runs
`make ci`: `lint`, the tests with coverage on (`test-coverage`), `elab`,
`formal`, `mutants` and the coverage report (`coverage`). `make synth` and
`make pnr` run outside CI.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Tile latency, sink always ready | 192 cycles on all 11,868 tiles, no variation | at most 200, fixed | `make test` (`test_accept_latency.py`) |
| Full band, 273 PRB, 4 layers, 256-QAM | 11,091 cycles from first RE to last LLR | at most 11,200 | `make test` (`test_accept_fullband.py`) |
| Four symbols, sink ready 80% of cycles | every deadline met, smallest margin 94 cycles | no deadline missed | `make test` (`test_accept_fullband.py`) |
| 16-QAM sign agreement with exhaustive ML at 9, 12, 15 dB | 0.9929, 0.9974, 0.9985 | at least 0.99 | `make test` (`test_accept_soft.py`) |
| Raw BER over reference, 16/64/256-QAM, three SNRs each | 1.07, 1.09, 1.60 / 1.12, 1.11, 1.46 / 1.07, 1.23, 2.09 | at most 1.25 | `make test` (`test_accept_soft.py`) |
| One layer against py3gpp's demodulator | within 1.08 LSB | within quantization | `make test` (`test_accept_py3gpp.py`) |
| Synthesis of `slv_top`, slow corner, 2.713 ns | 1,874,773 cells, +75 ps by the layout estimate | no negative slack | `make synth` |
| Line and branch coverage of the RTL over the whole suite | 99.7% of lines, 99.9% of branches, every cover point of `slv_cover_chk.sv` reached | at least 90% each | `make test-coverage`, `make coverage` |
| Proofs of order, exact latency, credit and loss on the dispatcher and output unit | pass, unbounded (k-induction) | pass | `make formal` |
| Layout of `slv_dispatch`, `slv_timing`, `slv_host`, `slv_chan_store`, `slv_ingest` | every net routed, no router DRC violation, worst setup +234 ps (WC), worst hold +5 ps (BC), each routed netlist equivalent to its RTL | no violation, no negative slack at WC and BC | `make pnr` |
| Layout of `slv_output` | timing met at both corners and equivalent, but 628 router DRC violations at the register-file macro edges | no DRC violation | `make pnr` |

The units above 40,000 cells have not been laid out, and gate-level
simulation has not been run. `doc/synthesis.rst` has the per-unit layout
figures.

## Known issues

| Issue | Reason |
|---|---|
| BER ratio above 1.25 at the highest SNR of every modulation (`test_accept_soft.py`, expected failures) | The detection order study (QR engine chapter, `python3 dv/model/ordering_study.py`) finds no order that keeps the CORDIC QR and reaches 1.25. The only option that does on the test's vectors, a pivoted Cholesky in place of the CORDIC QR that the requirements name, still gives 1.35 at 64-QAM 22 dB on a ten-times sample. It is planned and reviewed but not built until that change of architecture is agreed |
| The quadrature bits of the last level (b1, b3, b5, b7 of 256-QAM) have no counter-hypothesis of their own | Only the in-phase bits of the last level get one. In 400 model vectors of 256-QAM, b1 was at the clip value in 214 |
| Units above 40,000 cells are not laid out, `slv_output` has 628 router DRC violations at its register-file macros, and no netlist has been simulated | The violations come from signal pins 24 nm from the macro's power pin ends in its LEF, which a routing halo did not clear |
| The event log and the deadline checks have no mutant row, and the statistics unit has one | The table's rows were drawn before these were built, and a later draw added only one statistics row |
| Event-log and statistics cover points of the test plan are not cover properties yet | They are reached by the named tests, but the coverage report counts only the properties of `slv_cover_chk.sv` |
| The test suite runs far past its ten-minute aim, and its time on a two-core machine has not been measured | The top-level Verilator build of about 1.9 million cells takes 20 minutes on its own, and the acceptance tests simulate full symbols |
| Records of a slot whose statistics set is still being formed are dropped without a count | Reached only when two commits come closer than the drain and formation time (about 2,300 cycles) |
| The smallest deadline margin of the four-symbol run was 94 cycles in one test and 96 in another with the same traffic | Not isolated. The two tests write different registers before the traffic, which may shift the sink's random ready pattern against it |
