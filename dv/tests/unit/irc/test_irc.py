import random
import re
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import slv_runner
from irc_frame_model import (PRB_BEATS, ROWS, TILES_PER_PRB, InBeat, IrcFrameModel, OutBeat, pack_entry, pack_row,
                             unpack_entry, user_fields)
from model import irc_model
from model import spec_constants as spec
from model.top_model import IRC_INC
from tb.chan_source import ChannelBeat, pack_covariance_beats

SEED_IRC_BUILD = 3500
SEED_IRC_RANDOM = 3501
SEED_IRC_DEGENERATE = 3502
SEED_IRC_LOADING = 3503
SEED_IRC_PLAIN = 3504
SEED_IRC_MISPLACED = 3505
SEED_IRC_BACKPRESSURE = 3506
SEED_IRC_RESET = 3507
SEED_IRC_BUDGET = 3508
SEED_IRC_TIMING = 3509
SEED_IRC_PLAIN_AFTER = 3510
SEED_IRC_LOADING_CHANGE = 3511
SEED_IRC_SOP_IN_RUN = 3512
SEED_IRC_RUNS = 3513
SEED_IRC_PAIR_NAMES = 3514
SEED_IRC_SWAPPED = 3515
SEED_IRC_AMONG_TILES = 3516
SEED_IRC_FIRST_TILE = 3517
SEED_IRC_PAST_272 = 3518
SEED_IRC_SECOND_BEAT = 3519
SEED_IRC_TILE_INDEX = 3520
SEED_IRC_RANK_ONE = 3521
SEED_IRC_TLAST_FIRST_TILE = 3522
SEED_IRC_DROP_BUDGET = 3523
SEED_IRC_NVAR_OF_START = 3524
SEED_IRC_RANDOM_DAMAGE = 3525
SEED_IRC_ABANDON = 3526

CLOCK_PS = 2714
PRB_CYCLES = IRC_INC["SLV_IRC_PRB_CYCLES"]
IDLE_LIMIT = 4000
CHANNEL_GAIN = 4.0
SLOT = 7
TILE_MASK = (1 << spec.SLV_TILE_W) - 1

# whitening error bounds of the chapter, by the upper end of the interference band in dB
WHITENING_BOUND = {10: 2.0 ** -9, 20: 2.0 ** -7, 30: 2.0 ** -5}

# rank-1 interferers (generator seed, sample power on each antenna) whose floored pivots take the
# window of a scale_V past the accumulator width
RANK_ONE_INTERFERERS = ((105, 2.0 ** 15), (148, 40000.0), (163, 50000.0))


def user_word(alloc, first_tile, nvar, sop=False, cov=False, cexp=0):
    return ChannelBeat(0, alloc, first_tile, nvar, SLOT, sop=sop, cov=cov, cexp=cexp).user_word()


def random_rows(rng, full_scale=False):
    if full_scale:
        return [[(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)) for _ in range(4)] for _ in range(ROWS)]
    scale = CHANNEL_GAIN * (1 << spec.SLV_SAMPLE_FRAC) / np.sqrt(2)
    return [[(int(round(rng.gauss(0, scale))), int(round(rng.gauss(0, scale)))) for _ in range(4)]
            for _ in range(ROWS)]


def interference_covariance(rng, nvar_value, inr_db, interferers):
    np_rng = np.random.default_rng(rng.randrange(1 << 30))
    g = (np_rng.standard_normal((4, interferers)) + 1j * np_rng.standard_normal((4, interferers))) / np.sqrt(2)
    power = nvar_value * 10 ** (inr_db / 10) / interferers
    return power * g @ g.conj().T + nvar_value * np.eye(4)


def random_nvar(rng):
    return max(rng.randrange(1, 1 << 16) >> rng.randrange(0, 14), 1)


class PrbSpec:
    """One PRB of an IRC packet: covariance codes, exponent and the beats of its three tiles."""

    def __init__(self, cov, cexp, tiles, note=""):
        self.cov = cov
        self.cexp = cexp
        self.tiles = tiles
        self.note = note


class Packet:
    """Beats of one channel packet in the order they are added: sop on the first, TLAST on the last unless open."""

    def __init__(self, alloc, first_tile, nvar):
        self.alloc = alloc
        self.first_tile = first_tile
        self.nvar = nvar
        self.beats = []

    def cov(self, prb, index, named, cexp=None):
        word = pack_covariance_beats(prb.cov)[index]
        user = user_word(self.alloc, named & TILE_MASK, self.nvar, cov=True, cexp=prb.cexp if cexp is None else cexp)
        self.beats.append(InBeat(word, user, note=f"cov {index} naming tile {named}"))
        return self

    def pair(self, prb, named):
        return self.cov(prb, 0, named).cov(prb, 1, named)

    def tiles(self, prb, named, start=0, stop=PRB_BEATS):
        """Tile beats start to stop - 1 of the PRB whose first tile is named, each with its own tile index."""
        rows = [row for tile in prb.tiles for row in tile]
        for n in range(start, stop):
            tile = (named + n // ROWS) & TILE_MASK
            self.beats.append(InBeat(pack_row(rows[n % PRB_BEATS]), user_word(self.alloc, tile, self.nvar),
                                     note=f"tile beat {n} of tile {named + n // ROWS}"))
        return self

    def whole(self, prb, named):
        return self.pair(prb, named).tiles(prb, named)

    def done(self, open_end=False):
        beats = self.beats
        beats[0].user |= 1 << spec.SLV_CU_SOP_LSB
        if not open_end:
            beats[-1].last = True
        return beats


def irc_packet(alloc, first_tile, nvar, prbs, cov_runs=None, tile_counts=None):
    """An IRC packet whose PRB k starts at tile first_tile + 3k. cov_runs[k] lists the covariance beats sent
    for PRB k (default [0, 1]), tile_counts[k] the tile beats sent (default 12)."""
    packet = Packet(alloc, first_tile, nvar)
    for k, prb in enumerate(prbs):
        named = first_tile + TILES_PER_PRB * k
        run = [0, 1] if cov_runs is None or cov_runs[k] is None else cov_runs[k]
        for index in run:
            packet.cov(prb, index, named)
        count = PRB_BEATS if tile_counts is None or tile_counts[k] is None else tile_counts[k]
        packet.tiles(prb, named, 0, count)
    return packet.done()


def plain_packet(rng, alloc, first_tile, tiles, nvar):
    beats = []
    for t in range(tiles):
        for row in random_rows(rng):
            beats.append(InBeat(pack_row(row), user_word(alloc, first_tile, nvar), note=f"plain tile {t}"))
    beats[0].user |= 1 << spec.SLV_CU_SOP_LSB
    beats[-1].last = True
    return beats


def random_prb(rng, nvar, inr_db=None, interferers=None, full_scale=False):
    if inr_db is None:
        inr_db = rng.uniform(0, 30)
    if interferers is None:
        interferers = rng.randrange(1, 4)
    matrix = interference_covariance(rng, nvar / (1 << spec.SLV_NVAR_FRAC), inr_db, interferers)
    cov, cexp = irc_model.covariance_codes(matrix)
    tiles = [random_rows(rng, full_scale) for _ in range(TILES_PER_PRB)]
    return PrbSpec(cov, cexp, tiles, f"{inr_db:.1f} dB, {interferers} interferers")


class IrcBench:
    """Drives slv_irc one cycle at a time and records every handshake, store port and event."""

    def __init__(self, dut, seed, in_gap=0.0, out_stall=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.in_gap = in_gap
        self.out_stall = out_stall
        self.queue = []
        self.out = []
        self.writes = []
        self.clears = []
        self.floor_pulses = 0
        self.misplaced_pulses = 0
        self.cycle = 0
        self.load_en = 0
        self.load_shift = 0
        self.in_cycles = []
        self.out_cycles = []
        self.accepted = []
        self.stalls = []
        self.plain_errors = []
        self.write_cycles = []
        self.clear_cycles = []
        self.loadings = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.rst_n.value = 0
        self._drive_idle()
        dut.irc_out_ready.value = 0
        dut.irc_load_en.value = 0
        dut.irc_load_shift.value = 0
        dut.irc_abandon.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def _drive_idle(self):
        dut = self.dut
        dut.irc_in_valid.value = 0
        dut.irc_in_data.value = 0
        dut.irc_in_user.value = 0
        dut.irc_in_last.value = 0

    def set_loading(self, enable, shift):
        self.load_en = enable
        self.load_shift = shift
        self.dut.irc_load_en.value = enable
        self.dut.irc_load_shift.value = shift

    async def run(self, beats, plain_flags=None, limit=None, reset_after=None, reset_cycles=4, loading_change=0.0,
                  abandon_after=None):
        """Send beats; plain_flags[n] marks a beat of a plain packet whose pass-through is checked.

        reset_after resets the unit once that many beats have been taken, abandon_after pulses irc_abandon
        then in a cycle without input or output handshake, as a commit does. Returns when every beat is
        taken and the unit has been idle for a while."""
        dut = self.dut
        pending = list(beats)
        flags = list(plain_flags) if plain_flags is not None else [False] * len(beats)
        taken = 0
        idle = 0
        limit = limit or (IDLE_LIMIT + 200 * len(beats))
        holding = False
        for _ in range(limit):
            # an offered beat stays on the port until it is taken
            offer = bool(pending) and (holding or self.rng.random() >= self.in_gap)
            if offer:
                beat = pending[0]
                dut.irc_in_valid.value = 1
                dut.irc_in_data.value = beat.data
                dut.irc_in_user.value = beat.user
                dut.irc_in_last.value = int(beat.last)
            else:
                self._drive_idle()
            if loading_change and self.rng.random() < loading_change:
                self.set_loading(self.rng.randrange(2), self.rng.randrange(1 << spec.SLV_IRC_LOAD_SHIFT_W))
            ready_out = int(self.rng.random() >= self.out_stall)
            dut.irc_out_ready.value = ready_out
            await ReadOnly()
            in_ready = int(dut.irc_in_ready.value)
            out_valid = int(dut.irc_out_valid.value)
            in_hs = offer and in_ready
            out_hs = out_valid and ready_out
            if offer and not in_ready:
                self.stalls.append((self.cycle, taken))
            # a plain packet's first beat may wait for the last PRB of an IRC packet to leave
            first_beat = bool((beat.user >> spec.SLV_CU_SOP_LSB) & 1) if offer else False
            if offer and flags[0] and (in_ready or not first_beat):
                self._check_plain(beat, in_ready, out_valid, ready_out)
            if out_hs:
                self.out.append(OutBeat(int(dut.irc_out_data.value), int(dut.irc_out_user.value),
                                        bool(int(dut.irc_out_last.value)), bool(int(dut.irc_out_keep.value))))
                self.out_cycles.append(self.cycle)
            if int(dut.ws_wr_en.value):
                self.writes.append((int(dut.ws_wr_prb.value), int(dut.ws_wr_entry.value)))
                self.write_cycles.append(self.cycle)
            if int(dut.ws_clr_en.value):
                self.clears.append(int(dut.ws_clr_prb.value))
                self.clear_cycles.append(self.cycle)
            self.floor_pulses += int(dut.irc_ev_floor.value)
            self.misplaced_pulses += int(dut.irc_ev_misplaced.value)
            await RisingEdge(dut.clk)
            self.cycle += 1
            holding = offer and not in_hs
            if in_hs:
                self.loadings.append((self.load_shift, self.load_en))
                self.accepted.append(pending.pop(0))
                self.in_cycles.append(self.cycle - 1)
                flags.pop(0)
                taken += 1
                if reset_after is not None and taken == reset_after:
                    await self.reset(reset_cycles)
                    reset_after = None
                    holding = False
                if abandon_after is not None and taken == abandon_after:
                    await self.abandon()
                    abandon_after = None
                    holding = False
            idle = idle + 1 if not pending and not out_valid else 0
            if not pending and idle > 2 * PRB_CYCLES:
                self._drive_idle()
                return taken
        self._drive_idle()
        raise AssertionError(f"{len(pending)} beats not taken in {limit} cycles")

    def _check_plain(self, beat, in_ready, out_valid, ready_out):
        dut = self.dut
        problems = []
        if not out_valid:
            problems.append("irc_out_valid low with irc_in_valid high")
        if in_ready != ready_out:
            problems.append(f"irc_in_ready {in_ready} with irc_out_ready {ready_out}")
        if out_valid and (int(dut.irc_out_data.value) != beat.data or int(dut.irc_out_user.value) != beat.user
                          or bool(int(dut.irc_out_last.value)) != beat.last or not int(dut.irc_out_keep.value)):
            problems.append("output beat differs from the input beat")
        if problems:
            self.plain_errors.append((self.cycle, beat.note, problems))

    async def reset(self, cycles):
        dut = self.dut
        self._drive_idle()
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.cycle += 1
        self.reset_cycle = self.cycle

    async def abandon(self):
        dut = self.dut
        self._drive_idle()
        dut.irc_out_ready.value = 0
        dut.irc_abandon.value = 1
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.irc_abandon.value = 0

    async def idle(self, cycles):
        self._drive_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1


def model_of(beats_with_loading):
    model = IrcFrameModel()
    for beat, load_shift, load_enable in beats_with_loading:
        model.beat(beat, load_shift, load_enable)
    return model.expected


def describe_out(beat):
    if beat is None:
        return "none"
    return (f"data {beat.data:#034x} user {beat.user:#x} last {int(beat.last)} keep {int(beat.keep)}")


def compare(bench, expected, name, failures, timing=False):
    """Collect every difference between the unit and the model as short cases."""
    got, want = bench.out, expected.out
    for index in range(max(len(got), len(want))):
        g = got[index] if index < len(got) else None
        w = want[index] if index < len(want) else None
        if g is None or w is None or not g.matches(w):
            failures.append(f"{name}: output beat {index} of {len(want)}: expected {describe_out(w)}, "
                            f"got {describe_out(g)}")
            break
    if bench.writes != expected.writes:
        for index in range(max(len(bench.writes), len(expected.writes))):
            g = bench.writes[index] if index < len(bench.writes) else None
            w = expected.writes[index] if index < len(expected.writes) else None
            if g != w:
                failures.append(f"{name}: store write {index} of {len(expected.writes)}: expected "
                                f"{describe_write(w)}, got {describe_write(g)}")
                break
    if bench.clears != expected.clears:
        failures.append(f"{name}: valid-bit clears expected PRBs {expected.clears}, got {bench.clears}")
    # a write comes with the handshake of the PRB's twelfth output beat, a clear with that of row 0
    if timing and bench.writes == expected.writes and len(bench.out) == len(expected.out):
        for index, beat in enumerate(expected.write_beats):
            if bench.write_cycles[index] != bench.out_cycles[beat]:
                failures.append(f"{name}: store write {index} in cycle {bench.write_cycles[index]}, expected with "
                                f"output beat {beat} in cycle {bench.out_cycles[beat]}")
                break
    if timing and bench.clears == expected.clears and len(bench.out) == len(expected.out):
        for index, beat in enumerate(expected.clear_beats):
            if bench.clear_cycles[index] != bench.out_cycles[beat]:
                failures.append(f"{name}: clear {index} in cycle {bench.clear_cycles[index]}, expected with "
                                f"output beat {beat} in cycle {bench.out_cycles[beat]}")
                break
    if bench.floor_pulses != expected.floored:
        failures.append(f"{name}: irc_ev_floor pulses expected {expected.floored}, got {bench.floor_pulses}")
    if bench.misplaced_pulses != expected.misplaced:
        failures.append(f"{name}: irc_ev_misplaced pulses expected {expected.misplaced}, "
                        f"got {bench.misplaced_pulses}")
    for cycle, note, problems in bench.plain_errors[:3]:
        failures.append(f"{name}: plain beat ({note}) in cycle {cycle}: {'; '.join(problems)}")


def describe_write(write):
    if write is None:
        return "none"
    prb, entry = write
    wm, e, alloc = unpack_entry(entry)
    return f"PRB {prb} alloc {alloc} e {e} W {wm}"


def report(failures, cases):
    """Append the failures as short cases to irc_cases.md in the build folder and fail with them."""
    if not failures:
        return
    cases_file = slv_runner.build_root().parent / "irc_cases.md"
    cases_file.parent.mkdir(parents=True, exist_ok=True)
    with cases_file.open("a") as handle:
        for line in failures[:8]:
            handle.write(f"- {line}\n")
        for case in cases[:2]:
            handle.write(f"  inputs: {case}\n")
    raise AssertionError("\n".join(failures[:8]))


def whitening_checks(expected, bench, failures, name, bound_of):
    """The unit's W against numpy: W R W^H within the chapter's bound of 2^(2e) I."""
    worst = 0.0
    for (prb, entry), (_, user, words, nvar, whitening) in zip(bench.writes, expected.whitened):
        wm, e, _ = unpack_entry(entry)
        cexp = user_fields(user)["cexp"]
        cov = []
        for word in words:
            for position in range(IRC_INC["SLV_COV_BEAT_VALUES"]):
                cov.append(irc_model.signed(word >> (spec.SLV_COV_W * position), spec.SLV_COV_W))
        loaded = irc_model.covariance_value(cov, cexp)
        if bench.load_en:
            loaded = loaded + nvar / (1 << spec.SLV_NVAR_FRAC) * 2.0 ** -bench.load_shift * np.eye(4)
        w = irc_model.whitening_value(wm)
        error = np.abs(w @ loaded @ w.conj().T / 2.0 ** (2 * e) - np.eye(4)).max()
        bound = bound_of(prb)
        worst = max(worst, error / bound)
        if bound and error > bound:
            failures.append(f"{name}: PRB {prb} W R W^H off 2^(2e) I by {error:.5f}, bound {bound:.5f}")
    return worst


async def send_and_check(bench, beats, name, plain_flags=None, bound_of=None, cases=None):
    await bench.run(beats, plain_flags)
    expected = model_of([(beat, bench.load_shift, bench.load_en) for beat in beats])
    failures = []
    compare(bench, expected, name, failures)
    worst = 0.0
    if bound_of is not None:
        worst = whitening_checks(expected, bench, failures, name, bound_of)
    report(failures, cases or [])
    return expected, worst


@cocotb.test()
async def whitening_random(dut):
    """Random covariances 0 to 30 dB over noise, W bit-exact against the model and W R W^H within the bound."""
    bench = IrcBench(dut, SEED_IRC_RANDOM, in_gap=0.2, out_stall=0.2)
    await bench.start()
    rng = bench.rng
    beats = []
    bands = {}
    first_prb = 0
    for packet in range(8):
        nvar = random_nvar(rng)
        prbs = []
        for _ in range(24):
            low = rng.choice((0, 10, 20))
            prbs.append(random_prb(rng, nvar, inr_db=rng.uniform(low, low + 10)))
            bands[first_prb + len(prbs) - 1] = low + 10
        beats += irc_packet(packet, TILES_PER_PRB * first_prb, nvar, prbs)
        first_prb += len(prbs)
    bench.set_loading(0, 0)
    expected, worst = await send_and_check(bench, beats, "whitening_random",
                                           bound_of=lambda prb: WHITENING_BOUND[bands[prb]])
    assert len(bench.writes) == 192
    assert expected.floored == 0
    dut._log.info(f"192 PRBs, worst whitening error {worst:.3f} of the bound")


@cocotb.test()
async def degenerate_covariances(dut):
    """Zero, rank-deficient and indefinite covariances: floored pivots counted, W bit-exact."""
    bench = IrcBench(dut, SEED_IRC_DEGENERATE)
    await bench.start()
    rng = bench.rng
    nvar = 1 << spec.SLV_NVAR_FRAC
    prbs = [PrbSpec([0] * 16, 0, [random_rows(rng) for _ in range(3)], "zero")]
    for rank in (1, 2, 3):
        np_rng = np.random.default_rng(rank)
        g = np_rng.standard_normal((4, rank)) + 1j * np_rng.standard_normal((4, rank))
        cov, cexp = irc_model.covariance_codes(100.0 * g @ g.conj().T)
        prbs.append(PrbSpec(cov, cexp, [random_rows(rng) for _ in range(3)], f"rank {rank}"))
    prbs.append(PrbSpec([-8192, 16384, 16384, 16384] + [0] * 12, 0, [random_rows(rng) for _ in range(3)],
                        "negative diagonal"))
    indefinite = np.array([[1, 0.9, 0, 0], [0.9, 0.5, 0, 0], [0, 0, 1, 0], [0, 0, 0, 1]], dtype=complex)
    cov, cexp = irc_model.covariance_codes(indefinite)
    prbs.append(PrbSpec(cov, cexp, [random_rows(rng) for _ in range(3)], "indefinite"))
    beats = irc_packet(2, 0, nvar, prbs)
    beats += irc_packet(3, 30, 0, [PrbSpec([0] * 16, -20, [random_rows(rng) for _ in range(3)], "zero, nvar 0")])
    bench.set_loading(0, 0)
    expected, _ = await send_and_check(bench, beats, "degenerate_covariances",
                                       cases=[f"{p.note}: cov {p.cov} cexp {p.cexp}" for p in prbs])
    assert expected.floored >= 8


@cocotb.test()
async def rank_one_full_power(dut):
    """Rank-1 covariances near full sample power with noise variance code 1, W bit-exact."""
    bench = IrcBench(dut, SEED_IRC_RANK_ONE)
    await bench.start()
    rng = bench.rng
    prbs = []
    for seed, power in RANK_ONE_INTERFERERS:
        np_rng = np.random.default_rng(seed)
        g = np_rng.standard_normal((4, 1)) + 1j * np_rng.standard_normal((4, 1))
        g /= np.sqrt(np.mean(np.abs(g) ** 2))
        cov, cexp = irc_model.covariance_codes(power * g @ g.conj().T)
        prbs.append(PrbSpec(cov, cexp, [random_rows(rng) for _ in range(3)], f"rank 1, seed {seed}, power {power}"))
    beats = irc_packet(4, 90, 1, prbs)
    bench.set_loading(0, 0)
    expected, _ = await send_and_check(bench, beats, "rank_one_full_power",
                                       cases=[f"{p.note}: cov {p.cov} cexp {p.cexp}" for p in prbs])
    assert len(expected.writes) == len(prbs)


@cocotb.test()
async def loading_on_and_off(dut):
    """One set of covariances with loading off and with shifts 0, 4 and 15."""
    bench = IrcBench(dut, SEED_IRC_LOADING, in_gap=0.1, out_stall=0.1)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)
    prbs = [random_prb(rng, nvar) for _ in range(4)] + [PrbSpec([0] * 16, 0, [random_rows(rng) for _ in range(3)],
                                                                "zero")]
    cases = []
    for enable, shift in ((0, 0), (1, 0), (1, 4), (1, 15)):
        bench.out, bench.writes, bench.clears = [], [], []
        bench.out_cycles, bench.write_cycles, bench.clear_cycles = [], [], []
        bench.floor_pulses = bench.misplaced_pulses = 0
        bench.set_loading(enable, shift)
        beats = irc_packet(1, 60, nvar, prbs)
        cases.append(f"loading {enable} shift {shift}, nvar {nvar}")
        # the zero covariance of PRB 24 is floored for some settings, so only PRBs 20 to 23 get the bound
        await send_and_check(bench, beats, f"loading_on_and_off (en {enable}, m {shift})",
                             bound_of=lambda prb: WHITENING_BOUND[30] if prb < 24 else 0.0, cases=cases)


@cocotb.test()
async def plain_packets_pass(dut):
    """Plain packets between IRC packets pass in the same cycle, unchanged, and clear their PRBs' valid bits."""
    bench = IrcBench(dut, SEED_IRC_PLAIN, in_gap=0.3, out_stall=0.3)
    await bench.start()
    rng = bench.rng
    beats, flags = [], []
    for packet in range(6):
        nvar = random_nvar(rng)
        if packet % 2:
            first = rng.randrange(0, 800)
            part = plain_packet(rng, packet, first, rng.randrange(1, 10), nvar)
            beats += part
            flags += [True] * len(part)
        else:
            part = irc_packet(packet, 3 * rng.randrange(0, 260), nvar, [random_prb(rng, nvar) for _ in range(2)])
            beats += part
            flags += [False] * len(part)
    # a plain packet that runs past tile 818
    part = plain_packet(rng, 9, 816, 5, 100)
    beats += part
    flags += [True] * len(part)
    bench.set_loading(1, 3)
    await send_and_check(bench, beats, "plain_packets_pass", plain_flags=flags)
    assert bench.clears, "no valid-bit clear seen"


@cocotb.test()
async def misplaced_covariance(dut):
    """Missing, single, triple and mid-PRB covariance beats, stray tile beats, early TLAST, bad first tile."""
    bench = IrcBench(dut, SEED_IRC_MISPLACED, in_gap=0.1, out_stall=0.1)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)

    def prbs(count):
        return [random_prb(rng, nvar) for _ in range(count)]
    beats = []
    # PRB 1 without its pair: its tile beats stand where the covariance is expected
    beats += irc_packet(0, 30, nvar, prbs(3), cov_runs=[None, [], None])
    # a run of one and a run of three
    beats += irc_packet(1, 60, nvar, prbs(3), cov_runs=[None, [0], [0, 1, 1]])
    # the next PRB's pair inside PRB 0's tiles (after 5 tile beats)
    beats += irc_packet(2, 90, nvar, prbs(2), tile_counts=[5, None])
    # thirteen tile beats for PRB 0, then PRB 1 intact
    beats += irc_packet(3, 120, nvar, prbs(3), tile_counts=[13, 11, None], cov_runs=[None, [], None])
    # TLAST on tile beat 7 of PRB 1
    part = irc_packet(4, 150, nvar, prbs(2))
    beats += part[:2 + PRB_BEATS + 2 + 7]
    beats[-1].last = True
    # TLAST on a covariance beat
    part = irc_packet(5, 180, nvar, prbs(2))
    beats += part[:2 + PRB_BEATS + 1]
    beats[-1].last = True
    # first tile not a multiple of 3
    beats += irc_packet(6, 211, nvar, prbs(2))
    # a good packet after all of it
    beats += irc_packet(7, 240, nvar, prbs(2))
    bench.set_loading(0, 0)
    expected, _ = await send_and_check(bench, beats, "misplaced_covariance")
    assert expected.misplaced == 9
    assert len(expected.writes) == 10


def framing_prbs(rng, nvar, count):
    return [random_prb(rng, nvar) for _ in range(count)]


class Framing:
    """A directed framing stimulus: beats, plain-packet flags and the facts worked out by hand from the chapter."""

    def __init__(self, writes, dropped, emitted, floored=None):
        self.beats = []
        self.flags = []
        self.writes = writes
        self.dropped = dropped
        self.emitted = emitted
        self.floored = floored

    def add(self, beats, plain=False):
        self.beats += beats
        self.flags += [plain] * len(beats)

    def check_model(self, expected):
        """The frame model against the hand-worked PRBs, so a model fault is not taken for a unit fault."""
        assert [prb for prb, _ in expected.writes] == self.writes
        assert expected.misplaced == self.dropped
        assert len(expected.out) - sum(self.flags) == self.emitted * PRB_BEATS
        if self.floored is not None:
            assert expected.floored == self.floored


def stimulus_sop_in_covariance_run(rng, nvar):
    a = framing_prbs(rng, nvar, 12)
    case = Framing(writes=[10, 20, 21, 30, 50, 60, 70, 80], dropped=3, emitted=11)
    # prb 11 has its beat 0 only when the next packet starts
    case.add(Packet(0, 30, nvar).whole(a[0], 30).cov(a[1], 0, 33).done(open_end=True))
    case.add(Packet(1, 60, nvar).whole(a[2], 60).whole(a[3], 63).done())
    # prb 31 has its pair and no tile beat when a plain packet starts
    case.add(Packet(2, 90, nvar).whole(a[4], 90).pair(a[5], 93).done(open_end=True))
    case.add(plain_packet(rng, 3, 120, 3, nvar), plain=True)
    # a discarded beat leaves nothing to emit at the next start of packet
    case.add(Packet(4, 150, nvar).whole(a[6], 150).cov(a[6], 0, 150).done(open_end=True))
    case.add(Packet(5, 180, nvar).whole(a[7], 180).done())
    # prb 71 has its pair and five tile beats
    case.add(Packet(6, 210, nvar).whole(a[8], 210).pair(a[9], 213).tiles(a[9], 213, 0, 5).done(open_end=True))
    case.add(Packet(7, 240, nvar).whole(a[10], 240).done())
    return case


def stimulus_covariance_runs(rng, nvar):
    a = framing_prbs(rng, nvar, 12)
    case = Framing(writes=[10, 12, 15, 19, 21], dropped=7, emitted=12)
    packet = Packet(0, 30, nvar).whole(a[0], 30)
    # run of one, beat 0 missing
    packet.cov(a[1], 1, 33).tiles(a[1], 33)
    packet.whole(a[2], 36)
    # prb 13 missing, prb 14 with a run of one
    packet.cov(a[4], 0, 42).tiles(a[4], 42)
    packet.whole(a[5], 45)
    # run of three naming prb 16
    packet.pair(a[6], 48).cov(a[6], 1, 48).tiles(a[6], 48)
    # run of three naming prbs 17, 17 and 18, prb 17 without tile beats
    packet.pair(a[7], 51).cov(a[8], 0, 54).tiles(a[8], 54)
    packet.whole(a[9], 57)
    # run of four naming prb 20
    packet.pair(a[10], 60).pair(a[10], 60).tiles(a[10], 60)
    packet.whole(a[11], 63)
    case.add(packet.done())
    return case


def stimulus_pair_names_two_prbs(rng, nvar):
    a = framing_prbs(rng, nvar, 6)
    case = Framing(writes=[10, 13, 15], dropped=3, emitted=6)
    packet = Packet(0, 30, nvar).whole(a[0], 30)
    # beat 1 names prb 12, so prb 11 is skipped and prb 12 takes prb 11's tile beats
    packet.cov(a[1], 0, 33).cov(a[1], 1, 36).tiles(a[1], 33)
    packet.whole(a[2], 36)
    packet.whole(a[3], 39)
    # beat 1 names prb 13, already emitted, and is discarded with prb 14's tile beats
    packet.cov(a[4], 0, 42).cov(a[4], 1, 39).tiles(a[4], 42)
    packet.whole(a[5], 45)
    case.add(packet.done())
    return case


def stimulus_swapped_pair(rng, nvar):
    a = framing_prbs(rng, nvar, 5)
    case = Framing(writes=[10, 11, 12, 20, 21], dropped=0, emitted=5)
    packet = Packet(0, 30, nvar).whole(a[0], 30)
    packet.cov(a[1], 1, 33).cov(a[1], 0, 33).tiles(a[1], 33)
    packet.whole(a[2], 36)
    case.add(packet.done())
    # the exponent is the one of the pair's first beat
    packet = Packet(1, 60, nvar).cov(a[3], 0, 60).cov(a[3], 1, 60, cexp=a[3].cexp - 2).tiles(a[3], 60)
    packet.cov(a[4], 0, 63, cexp=a[4].cexp + 1).cov(a[4], 1, 63).tiles(a[4], 63)
    case.add(packet.done())
    case.prbs = a
    return case


def stimulus_covariance_among_tiles(rng, nvar):
    case = Framing(writes=[], dropped=0, emitted=0)
    for count in range(1, PRB_BEATS):
        a = framing_prbs(rng, nvar, 3)
        prb = 10 * count
        # beat 1 of the pair again after count tile beats, the rest of the tile beats after it
        packet = Packet(count, 3 * prb, nvar).whole(a[0], 3 * prb)
        named = 3 * prb + 3
        packet.pair(a[1], named).tiles(a[1], named, 0, count).cov(a[1], 1, named).tiles(a[1], named, count)
        packet.whole(a[2], 3 * prb + 6)
        case.add(packet.done())
        case.writes += [prb, prb + 2]
        case.dropped += 1
        case.emitted += 3
    for count in (3, 8):
        a = framing_prbs(rng, nvar, 3)
        prb = 150 + 10 * count
        # the next prb's pair after count tile beats, the rest missing
        packet = Packet(count, 3 * prb, nvar).whole(a[0], 3 * prb)
        packet.pair(a[1], 3 * prb + 3).tiles(a[1], 3 * prb + 3, 0, count).whole(a[2], 3 * prb + 6)
        case.add(packet.done())
        case.writes += [prb, prb + 2]
        case.dropped += 1
        case.emitted += 3
    return case


def stimulus_first_tile_not_multiple_of_3(rng, nvar):
    a = framing_prbs(rng, nvar, 7)
    case = Framing(writes=[90, 91], dropped=4, emitted=6)
    # named by the packet's own tile steps
    case.add(Packet(0, 211, nvar).whole(a[0], 211).whole(a[1], 214).done())
    # named by 3 x prb after the first beat: tile 243 is below the expected 244, tile 246 inside 244 to 246
    case.add(Packet(1, 241, nvar).whole(a[2], 241).whole(a[3], 243).whole(a[4], 246).done())
    case.add(Packet(2, 270, nvar).whole(a[5], 270).whole(a[6], 273).done())
    return case


def stimulus_prb_past_272(rng, nvar):
    a = framing_prbs(rng, nvar, 10)
    case = Framing(writes=[269, 270, 270, 271, 272], dropped=31, emitted=3 + 29 + 3 + 4)
    # prbs 271 to 299 skipped, prb 300 whitened without a store write
    case.add(Packet(0, 807, nvar).whole(a[0], 807).whole(a[1], 810).whole(a[2], 900).done())
    # prb 341's tiles 1024 and 1025 do not fit the field and spoil it, and the third prb's tile 1026
    # reads as tile 2, so its pair is discarded
    case.add(Packet(1, 1020, nvar).whole(a[3], 1020).whole(a[4], 1023).whole(a[5], 1026).done())
    case.add(Packet(2, 810, nvar).whole(a[6], 810).whole(a[7], 813).whole(a[8], 816).whole(a[9], 819).done())
    return case


def stimulus_tile_index(rng, nvar):
    a = framing_prbs(rng, nvar, 9)
    zero = PrbSpec([0] * 16, 0, [random_rows(rng) for _ in range(TILES_PER_PRB)], "zero")
    case = Framing(writes=[10, 14, 17, 19], dropped=6, emitted=10, floored=4)
    packet = Packet(0, 30, nvar).whole(a[0], 30)
    # prb 12's pair moved into prb 11's tile beats after the fifth, prbs 11 to 13 are lost
    packet.pair(a[1], 33).tiles(a[1], 33, 0, 5).pair(a[2], 36).tiles(a[1], 33, 5).tiles(a[2], 36)
    packet.whole(a[3], 39).whole(a[4], 42)
    # tile beat 5 of prb 15 names tile 47 instead of 46
    packet.whole(a[5], 45)
    packet.beats[-7].user = user_word(0, 47, nvar)
    # tile beats 3 and 4 of prb 16 exchanged
    packet.pair(a[6], 48).tiles(a[6], 48, 0, 3).tiles(a[6], 48, 4, 5).tiles(a[6], 48, 3, 4).tiles(a[6], 48, 5)
    packet.whole(a[7], 51)
    # a wrong index on the first tile beat still lets the factorization of the zero covariance count its pivots
    packet.whole(zero, 54)
    packet.beats[-PRB_BEATS].user = user_word(0, 55, nvar)
    packet.whole(a[8], 57)
    case.add(packet.done())
    return case


def stimulus_misplaced_second_beat(rng, nvar):
    a = framing_prbs(rng, nvar, 5)
    case = Framing(writes=[10, 12, 13, 14], dropped=1, emitted=5)
    # prb 11's beat 1 after its fourth tile beat
    packet = Packet(0, 30, nvar).whole(a[0], 30)
    packet.cov(a[1], 0, 33).tiles(a[1], 33, 0, 4).cov(a[1], 1, 33).tiles(a[1], 33, 4)
    packet.whole(a[2], 36).whole(a[3], 39)
    case.add(packet.done())
    case.add(Packet(1, 42, nvar).whole(a[4], 42).done())
    case.prbs = a
    return case


def stimulus_tlast_on_first_tile_beat(rng, nvar):
    a = framing_prbs(rng, nvar, 5)
    case = Framing(writes=[10, 20, 40], dropped=2, emitted=5)
    # tlast on the first tile beat of prb 11, whose factorization has started, then the next packet
    case.add(Packet(0, 30, nvar).whole(a[0], 30).pair(a[1], 33).tiles(a[1], 33, 0, 1).done())
    case.add(Packet(1, 60, nvar).whole(a[2], 60).done())
    # the same on the first prb of a packet
    case.add(Packet(2, 90, nvar).pair(a[3], 90).tiles(a[3], 90, 0, 1).done())
    case.add(Packet(3, 120, nvar).whole(a[4], 120).done())
    return case


FRAMING_SEEDS = {
    "sop_in_covariance_run": SEED_IRC_SOP_IN_RUN,
    "covariance_runs": SEED_IRC_RUNS,
    "pair_names_two_prbs": SEED_IRC_PAIR_NAMES,
    "swapped_pair": SEED_IRC_SWAPPED,
    "covariance_among_tiles": SEED_IRC_AMONG_TILES,
    "first_tile_not_multiple_of_3": SEED_IRC_FIRST_TILE,
    "prb_past_272": SEED_IRC_PAST_272,
    "tile_index": SEED_IRC_TILE_INDEX,
    "misplaced_second_beat": SEED_IRC_SECOND_BEAT,
    "tlast_on_first_tile_beat": SEED_IRC_TLAST_FIRST_TILE,
}
FRAMING_STIMULI = {name: globals()[f"stimulus_{name}"] for name in FRAMING_SEEDS}


def framing_case(name):
    rng = random.Random(FRAMING_SEEDS[name])
    nvar = random_nvar(rng)
    case = FRAMING_STIMULI[name](rng, nvar)
    case.nvar = nvar
    return case


def intended_entry(case, prb, alloc):
    """Store entry of the PRB's own covariance in beat order, loading off."""
    w = irc_model.prb_whitening(prb.cov, prb.cexp, case.nvar, 0, 0)
    return pack_entry(w.wm, w.e, alloc)


async def run_framing(dut, name, in_gap=0.1):
    case = framing_case(name)
    bench = IrcBench(dut, FRAMING_SEEDS[name], in_gap=in_gap, out_stall=0.1)
    await bench.start()
    bench.set_loading(0, 0)
    case.check_model(model_of([(beat, 0, 0) for beat in case.beats]))
    expected, _ = await send_and_check(bench, case.beats, f"framing {name}", plain_flags=case.flags,
                                       cases=[beat.note for beat in case.beats[:4]])
    return case, expected, bench


@cocotb.test()
async def framing_sop_in_covariance_run(dut):
    """A start of packet after one covariance beat, after a pair, after a discarded beat and after tile beats."""
    await run_framing(dut, "sop_in_covariance_run")


@cocotb.test()
async def framing_covariance_runs(dut):
    """Runs of one, three and four, and a lone beat naming a PRB after a missing one."""
    await run_framing(dut, "covariance_runs")


@cocotb.test()
async def framing_pair_names_two_prbs(dut):
    """A pair whose beat 1 names the next PRB, and one whose beat 1 names an emitted PRB."""
    await run_framing(dut, "pair_names_two_prbs")


@cocotb.test()
async def framing_swapped_pair(dut):
    """Beat 1 before beat 0 gives W of the swapped codes, and the pair's first beat sets the exponent."""
    case, _, bench = await run_framing(dut, "swapped_pair")
    written = dict(bench.writes)
    assert written[11] != intended_entry(case, case.prbs[1], 0), "PRB 11 holds the W of its pair in order"
    assert written[20] == intended_entry(case, case.prbs[3], 1)


@cocotb.test()
async def framing_covariance_among_tiles(dut):
    """A covariance beat after 1 to 11 tile beats drops that PRB only."""
    await run_framing(dut, "covariance_among_tiles")


@cocotb.test()
async def framing_first_tile_not_multiple_of_3(dut):
    """Packets whose first tile index is not a multiple of 3, named by tile steps and by 3 x PRB."""
    await run_framing(dut, "first_tile_not_multiple_of_3")


@cocotb.test()
async def framing_prb_past_272(dut):
    """A pair naming PRB 300 skips PRBs 271 to 299, and named tiles beyond the field are emitted PRBs."""
    await run_framing(dut, "prb_past_272")


@cocotb.test()
async def framing_tile_index(dut):
    """Tile beats with another tile's index: a moved pair, a wrong index, two exchanged beats."""
    await run_framing(dut, "tile_index")


@cocotb.test()
async def framing_misplaced_second_beat(dut):
    """PRB 11's beat 1 after its fourth tile beat drops PRB 11 only, PRBs 12 to 14 keep their own W."""
    case, _, bench = await run_framing(dut, "misplaced_second_beat")
    for prb, entry in bench.writes:
        assert entry == intended_entry(case, case.prbs[prb - 10], int(prb == 14)), f"PRB {prb} holds another W"


@cocotb.test()
async def framing_tlast_on_first_tile_beat(dut):
    """TLAST on a PRB's first tile beat after its pair, with the next packet's covariance beat in the next cycle."""
    await run_framing(dut, "tlast_on_first_tile_beat", in_gap=0.0)


def damaged_packet(rng, alloc):
    """An IRC packet of one to four PRBs, each whole or with one kind of damage of section Damaged packets."""
    nvar = random_nvar(rng)
    first = rng.choice([3 * rng.randrange(0, 272)] * 3 + [3 * rng.randrange(0, 272) + 1, 810, 816, 1017, 1020])
    packet = Packet(alloc, first, nvar)
    for k in range(rng.randrange(1, 5)):
        prb = random_prb(rng, nvar)
        named = first + TILES_PER_PRB * k
        damage = rng.randrange(8)
        if damage == 0:
            packet.cov(prb, 0, named).tiles(prb, named, 0, rng.randrange(0, PRB_BEATS + 2))
        elif damage == 1:
            packet.pair(prb, named).tiles(prb, named, 0, rng.randrange(0, PRB_BEATS))
        elif damage == 2:
            packet.pair(prb, named + rng.choice([-6, -3, 1, 2, 3, 6])).tiles(prb, named)
        elif damage == 3:
            cut = rng.randrange(1, PRB_BEATS)
            packet.cov(prb, 0, named).tiles(prb, named, 0, cut).cov(prb, 1, named).tiles(prb, named, cut)
        elif damage == 4:
            packet.tiles(prb, named, 0, rng.randrange(1, PRB_BEATS + 2))
        elif damage == 5:
            packet.pair(prb, named).cov(prb, 0, named).tiles(prb, named)
        elif damage == 6:
            packet.whole(prb, named)
            packet.beats[-rng.randrange(1, PRB_BEATS + 1)].user = user_word(alloc, rng.randrange(1024), nvar)
        else:
            packet.whole(prb, named)
    beats = packet.done(open_end=rng.random() < 0.15)
    if beats[-1].last and len(beats) > 2 and rng.random() < 0.2:
        beats = beats[:rng.randrange(1, len(beats))]
        beats[-1].last = True
    return beats


@cocotb.test()
async def framing_random_damage(dut):
    """Thirty packets, plain and IRC, the IRC ones with random damage of every kind, against the transaction model."""
    bench = IrcBench(dut, SEED_IRC_RANDOM_DAMAGE, in_gap=0.2, out_stall=0.2)
    await bench.start()
    rng = bench.rng
    beats = []
    for packet in range(30):
        if rng.random() < 0.25:
            beats += plain_packet(rng, packet % 16, rng.randrange(0, 830), rng.randrange(1, 5), random_nvar(rng))
        else:
            beats += damaged_packet(rng, packet % 16)
    bench.set_loading(1, 4)
    await send_and_check(bench, beats, "framing_random_damage")


@cocotb.test()
async def random_backpressure(dut):
    """A long mixed stream with heavy random gaps on both sides, full-scale channel codes included."""
    bench = IrcBench(dut, SEED_IRC_BACKPRESSURE, in_gap=0.5, out_stall=0.6)
    await bench.start()
    rng = bench.rng
    beats, flags = [], []
    for packet in range(10):
        nvar = random_nvar(rng)
        if rng.random() < 0.4:
            part = plain_packet(rng, packet, rng.randrange(0, 810), rng.randrange(1, 6), nvar)
            flags += [True] * len(part)
        else:
            prbs = [random_prb(rng, nvar, full_scale=rng.random() < 0.3) for _ in range(rng.randrange(1, 4))]
            part = irc_packet(packet, 3 * rng.randrange(0, 270), nvar, prbs)
            flags += [False] * len(part)
        beats += part
    bench.set_loading(1, 2)
    await send_and_check(bench, beats, "random_backpressure", plain_flags=flags)


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset after beat 20 of an IRC packet: the rest passes as beats outside a packet, the next packet is whole."""
    bench = IrcBench(dut, SEED_IRC_RESET, in_gap=0.1, out_stall=0.1)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)
    first = irc_packet(0, 0, nvar, [random_prb(rng, nvar) for _ in range(3)])
    second = irc_packet(1, 30, nvar, [random_prb(rng, nvar) for _ in range(2)])
    bench.set_loading(0, 0)
    cut = 20
    await bench.run(first + second, reset_after=cut)
    reset_cycle = bench.reset_cycle
    after = [beat for beat, cycle in zip(bench.out, bench.out_cycles) if cycle >= reset_cycle]
    writes_after = [write for write, cycle in zip(bench.writes, bench.write_cycles) if cycle >= reset_cycle]
    model = IrcFrameModel()
    for beat in (first + second)[cut:]:
        model.beat(beat, 0, 0)
    failures = []
    got = [OutBeat(b.data, b.user, b.last, b.keep) for b in after]
    for index in range(max(len(got), len(model.expected.out))):
        g = got[index] if index < len(got) else None
        w = model.expected.out[index] if index < len(model.expected.out) else None
        if g is None or w is None or not g.matches(w):
            failures.append(f"reset_mid_packet: output beat {index} after the reset: expected {describe_out(w)}, "
                            f"got {describe_out(g)}")
            break
    if writes_after != model.expected.writes:
        failures.append(f"reset_mid_packet: store writes after the reset: expected "
                        f"{[describe_write(w) for w in model.expected.writes]}, got "
                        f"{[describe_write(w) for w in writes_after]}")
    report(failures, [f"reset after beat {cut} of a 3-PRB IRC packet, then a 2-PRB packet"])


@cocotb.test()
async def abandon_partly_taken_prb(dut):
    """A commit that finds a PRB partly taken drops it even when the rest of its beats follow, and only it."""
    bench = IrcBench(dut, SEED_IRC_ABANDON, in_gap=0.2, out_stall=0.2)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)
    model = IrcFrameModel()
    cases = []
    # the pair only, its first beat, tile beats, eleven tile beats, a prb boundary and the packet's end
    for index, cut in enumerate((PRB_BEATS + 4, PRB_BEATS + 3, 3, 1, 2 * (PRB_BEATS + 2) - 1, PRB_BEATS + 2,
                                 3 * (PRB_BEATS + 2))):
        beats = irc_packet(index, 30 * index, nvar, [random_prb(rng, nvar) for _ in range(3)])
        await bench.run(beats, abandon_after=cut)
        for beat in beats[:cut]:
            model.beat(beat, 0, 0)
        model.abandon()
        for beat in beats[cut:]:
            model.beat(beat, 0, 0)
        cases.append(f"irc_abandon after beat {cut} of a 3-PRB packet")
    failures = []
    compare(bench, model.expected, "abandon_partly_taken_prb", failures)
    assert model.expected.misplaced == 5, f"the model drops {model.expected.misplaced} PRBs"
    assert len(model.expected.writes) == 16
    report(failures, cases)


@cocotb.test()
async def prb_cycle_budget(dut):
    """Source always valid and sink always ready: at most SLV_IRC_PRB_CYCLES stall cycles per PRB."""
    bench = IrcBench(dut, SEED_IRC_BUDGET)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)
    count = 16
    beats = irc_packet(0, 0, nvar, [random_prb(rng, nvar) for _ in range(count)])
    bench.set_loading(0, 0)
    await bench.run(beats)
    stalls_per_prb = [0] * count
    per_prb = PRB_BEATS + 2
    for _, taken in bench.stalls:
        stalls_per_prb[min(taken // per_prb, count - 1)] += 1
    total_cycles = bench.out_cycles[-1] - bench.in_cycles[0] + 1
    dut._log.info(f"stall cycles per PRB {stalls_per_prb}, {total_cycles} cycles for {count} PRBs")
    failures = []
    if max(stalls_per_prb) > PRB_CYCLES:
        failures.append(f"prb_cycle_budget: stall cycles per PRB {stalls_per_prb}, budget {PRB_CYCLES}")
    if total_cycles > count * (per_prb + PRB_CYCLES) + PRB_BEATS + PRB_CYCLES:
        failures.append(f"prb_cycle_budget: {total_cycles} cycles from first beat in to last beat out for "
                        f"{count} PRBs")
    expected = model_of([(beat, 0, 0) for beat in beats])
    compare(bench, expected, "prb_cycle_budget", failures)
    report(failures, [f"{count} PRBs back to back, nvar {nvar}"])


@cocotb.test()
async def drop_after_start_budget(dut):
    """A PRB cut by TLAST on its first tile beat, then a one-beat packet and a good one, each held at most
    SLV_IRC_PRB_CYCLES cycles."""
    bench = IrcBench(dut, SEED_IRC_DROP_BUDGET)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)
    a = framing_prbs(rng, nvar, 3)
    # the factorization of prb 10 starts with its first tile beat, which also ends the packet
    cut = Packet(0, 30, nvar).pair(a[0], 30).tiles(a[0], 30, 0, 1).done()
    # a packet of one covariance beat with tlast, which waits for prb 10's twelve beats to leave
    lone = Packet(1, 60, nvar).cov(a[1], 0, 60).done()
    good = Packet(2, 90, nvar).whole(a[2], 90).done()
    bench.set_loading(0, 0)
    await bench.run(cut + lone + good)
    held = sum(1 for _, taken in bench.stalls if taken == len(cut))
    # the good packet's first tile beat waits for the factorization of the cut prb to end
    engine_wait = sum(1 for _, taken in bench.stalls if taken >= len(cut) + len(lone))
    dut._log.info(f"stall cycles of the one-beat packet behind the cut PRB: {held}, "
                  f"of the good packet behind it: {engine_wait}")
    failures = []
    if held > PRB_CYCLES:
        failures.append(f"drop_after_start_budget: the one-beat packet waits {held} cycles behind the cut PRB 10, "
                        f"budget {PRB_CYCLES}")
    if engine_wait > PRB_CYCLES:
        failures.append(f"drop_after_start_budget: the good packet waits {engine_wait} cycles behind the cut PRB 10 "
                        f"and the one-beat packet, budget {PRB_CYCLES}")
    expected = model_of([(beat, 0, 0) for beat in cut + lone + good])
    compare(bench, expected, "drop_after_start_budget", failures)
    assert [prb for prb, _ in expected.writes] == [30] and expected.misplaced == 2
    report(failures, [f"PRB 10 cut on its first tile beat, then a one-beat packet for PRB 20, nvar {nvar}"])


@cocotb.test()
async def nvar_of_start_beat(dut):
    """Every beat after the start of packet carries another noise variance: e and W follow the start beat's."""
    bench = IrcBench(dut, SEED_IRC_NVAR_OF_START)
    await bench.start()
    rng = bench.rng
    nvar, other = 1 << spec.SLV_NVAR_FRAC, 1 << (spec.SLV_NVAR_FRAC - 4)
    prbs = framing_prbs(rng, nvar, 2)
    beats = Packet(0, 30, nvar).whole(prbs[0], 30).whole(prbs[1], 33).done()
    changed = Packet(0, 30, other).whole(prbs[0], 30).whole(prbs[1], 33).done()
    for beat, source in zip(beats[1:], changed[1:]):
        beat.user = source.user
    bench.set_loading(0, 0)
    expected, _ = await send_and_check(bench, beats, "nvar_of_start_beat",
                                       cases=[f"nvar {nvar} on the start beat, {other} on the others"])
    assert [unpack_entry(entry)[1] for _, entry in expected.writes] == [0, 0]


@cocotb.test()
async def loading_changes_mid_packet(dut):
    """IRC_CTRL changes at random cycles; each PRB uses the value of its second covariance beat's handshake."""
    bench = IrcBench(dut, SEED_IRC_LOADING_CHANGE, in_gap=0.2, out_stall=0.2)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)
    beats = irc_packet(0, 0, nvar, [random_prb(rng, nvar, inr_db=rng.uniform(0, 10)) for _ in range(12)])
    await bench.run(beats, loading_change=0.05)
    expected = model_of(zip(bench.accepted, *zip(*bench.loadings)))
    failures = []
    compare(bench, expected, "loading_changes_mid_packet", failures)
    report(failures, [f"12 PRBs at tile 0, nvar {nvar}, IRC_CTRL rewritten in 5% of the cycles"])


@cocotb.test()
async def store_port_timing(dut):
    """Store writes with the handshake of a PRB's twelfth output beat, clears with that of row 0."""
    bench = IrcBench(dut, SEED_IRC_TIMING, in_gap=0.2, out_stall=0.2)
    await bench.start()
    rng = bench.rng
    # irc and plain packets in separate runs, so no plain packet waits for an irc packet's last prb
    beats, flags = [], []
    for packet in range(2):
        nvar = random_nvar(rng)
        part = irc_packet(packet, 3 * rng.randrange(0, 260), nvar, [random_prb(rng, nvar) for _ in range(3)])
        beats += part
        await bench.run(part)
    for packet in range(2, 4):
        part = plain_packet(rng, packet, 3 * rng.randrange(0, 260), 6, random_nvar(rng))
        beats += part
        await bench.run(part, [True] * len(part))
    expected = model_of([(beat, 0, 0) for beat in beats])
    failures = []
    compare(bench, expected, "store_port_timing", failures, timing=True)
    report(failures, ["two IRC packets of three PRBs and two plain packets of six tiles"])


@cocotb.test()
async def plain_after_irc_budget(dut):
    """A plain packet straight after an IRC packet waits at most SLV_IRC_PRB_CYCLES cycles for the last PRB."""
    bench = IrcBench(dut, SEED_IRC_PLAIN_AFTER)
    await bench.start()
    rng = bench.rng
    nvar = random_nvar(rng)
    irc = irc_packet(0, 0, nvar, [random_prb(rng, nvar) for _ in range(2)])
    plain = plain_packet(rng, 1, 30, 3, nvar)
    await bench.run(irc + plain, [False] * len(irc) + [True] * len(plain))
    held = sum(1 for _, taken in bench.stalls if taken >= len(irc))
    dut._log.info(f"cycles in which the plain packet's first beat waits: {held}")
    failures = []
    if held > PRB_CYCLES:
        failures.append(f"plain_after_irc_budget: the first beat of a plain packet behind a 2-PRB IRC packet "
                        f"waits {held} cycles, budget {PRB_CYCLES}")
    expected = model_of([(beat, 0, 0) for beat in irc + plain])
    compare(bench, expected, "plain_after_irc_budget", failures)
    report(failures, [f"IRC packet of 2 PRBs at tile 0, then a plain packet of 3 tiles at tile 30, nvar {nvar}, "
                      f"source always valid, sink always ready"])


def test_frame_model_plain_clears():
    """The framing model clears the PRB of a plain packet's first tile and of every tile that starts a PRB."""
    rng = random.Random(1)
    model = IrcFrameModel()
    for beat in plain_packet(rng, 0, 7, 6, 100):
        model.beat(beat, 0, 0)
    assert model.expected.clears == [2, 3, 4]
    assert len(model.expected.out) == 24 and all(b.keep for b in model.expected.out)


def test_frame_model_misplaced_counts():
    """A run of one, a missing pair and a triple run each drop exactly their PRB."""
    rng = random.Random(2)
    prbs = [random_prb(rng, 4096) for _ in range(4)]
    beats = irc_packet(0, 0, 4096, prbs, cov_runs=[None, [0], [], [0, 1, 0]])
    model = IrcFrameModel()
    for beat in beats:
        model.beat(beat, 0, 0)
    assert model.expected.misplaced == 3
    assert [prb for prb, _ in model.expected.writes] == [0]
    assert len(model.expected.out) == 4 * PRB_BEATS
    assert model.expected.out[-1].last


def test_frame_model_framing_cases():
    """Each directed framing stimulus gives the hand-worked writes, drops and PRB count in the model."""
    for name in FRAMING_SEEDS:
        case = framing_case(name)
        case.check_model(model_of([(beat, 0, 0) for beat in case.beats]))


IRC_CHECKERS = ("slv_irc_chk", "slv_irc_chol_chk", "slv_irc_rsqrt_chk", "slv_irc_wcol_chk")


def irc_sources():
    return [path for path in slv_runner.read_filelist("slv_top.f")
            if path.name.startswith("slv_irc") and path.name not in ("slv_irc_store.v", "slv_irc_whiten.v")]


COCOTB_TESTS = re.findall(r"^@cocotb\.test\(\)\nasync def (\w+)", Path(__file__).read_text(), re.MULTILINE)

# cocotb tests that fail against the unit, with the reason
EXPECTED_FAILURES = {}


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=EXPECTED_FAILURES[name]))
    if name in EXPECTED_FAILURES else name for name in COCOTB_TESTS])
def test_irc(testcase):
    checkers = slv_runner.RTL / "checkers"
    slv_runner.run(f"irc_{testcase}", "slv_irc", "test_irc", Path(__file__).parent, irc_sources(), SEED_IRC_BUILD,
                   extra_sources=[checkers / f"{name}.sv" for name in IRC_CHECKERS], testcase=testcase)
