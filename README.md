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
             | RE        | W  |  slv_irc: W,   |   (covariance beats
             | whitening |<---|  whitened H    |    of IRC packets)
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
- Interference rejection (MMSE-IRC) per allocation: a covariance per PRB on
  the channel stream, diagonal loading, a Cholesky factor with a
  Newton-Raphson reciprocal square root, the whitening matrix W = 2^e L^-1 in a
  two-bank whitening store, whitened channel beats and whitened REs, and a
  tile check against the committed descriptor. Allocations without it are
  detected bit for bit as before. A slot strobe that falls inside a
  covariance packet holds the commit only while the one PRB that the
  covariance unit took whole is written, at most 64 cycles.
- One fixed latency for every mode and channel, interference rejection on or
  off, with credit-based issue so the lanes never stall.
- Late-input and late-output checks counted in cycles from each symbol
  strobe, and a 16-record event log of late, framing, late-channel and
  skipped-slot events and dropped quality records, stamped with the radio
  time of the cycle they arose in.
- Quality statistics: per-UE, per-layer post-detection SINR and EVM from
  every tile's R diagonal, noise reciprocal and best path, published once per
  slot on a double-buffered register page. Records that arrive while their
  set is being formed are counted in STATS_DROPPED with an interrupt bit.

A priori input for iterative detection and decoding is not built yet. Its
bit-exact model and fixed-point study (`doc/units/prior_study.rst`), its
floating-point references (`doc/acceptance.rst`) and the plan of its
interfaces (`doc/units/prior_plan.rst`) are in the repository.

The design is described in `doc/specification.rst` (with a chapter per unit,
the covariance unit's in `doc/units/irc.rst`),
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
`make pnr`, `make gatesim-synth` and `make gatesim` run outside CI.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Tile latency, sink always ready | 200 cycles on all 11,868 tiles, no variation | at most 200, fixed | `make test` (`test_accept_latency.py`) |
| Full band, 273 PRB, 4 layers, 256-QAM | 11,099 cycles from first RE to last LLR | at most 11,200 | `make test` (`test_accept_fullband.py`) |
| Four symbols, sink ready 80% of cycles | every deadline met, smallest margin 90 cycles | no deadline missed | `make test` (`test_accept_fullband.py`) |
| 16-QAM sign agreement with exhaustive ML at 9, 12, 15 dB | 0.9947, 0.9983, 0.9998 | at least 0.99 | `make test` (`test_accept_soft.py`) |
| Raw BER over reference, 16/64/256-QAM, three SNRs each | 1.04, 1.04, 1.10 / 1.06, 1.04, 1.00 / 1.05, 1.10, 1.14 | at most 1.25 | `make test` (`test_accept_soft.py`) |
| The same with the bit-exact lane model and the LLR signs, on the ten-times sample of the detection order study | 1.05, 1.04, 1.05 / 1.06, 1.07, 1.29 / 1.05, 1.07, 1.17 | at most 1.25 | `make order-study` |
| The same with the QR engine's bit-exact model and the floating-point search, on that sample | 1.01, 1.00, 1.02 / 1.02, 1.04, 1.31 / 1.01, 1.03, 1.19 | at most 1.25 | `make order-study` |
| Bit errors of that model against a floating-point QR in the same order, summed over the nine SNRs | 108,722 against 108,859, 0.98 to 1.02 times at each SNR | none stated | `make order-study` |
| LLR quality: LLRs at the clip value where the reference is below half of it, worst bit position over three SNRs | 1.12% (16-QAM, b0), 1.08% (64-QAM, b3), 1.46% (256-QAM, b3) | at most 2% at every bit position | `make test` (`test_accept_llr_quality.py`) |
| Last-two-level LLRs at the clip value with the column-1 alternatives, against the model without them | 0 against 9.9% (16-QAM), 0 against 11.5% (64-QAM), 6.5% against 20.3% (256-QAM) | at most half | `make test` (`test_top_counter.py`) |
| One layer against py3gpp's demodulator, QPSK and 16-QAM | largest error 0.58 LSB (QPSK, 1,427 LLRs) and 0.63 LSB (16-QAM, 2,127 LLRs) | within quantization, that is within one LSB of the 8-bit port for every compared LLR | `make test` (`test_accept_py3gpp.py`) |
| Interference rejection, tile latency with IRC and plain allocations mixed | 200 cycles on all 11,937 tiles (5,484 whitened) | at most 200, fixed | `make test` (`test_accept_irc.py`) |
| Interference rejection, full band and four symbols with the sink ready 80% of cycles | 11,099 cycles, every deadline met with a smallest margin of 84 cycles | at most 11,200, no deadline missed | `make test` (`test_accept_irc.py`) |
| Interference rejection, raw BER over the whitened reference, two layers and two interferers 10, 20 and 30 dB above the noise, three SNRs each | 16-QAM 1.010 to 1.118, 64-QAM 1.011 to 1.172 but 1.318 at 30 dB, 256-QAM 1.038 to 1.219 but 1.275 at 30 dB; without IRC the same vectors give a raw BER of 0.030 to 0.457 | at most 1.25 | `make test` (`test_accept_irc.py`) |
| The same at the two 30 dB points on ten times the test's sample in the models: bit-exact lane with fixed-point whitening / with floating-point whitening / floating-point K=10 search | 64-QAM at 27 dB 1.11 / 1.09 / 1.00 (726, 713 and 655 against 652 errors), 256-QAM at 33 dB 1.13 / 1.13 / 1.04 (1,088, 1,090 and 1,003 against 967) | at most 1.25 | `make irc-accuracy-study` |
| Interference rejection with R = nvar I against the plain path, 16/64/256-QAM | mean LLR difference 0.21 / 0.29 / 1.50, above 2 in 0.42% / 3.14% / 12.4%, opposite signs 0 / 0 / 0.25% | at most 1 / 2 / 3, 3% / 8% / 20%, 0.5% (Covariance unit chapter) | `make test` (`test_accept_irc.py`) |
| Synthesis of `slv_irc`, slow corner, 2.713 ns | 45,461 cells, +0.7 ps by the layout estimate at 9712677 (46,463 cells and +81 ps at aed6705); its paths from register to register close with 206 ps at WC in the layout of the channel store that contains it at 522c42b (`make pnr`) | no negative slack | `make synth SYNTH_TOP=slv_irc` |
| Synthesis of `slv_qr`, slow corner, 2.713 ns | 1,075,063 cells, +49 ps by the layout estimate | no negative slack, 650,000 cells | `make synth SYNTH_TOP=slv_qr` |
| Synthesis of `slv_top`, slow corner, 2.713 ns | 5,237,104 cells, +2.4 ps by the layout estimate at 94bc625, with interference rejection and the bounded commit hold, in 14 min 30 s and 17.0 GB; the same cells and slack at 162653f, with the lane's context queue and vector feed in a unit of their own, in 15 min 14 s | no negative slack | `make synth` |
| Line and branch coverage of the RTL over the whole suite | 96.5% of lines, 96.8% of branches (the lines of constant functions, which run only at elaboration, count as missed), all 77 cover points of `slv_cover_chk.sv` reached | at least 90% each, every point | `make test-coverage`, `make coverage` |
| Proofs of order, exact latency, credit and loss on the dispatcher and output unit | pass, unbounded (k-induction) | pass | `make formal` |
| Mutants, 48 one-line faults of every unit, interference rejection included | 42 killed, 2 waived as equivalent in use, 4 proved equivalent | every fault killed, proved equivalent or at most 2 waived | `make mutants` |
| Layout of the 13 units of `make pnr`, every block of `slv_top` whole and the lane as its five units (Synthesis, section Layout results) | 12 units pass, the 11 laid out at 522c42b and the K-best search at 162653f: every net routed, no router DRC violation, each routed netlist equivalent to its RTL, recovery and removal timed at every asynchronous pin that no tie cell drives, no negative setup, hold, recovery or removal slack at WC and BC, the least setup slack +42.8 ps at WC in the statistics unit. The QR engine, laid out whole at 162653f, misses setup at WC by 205 ps and recovery at WC by 17 ps, and its equivalence check gives no answer, so `make pnr` fails (known issues) | no violation, no negative slack | `make pnr` |
| Netlist of `slv_top` from X in four states, without timing | control outputs known from the release, and the one-PRB, the full-symbol and a two-PRB interference rejection test replayed on it match the model, on the flat netlist of `make synth` at 94bc625 (5,237,104 cells) in 3 min 26 s and at most 8.9 GB, and on the netlist of `make gatesim-synth` with interference rejection (5,062,996 cells) in 4 min 39 s and at most 6.2 GB | both, on the 24 GB machine | `make gatesim` |

Every block of `slv_top` is laid out whole, those over 40,000 cells
included. The lane is laid out as its five units: the QR engine, the K-best
search, the soft-output unit, the quality unit and the context unit
`slv_lane_ctx`. The covariance unit is laid out inside the channel store that
contains it. The QR engine and the K-best search run one at a time on all
cores, and the other units side by side (Synthesis, section Placement and
routing). Figures of
`make pnr`, `make synth` and `make gatesim` were taken at the commits that
`doc/synthesis.rst` and `tools/README.rst` name. The test figures were
measured on the real-valued QR engine (`doc/acceptance.rst`).

## Known issues

| Issue | Reason |
|---|---|
| The QR engine takes 1,075,063 cells per lane against a budget of 650,000, a miss by 65% (`make synth SYNTH_TOP=slv_qr`) | Every coordinate of the rotation arrays is a carry-save follower with two micro-step trees and a compensation tree, so that no carry-propagate add falls in a step's cycles |
| The QR engine, laid out whole, misses setup at WC by 205 ps (`qr_in_valid` to `front_dot_q`), by 112 ps from register to register (`front_phase_q` to `front_dot_q`) and recovery at WC by 17 ps, so `make pnr` fails on it (`make pnr PNR_UNITS=slv_qr`). Its equivalence check, started from the reset, gives no answer within its budget of 3,600 s, so its routed netlist is not proved equal to the RTL | The misses come from hold buffers. The engine's clock tree takes about 470 ps at WC across its 486 um die, and an input changes 32 ps after the clock edge, so each path from an input needs about 500 ps of buffers for hold. In cycle 0 the dot products take their operands from the ports, so these buffers fall on cells that the front end's register paths share, and `rst_n` carries them ahead of its reset tree. A core at 55 % with denser placement gave -374 ps, and the router's repair priced for speed ran out of the machine's 24 GB. The remedies are in the RTL and are not built: products of cycle 0 with their own multipliers and register, a registered reset for the arrays and the output unit, and copies of `front_phase_q` (Synthesis, section Open timing misses). The equivalence search finds no relation between the registers of the two netlists of a million cells within its budget and leaves out its proof by the synthesis stages as too large. A longer budget and proofs of the engine's modules one by one were not tried |
| BER ratio 1.29 at 64-QAM and 22 dB against 1.25 on the ten-times sample of the detection order study with the bit-exact lane model, 1,300 against 1,007 errors (`make order-study`) | The floating-point real SQRD order gives 1.32 at this point and the QR engine's bit-exact model with the floating-point search 1.31, so the loss comes from the order and the K=10 search and not from the lane's arithmetic. The acceptance test's own vectors give 1.00 there |
| The top-level tests run on the netlist only as replays of their recordings on the RTL, which never stall the LLR stream (`make gatesim`) | Through VPI the simulator takes about ten times the memory of a plain testbench, more than the 24 GB of the machine for this netlist |
| The channel store and the statistics unit are repaired with a hold margin of 10 ps and keep 4.6 ps and 7.7 ps of hold slack at BC (`make pnr`) | Detailed routing takes up to about 6 ps of hold slack after the last repair, and without the margin the channel store misses hold at BC by 5.7 ps. The statistics unit takes the margin for the short register paths of its accumulator and has not been laid out without it. Of the other units laid out at 522c42b, which are repaired without a margin, the dispatcher keeps the least, 0.3 ps at BC, on a bit of the received vector that passes through it |
| The reset tree from the synchronizer to the units, and the wires between units, are built and timed in no layout, because `slv_top` is laid out only unit by unit (`make pnr`). The same holds for the path from the QR engine's outputs through `slv_lane_ctx` into the K-best search, because the lane is laid out as its five units | Each unit times its own `rst_n` as an input that arrives 32 to 814 ps after the clock edge, and its other ports against the same minimum and maximum delays, so these delays are the budget that a top-level layout would have to meet (Synthesis, section Constraints). The QR engine, `slv_lane_ctx` and the K-best search each time their part of that path only against their own port budgets (Synthesis, section Paths between units) |
| Bits 0 to 3 of the soft-output LLR register never reach a port byte, so a fault on them cannot be caught at the LLR port (`make gatesim`, planted faults in `tools/README.rst`) | The port byte is clamp((x + 16) >>> 5) of the 13-bit LLR x, which drops them. No LLR of the three replays depends on them, faults on bits 0 and 3 passed every replay and a fault on bit 4 failed all three. The registers of these bits cost area for nothing |
| `irc_accuracy_64qam` and `irc_accuracy_256qam` miss the BER ratio at one point each and are reported as expected failures. With interference 30 dB above the noise at the highest SNR, the raw BER is 1.318 times the whitened K=64 search's at 64-QAM and 27 dB (58 against 44 errors) and 1.275 times at 256-QAM and 33 dB (51 against 40 errors), against at most 1.25. Every other check of the two tests passes, and a failure of any other check fails them (`make test`, `test_accept_irc.py`) | On ten times the test's sample the design gives 1.11 and 1.13 (`make irc-accuracy-study`), and two of the ten draws of the test's size exceed 1.25 at each point, so the misses are the spread of a sample of about 40 reference errors. Fixed-point against floating-point whitening is 1.02 and 1.00 there, and the floating-point K=10 search 1.00 and 1.04 (Covariance unit chapter, section Accuracy study). No word length was changed |
| A priori input for iterative detection and decoding (replays, the prior stream, the prior-aware search and extrinsic LLRs) is not built | Only its bit-exact model and fixed-point study (`make prior-study`), its floating-point references and the plan of its interfaces exist. The plan lists two open findings: the thresholds of the root and of level 7 for a tile's first vector cannot be formed in time from the final R diagonal, and the threshold storage and arithmetic are in no area budget (A priori input plan chapter, section Findings). With the study's 3-bit reciprocal of the diagonal, children leave slightly out of order in 2.1% of vectors, so the K-best checker's rule that pops never decrease will not hold for replay tiles |
| After a covariance packet whose rest, TLAST included, was dropped as late, the covariance unit still counts itself inside that packet, so beats outside any packet would be taken as its beats and could form a whole PRB (found by reading, not simulated) | Only a stream that breaks the channel stream's packet rule sends beats outside a packet |
| The covariance unit chapter gives the reciprocal square root's result in [0.5, 1]; no assertion bounds it from below, and the range may be slightly wrong just below an input of 4 | Found by reading, not checked |
| Covariance beats in swapped order, and rows of a tile out of order, are not detected in a packet with interference rejection | No field numbers the beats of a pair or the rows of a tile, as in plain packets |
| The whitening arithmetic is built twice, in the covariance unit for the channel beats and in the ingest for the REs | The two units run in different places and cycles; sharing them was not attempted, at the cost of 32 multipliers |
