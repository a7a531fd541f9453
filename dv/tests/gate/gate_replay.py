"""Recording of a top-level test and of the model's expectations, for slv_gate_replay_tb.sv."""

import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import spec_constants as spec
from tb.apb import COUNTERS, IRC_COUNTERS

# order of the fields in inputs.txt, read in the same order by the replay testbench
INPUT_PORTS = (
    "rst_n",
    "s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata", "s_apb_pstrb", "s_apb_pprot",
    "s_re_tvalid", "s_re_tdata", "s_re_tlast", "s_re_tuser",
    "s_ch_tvalid", "s_ch_tdata", "s_ch_tlast", "s_ch_tuser",
    "m_llr_tready", "slot_strobe", "symbol_strobe", "time_count",
)


def replay_dir():
    """The folder named by SLV_GATE_REPLAY_DIR, or None when the test is not recorded."""
    name = os.environ.get("SLV_GATE_REPLAY_DIR")
    return Path(name) if name else None


def hex_field(value):
    """Hex digits of a port value, a digit with any X or Z bit written as x."""
    bits = str(value).lower()
    bits = bits.rjust((len(bits) + 3) // 4 * 4, "0")
    digits = []
    for start in range(0, len(bits), 4):
        nibble = bits[start:start + 4]
        digits.append("x" if any(bit not in "01" for bit in nibble) else f"{int(nibble, 2):x}")
    return "".join(digits)


def internal_llrs(model, tile):
    """The model's 13-bit LLRs of a tile in codeword order, each with its place in the lane vector."""
    nrec = model.tile_nrec(tile)
    h = np.array([[complex(i, q) for i, q in row] for row in tile.h])
    y = np.array([[complex(i, q) for i, q in vector] for vector in tile.y])
    vectors = model.lane_tile(h, y, tile.entry.layers, tile.entry.mod, tile.entry.scale, nrec, False)
    bits = spec.BITS_PER_SYMBOL[tile.entry.mod]
    places = [layer * spec.SLV_BITS_MAX + bit for layer in range(tile.entry.layers) for bit in range(bits)]
    return [(place, vectors[vector][place]) for vector in tile.valid_vectors() for place in places]


def with_bit(value, bit, level):
    """A 13-bit LLR with one bit forced to level."""
    word = value & ((1 << spec.SLV_LLR_INT_W) - 1)
    word = word | (1 << bit) if level else word & ~(1 << bit)
    return word - (1 << spec.SLV_LLR_INT_W) if word >> (spec.SLV_LLR_INT_W - 1) else word


def llr_bit_reach(model):
    """Count, for every bit of the internal LLR, the predicted LLRs whose port byte changes with that bit.

    A fault on bit k of the soft-output register is seen only through such an
    LLR. Place 0 of the lane vector (layer 0, bit 0) is the LLR that bits 0 to
    12 of the register hold. Returns one row per bit: LLRs whose byte depends
    on the bit, the same at place 0, and the LLRs at place 0 whose byte
    changes with the bit held high or held low.
    """
    values = []
    for tile in model.tiles:
        if tile.erase:
            continue
        pairs = internal_llrs(model, tile)
        if [spec.llr_to_8bit(value) for _, value in pairs] != model.tile_llrs(tile):
            raise AssertionError(f"internal LLRs of tile {tile.tile} do not give the model's port bytes")
        values += pairs
    at_place0 = [value for place, value in values if place == 0]

    def depends(value, bit):
        return spec.llr_to_8bit(with_bit(value, bit, 0)) != spec.llr_to_8bit(with_bit(value, bit, 1))

    def changed(value, bit, level):
        return spec.llr_to_8bit(with_bit(value, bit, level)) != spec.llr_to_8bit(value)

    rows = []
    for bit in range(spec.SLV_LLR_INT_W):
        rows.append((bit,
                     sum(depends(value, bit) for _, value in values),
                     sum(depends(value, bit) for value in at_place0),
                     sum(changed(value, bit, 1) for value in at_place0),
                     sum(changed(value, bit, 0) for value in at_place0)))
    cocotb.log.info("measured: %d LLRs predicted, %d at place 0; port bytes that depend on bits 0 to 12: %s",
                    len(values), len(at_place0), [row[1] for row in rows])
    cocotb.log.info("measured: at place 0, bytes changed by bits 0 to 12 held high %s, held low %s",
                    [row[3] for row in rows], [row[4] for row in rows])
    return {"llrs": len(values), "place0": len(at_place0), "rows": rows}


class Recorder:
    """Writes the inputs at time 0, after the power-on reset and at every falling edge of clk.

    Every driver of the environment writes its ports after a rising edge or
    at a falling edge, and the power-on reset at 1 ps, so these samples give
    the value of every input at each rising edge.
    """

    def __init__(self, dut, folder):
        self.dut = dut
        self.folder = folder
        self.lines = []
        self.last_ps = 0

    def start(self):
        cocotb.start_soon(self._run())

    def _sample(self):
        fields = [hex_field(getattr(self.dut, name).value) for name in INPUT_PORTS]
        self.last_ps = int(get_sim_time("ps"))
        self.lines.append(f"{self.last_ps} {' '.join(fields)}")

    async def _run(self):
        await ReadOnly()
        self._sample()
        await Timer(1, "ps")
        await ReadOnly()
        self._sample()
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self._sample()

    def write(self, env, board, counters, reach):
        """Write the inputs and the model's expectations of the finished, passed test."""
        self.folder.mkdir(parents=True, exist_ok=True)
        (self.folder / "inputs.txt").write_text(f"{len(self.lines)}\n" + "\n".join(self.lines) + "\n")

        beats = []
        for beat in board.expected:
            llrs = beat.llrs or []
            data = sum((value & 0xFF) << (8 * index) for index, value in enumerate(llrs))
            mask = (1 << (8 * len(llrs))) - 1
            cycle = -1 if beat.cycle is None else beat.cycle
            beats.append(f"{cycle} {beat.keep:x} {int(beat.last)} {beat.user:x} {data:x} {mask:x}")
        (self.folder / "beats.txt").write_text(f"{len(beats)}\n" + "\n".join(beats) + "\n")

        # the transfers the model was run on, which the netlist must take in the same cycles
        takes = [f"0 {beat.cycle}" for beat in env.re.accepted]
        takes += [f"1 {beat.cycle}" for beat in env.ch.accepted]
        takes += [f"2 {result.cycle}" for result in env.apb.log]
        (self.folder / "takes.txt").write_text(f"{len(takes)}\n" + "\n".join(takes) + "\n")

        # the last read of each counter, against the model's count
        model_counts = dict(board.model.counters, **board.model.irc_counters)
        reads = []
        for name, index in dict(COUNTERS, **IRC_COUNTERS).items():
            if name not in counters:
                continue
            address = spec.SLV_REG_CNT_BASE + 4 * index
            result = [entry for entry in env.apb.log if not entry.write and entry.addr == address][-1]
            if counters[name] != result.data:
                raise AssertionError(f"counter {name} read {result.data}, recorded {counters[name]}")
            reads.append(f"{result.cycle} {model_counts[name]:x}")
        reads.sort(key=lambda line: int(line.split()[0]))
        (self.folder / "reads.txt").write_text(f"{len(reads)}\n" + "\n".join(reads) + "\n")

        # the last edge whose inputs were all recorded is the first one after the last sample
        clock = env.clock
        last_cycle = int((self.last_ps - clock.start_ps) // clock.period_ps) + 1
        (self.folder / "cycles.txt").write_text(f"{clock.ready_cycle} {last_cycle}\n")

        # not read by the replay: which bits of the internal LLR can reach a port byte in this test
        rows = [f"{bit} {total} {place0} {high} {low}" for bit, total, place0, high, low in reach["rows"]]
        (self.folder / "llr_bits.txt").write_text(
            f"# bit, LLRs whose byte depends on it (of {reach['llrs']}), the same at place 0 (of "
            f"{reach['place0']}), bytes at place 0 changed with the bit held high, held low\n" + "\n".join(rows) + "\n")
        cocotb.log.info("recorded %d input samples, %d beats, %d transfers and %d counter reads in %s",
                        len(self.lines), len(beats), len(takes), len(reads), self.folder)
