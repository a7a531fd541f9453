from dataclasses import replace
from pathlib import Path
from types import SimpleNamespace

import cocotb
import numpy as np
import pytest
from cocotb.triggers import RisingEdge

from model import spec_constants as spec
from model import stats_model as stats
from model.top_model import COMMIT_DUE, IRC_PRB_BEATS, Allocation, TopModel, commit_hold_max
from tb import SlvEnv
from tb.apb import ApbResult
from tb.chan_source import irc_prb_sections
from tb.events import EventLogReader
from tb.runner import run_top
from tb.scoreboard import Scoreboard
from tb.sequences import send_symbol, wait_until
from tb.stats import access_at, compare_reads, log_pages, read_page, stats_model_of
from tb.stimulus import Scenario

SEED_STROBE_MID_PACKET = 7301
SEED_STROBE_AFTER_PACKET = 7302
SEED_PLAIN_ACROSS_STROBE = 7303
SEED_STROBE_AFTER_PRB = 7304
SEED_DEFERRED_HELD = 7305
SEED_DEFERRED_ABANDONED = 7306
SEED_SECOND_STROBE = 7307
SEED_PAGE_AFTER_HOLD = 7308
SEED_RETAG_WHOLE_PRB = 7309
SEED_WAITING_SYMBOL0 = 7310
SEED_ABANDON_REST_WRITTEN = 7311
SEED_SECOND_STROBE_SAME_NUMBER = 7312
SEED_SECOND_STROBE_LATE_PACKET = 7313
SEED_LONGEST_HOLD = 7314
SEED_PAST_LAST_PRB = 7315
SEED_RETAG_SPLITS_PRB = 7316
SEED_RETAG_AT_PRB_START = 7317

QPSK, QAM16, QAM64 = spec.SLV_MOD_QPSK, spec.SLV_MOD_QAM16, spec.SLV_MOD_QAM64
LOAD_SHIFT = 4
COMMIT_MASK = 1 << spec.SLV_IRQ_COMMIT
STROBE_SPACING = 4

# the strobe is placed this many cycles after the handshake of the beat that triggers it,
# so that the timer can still be scheduled whichever coroutine runs first at that edge
STROBE_AFTER_TRIGGER = 3

# PRB of the long packet at which the commit becomes due, and the tile beat of that PRB
# whose handshake places the strobe in the mid-packet case
INTERRUPTED_PRB = 7
TRIGGER_TILE_BEAT = 4

# plain packet beat whose handshake places the strobe
PLAIN_TRIGGER_BEAT = 40

# tag of a packet that is late for slot 0
LATE_SLOT = 0xFF

# subcarrier of the late symbol 13 at whose handshake the next slot strobe is given
STROBE_IN_SYMBOL13 = 1200

# the IRC packet is let go this many RE beats before symbol 13 ends: early enough for its
# first PRB to be whole when the commit becomes due, or late enough to be cut inside it
RELEASE_HELD = 24
RELEASE_ABANDONED = 6

# the second slot strobe comes this many cycles after the held commit became due
SECOND_STROBE_AFTER_DUE = 20

# slot number loaded while a whole PRB is inside the covariance unit, and the PRB of the
# allocation that a second packet writes again after the retag
RETAG_PRB = 1
RETAG_SLOT = 5
REWRITTEN_PRB = 2
RETAG_REACH = 12

# PRB of the long packet whose first covariance beat places the strobe when the rest of the packet is written
# after the commit, and the cycles from that beat to the strobe, enough for an APB write to complete in the strobe
# cycle and too few for the PRB to be taken whole before the due cycle
REST_WRITTEN_PRB = 2
LOAD_LEAD = 6

# the longest hold that the channel store chapter states, of a PRB whose last tile beat is taken in the capture
# cycle after beats taken back to back from the packet's first
LONGEST_HOLD = 62

# subcarrier of the late symbol 13 at whose handshake slot 1's strobe is given, and the cycles from the first
# covariance beat of the split PRB to the replacing slot strobe
STROBE_EARLY_IN_SYMBOL13 = 200
SPLIT_PRB = 1
SPLIT_AFTER = 3

# length of a hold in the model tests on hand-made logs
HELD_CYCLES = 30

PAGE_DELAY = stats.FORM_START + stats.FORM_CYCLES


class CommitWatch:
    """Commit cycles seen on irq while IRQ_STATUS bit COMMIT is the only one unmasked.

    A commit sets the bit at the edge that ends the commit cycle, and irq takes the masked OR
    at that edge, so irq is first sampled high in the cycle after the commit. The bit is
    cleared after every rise, so that the next commit shows as well.
    """

    def __init__(self, env):
        self.env = env
        self.commits = []

    async def start(self):
        await self.env.apb.write_reg("IRQ_MASK", COMMIT_MASK)
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        high = False
        while True:
            await RisingEdge(dut.clk)
            sample = dut.irq.value
            value = bool(int(sample)) if sample.is_resolvable else False
            if value and not high:
                self.commits.append(self.env.clock.cycle() - 1)
                cocotb.start_soon(self.env.apb.write_reg("IRQ_STATUS", COMMIT_MASK))
            high = value

    def first_after(self, cycle):
        return next((commit for commit in self.commits if commit >= cycle), None)


class HoldScoreboard(Scoreboard):
    """The scoreboard with the observed commits given to the model."""

    def __init__(self, env, commits):
        super().__init__(env)
        self.commits = commits

    def predict(self):
        env = self.env
        self.model = TopModel(llr_values=self.llr_values)
        self.expected = self.model.run(env.apb.log, env.timer.strobes, env.re.accepted, env.ch.accepted, env.resets,
                                       commits=self.commits)
        return self.expected


async def start_env(dut, seed):
    env = SlvEnv(dut)
    await env.start()
    await env.apb.write_irc_control(LOAD_SHIFT, True)
    env.watch = CommitWatch(env)
    await env.watch.start()
    return env, Scenario(seed)


async def bring_up(dut, seed):
    env, scenario = await start_env(dut, seed)
    # symbol 0 is queued early and offered only after the strobe, since the ingest drops beats until then
    env.re.pacing.hold = True
    return env, scenario


async def strobe_after(env, beat):
    """Slot strobe a few cycles after `beat` is taken, with symbol 0 offered from the next cycle."""
    taken = await env.ch.wait_taken(beat)
    strobe = max(taken + STROBE_AFTER_TRIGGER, env.clock.cycle() + 2)
    env.timer.schedule(strobe, slot=True)
    env.re.pacing.open_cycle = strobe + 1
    env.re.pacing.hold = False
    await env.clock.wait_cycle(strobe)
    return strobe


async def wait_re_taken(env, symbol, subcarrier, timeout_cycles=40000):
    def taken():
        return any(b.symbol == symbol and b.subcarrier == subcarrier for b in env.re.accepted[-4:])
    await wait_until(env, taken, timeout_cycles, f"subcarrier {subcarrier} of symbol {symbol}")
    return env.re.accepted[-1].cycle


async def wait_drained(env):
    """Wait until the RE and channel sources are idle and the last LLR beat has left."""
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)
    await env.wait_llr_idle()


async def held_commit_second_strobe(env, scenario, whitened, plain):
    """Slot 0 with a one-PRB IRC packet whose commit is held, and a second slot strobe scheduled in the hold.

    Returns the IRC packet's beats, the first strobe, the first due cycle and the second strobe.
    """
    await env.apb.program_slot([whitened, plain])
    env.ch.send_packet(**scenario.packet(1, plain, 0))
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 0))
    send_symbol(env, scenario, [whitened, plain], 0, 0)
    strobe = await strobe_after(env, beats[-1])
    due = strobe + COMMIT_DUE["strobe"]
    second = due + SECOND_STROBE_AFTER_DUE
    env.timer.schedule(second, slot=True)
    return beats, strobe, due, second


async def poll_status(env, first, last, reads):
    """STATUS read back to back, the first read completing no earlier than `first`, until `last` has passed."""
    await env.clock.wait_cycle(first - 3)
    while env.clock.cycle() < last:
        result = await env.apb.read(spec.SLV_REG_STATUS)
        reads.append((result.cycle, result.data))


def status_errors(reads, strobe, commit):
    """STATUS pending and deferred bits around a commit of the table captured after `strobe`.

    The table is pending from the cycle after the capture, a read in the commit cycle shows the
    state before it, and deferred is set at the end of every cycle in which the table is pending
    and the commit is held or not allowed, the first of which is the cycle after the capture.
    """
    errors = []
    for cycle, word in reads:
        pending = strobe + COMMIT_DUE["strobe"] <= cycle <= commit
        deferred = strobe + COMMIT_DUE["strobe"] + 1 <= cycle <= commit
        got = ((word >> spec.SLV_ST_PENDING) & 1, (word >> spec.SLV_ST_DEFERRED) & 1)
        if got != (int(pending), int(deferred)):
            errors.append(f"STATUS read in cycle {cycle}: pending {got[0]} deferred {got[1]}, expected "
                          f"{int(pending)} and {int(deferred)} (slot strobe in cycle {strobe}, commit in {commit})")
    return errors[:6]


def other_covariance(prb):
    """A covariance unlike the scenario's, so that a W written from the late packet would show in the LLRs."""
    rng = np.random.default_rng([SEED_STROBE_AFTER_PACKET, prb])
    g = (rng.standard_normal((4, 2)) + 1j * rng.standard_normal((4, 2))) * 0.7
    return g @ g.conj().T + 0.01 * np.eye(4)


def first_re(env, symbol=0, after=0):
    return next((b.cycle for b in env.re.accepted if b.symbol == symbol and b.subcarrier == 0 and b.cycle > after),
                None)


def commit_window(env, due, errors, symbol0_after=0):
    """The commit seen on irq at or after `due`, checked against the first RE of the waiting symbol 0."""
    commit = env.watch.first_after(due)
    first = first_re(env, after=symbol0_after)
    if commit is None:
        errors.append(f"no commit seen on irq at or after the due cycle {due}")
        return None
    if first is None:
        errors.append("symbol 0 was never taken")
    elif first != commit + 1:
        errors.append(f"irq shows the commit in cycle {commit}, but the waiting symbol 0 was taken in cycle {first}")
    bound = commit_hold_max()
    if bound is None:
        errors.append("SLV_IRC_COMMIT_HOLD_MAX is not defined in slv_irc.vh, so the hold bound cannot be checked")
    elif commit - due > bound:
        errors.append(f"commit in cycle {commit}, {commit - due} cycles after it became due in cycle {due}, "
                      f"more than SLV_IRC_COMMIT_HOLD_MAX = {bound}")
    return commit


def split_prbs(beats, due):
    """PRB sections of an IRC packet: taken whole before `due`, taken in part, and taken after."""
    whole, partial, after = [], [], []
    for prb, section in enumerate(irc_prb_sections(beats)):
        before = sum(1 for b in section if b.cycle is not None and b.cycle < due)
        (whole if before == len(section) else partial if before else after).append(prb)
    return whole, partial, after


async def finish(env, errors):
    """Event log, counters, scoreboard and event model; every disagreement goes to `errors`."""
    env.log_summary()
    records = await EventLogReader(env.apb).drain()
    for record in records:
        cocotb.log.info("design record: %s", record)
    counters = await env.apb.read_counters(irc=True)
    board = HoldScoreboard(env, env.watch.commits)
    try:
        board.check(check_timing=True, counters=counters)
    except AssertionError as error:
        errors.append(f"scoreboard: {error}")
    try:
        board.check_events(sink_always_ready=True)
    except AssertionError as error:
        errors.append(f"event log: {error}")
    if board.model.llr_agnostic:
        errors.append("no lane model, so no LLR value was compared")
    cocotb.log.info("measured: commits seen on irq in cycles %s, model swaps %s", env.watch.commits,
                    [(s.cycle, s.commit, s.slot, s.kind) for s in board.model.swaps])
    return board, counters, records


def tiles_of(board, rnti):
    return [t for t in board.model.tiles if t.entry.rnti == rnti]


def prb_outcome(board, alloc, slot=None):
    """{PRB offset in the allocation: set of (erased, whitened)} over the allocation's tiles."""
    outcome = {}
    for tile in tiles_of(board, alloc.rnti):
        if slot is None or tile.slot == slot:
            prb = tile.tile // spec.SLV_TILES_PER_PRB - alloc.start_prb
            outcome.setdefault(prb, set()).add((tile.erase, tile.irc))
    return outcome


def check_prbs(board, alloc, whitened_prbs, errors, slot=None):
    outcome = prb_outcome(board, alloc, slot)
    for prb in range(alloc.prb_count):
        want = {(False, True)} if prb in whitened_prbs else {(True, False)}
        if outcome.get(prb) != want:
            errors.append(f"PRB {alloc.start_prb + prb}: tiles (erased, whitened) {outcome.get(prb)}, expected {want}")


def check_counters(counters, expected, errors):
    for name, value in expected.items():
        if counters.get(name) != value:
            errors.append(f"counter {name} reads {counters.get(name)}, expected {value}")


def report(errors):
    for text in errors:
        cocotb.log.error("%s", text)
    assert not errors, f"{len(errors)} failures, first: {errors[0]}"


async def strobe_in_long_packet(dut, seed, trigger_beat, late_irc_packet):
    """Slot strobe placed by beat `trigger_beat` of PRB INTERRUPTED_PRB of a long IRC packet.

    The next packet is a late IRC packet, whose start beat the admission drops, so that an
    abandoned PRB stays in the covariance unit, or else a packet for slot 1, whose start lets
    it leave as a dropped PRB.
    """
    env, scenario = await bring_up(dut, seed)
    long = Allocation(0x7A0, 10, 20, layers=2, mod=QAM16, irc=True)
    plain = Allocation(0x7A1, 40, 2, layers=4, mod=QPSK)
    table = [long, plain]
    errors = []

    # the long packet for slot 0 after a plain one, then the next packet
    await env.apb.program_slot(table)
    env.ch.send_packet(**scenario.packet(1, plain, 0))
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, long, 0))
    if late_irc_packet:
        env.ch.send_irc_packet(**scenario.irc_packet(0, replace(long, prb_count=2), 0, covariance=other_covariance))
    else:
        env.ch.send_packet(**scenario.packet(1, plain, 1))
    late_packets = 1 + int(late_irc_packet)
    send_symbol(env, scenario, table, 0, 0)
    strobe = await strobe_after(env, irc_prb_sections(beats)[INTERRUPTED_PRB][trigger_beat])
    await wait_drained(env)

    due = strobe + COMMIT_DUE["strobe"]
    commit = commit_window(env, due, errors)
    whole, partial, after = split_prbs(beats, due)
    board, counters, records = await finish(env, errors)
    swap = board.model.swaps[0] if board.model.swaps else None
    cocotb.log.info("measured: slot strobe in cycle %d, commit due in cycle %d, commit in cycle %s (held %s cycles), "
                    "first RE of symbol 0 in cycle %s, PRBs taken whole %s, in part %s, after %s", strobe, due, commit,
                    None if commit is None else commit - due, first_re(env), whole, partial, after)
    cocotb.log.info("measured: counters %s, model swap %s", counters, swap)

    abandoned = None if not partial else long.start_prb + partial[0]
    if swap is None or swap.cycle != due or swap.abandoned != abandoned:
        errors.append(f"the model's swap {swap} is not the commit due in cycle {due} abandoning PRB {abandoned}")
    if any(b.cycle is None for b in beats):
        errors.append("the rest of the long packet was not taken")

    # whole PRBs whitened, the rest erased
    check_prbs(board, long, whole, errors)
    if any(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("the plain allocation sent before the strobe has erased tiles")

    # counters and the event of the late packet
    lost = spec.SLV_TILES_PER_PRB * (long.prb_count - len(whole))
    misplaced = 0 if late_irc_packet else len(partial)
    check_counters(counters, {"LATE_CHAN": late_packets, "ERASED_TILE": lost, "IRC_MISMATCH": lost,
                              "COV_MISPLACED": misplaced}, errors)
    # the log overflows with the erased tiles' records, so the model decides which ones it keeps
    late_chan = [(c.alloc, c.slot) for c in board.model.conditions if c.kind == spec.SLV_LOG_LATE_CHAN]
    if late_chan != [(0, 0)] * late_packets:
        errors.append(f"late-channel events {late_chan}, expected {late_packets} for allocation 0 of slot 0")
    if not any(r.kind == spec.SLV_LOG_LATE_CHAN for r in records):
        errors.append("no late-channel record in the event log")
    return errors, whole, partial


@cocotb.test()
async def irc_hold_strobe_mid_packet(dut):
    trigger = spec.SLV_COV_BEATS + TRIGGER_TILE_BEAT
    errors, _, partial = await strobe_in_long_packet(dut, SEED_STROBE_MID_PACKET, trigger, late_irc_packet=True)
    if partial != [INTERRUPTED_PRB]:
        errors.append(f"PRB {INTERRUPTED_PRB} should be the one taken in part at the due cycle, found {partial}")
    report(errors)


@cocotb.test()
async def irc_hold_strobe_after_prb(dut):
    errors, whole, _ = await strobe_in_long_packet(dut, SEED_STROBE_AFTER_PRB, IRC_PRB_BEATS - 1,
                                                   late_irc_packet=False)
    if INTERRUPTED_PRB not in whole:
        errors.append(f"PRB {INTERRUPTED_PRB} should have been taken whole before the due cycle, whole {whole}")
    report(errors)


@cocotb.test()
async def irc_hold_strobe_after_last_beat(dut):
    env, scenario = await bring_up(dut, SEED_STROBE_AFTER_PACKET)
    whitened = Allocation(0x7B0, 30, 6, layers=3, mod=QAM64, irc=True)
    plain = Allocation(0x7B1, 50, 2, layers=2, mod=QAM16)
    table = [whitened, plain]
    errors = []

    # slot strobe just after the IRC packet's last beat, STATUS read all through the hold
    await env.apb.program_slot(table)
    env.ch.send_packet(**scenario.packet(1, plain, 0))
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 0))
    send_symbol(env, scenario, table, 0, 0)
    status = []
    taken = await env.ch.wait_taken(beats[-1])
    cocotb.start_soon(poll_status(env, taken + 1, taken + commit_hold_max() + 12, status))
    strobe = await strobe_after(env, beats[-1])

    # a late IRC packet with other covariances offered from the due cycle, which the admission drops
    due = strobe + COMMIT_DUE["strobe"]
    env.ch.pacing.open_cycle = due
    late_packet = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, LATE_SLOT, covariance=other_covariance))
    await wait_drained(env)

    commit = commit_window(env, due, errors)
    board, counters, records = await finish(env, errors)
    last_taken = beats[-1].cycle
    cocotb.log.info("measured: last beat in cycle %d, slot strobe in cycle %d, commit due in cycle %d, commit in "
                    "cycle %s (held %s cycles), first beat of the late packet in cycle %s", last_taken, strobe,
                    due, commit, None if commit is None else commit - due, late_packet[0].cycle)
    cocotb.log.info("measured: counters %s, STATUS reads %s", counters, [(c, hex(w)) for c, w in status])

    # the last PRB is still being whitened at the due cycle, else the case was missed
    if commit is not None and commit == due:
        errors.append(f"the commit was not held (due and taken in cycle {due}), so the hold by whole PRBs was missed")
    if commit is not None:
        errors += status_errors(status, strobe, commit)

    # every PRB written and detected
    check_prbs(board, whitened, range(whitened.prb_count), errors)
    if board.model.swaps and board.model.swaps[0].abandoned is not None:
        errors.append(f"the model abandons PRB {board.model.swaps[0].abandoned}, but the packet ended before "
                      "the strobe")
    if any(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("the plain allocation sent before the strobe has erased tiles")

    # the port takes the next beat in the cycle after the commit, and that packet is late
    if commit is not None and late_packet[0].cycle != commit + 1:
        errors.append(f"first beat of the late packet taken in cycle {late_packet[0].cycle}, expected {commit + 1}, "
                      "the cycle after the commit")
    check_counters(counters, {"LATE_CHAN": 1, "ERASED_TILE": 0, "IRC_MISMATCH": 0, "COV_MISPLACED": 0}, errors)
    late_chan = [r for r in records if r.kind == spec.SLV_LOG_LATE_CHAN]
    if [(r.alloc, r.slot) for r in late_chan] != [(0, LATE_SLOT)]:
        errors.append(f"late-channel records {late_chan}, expected one for allocation 0 of slot {LATE_SLOT}")
    report(errors)


@cocotb.test()
async def plain_packet_across_strobe(dut):
    env, scenario = await bring_up(dut, SEED_PLAIN_ACROSS_STROBE)
    plain = Allocation(0x7C0, 60, 10, layers=4, mod=QAM16)
    table = [plain]
    errors = []

    await env.apb.program_slot(table)
    beats = env.ch.send_packet(**scenario.packet(0, plain, 0))
    send_symbol(env, scenario, table, 0, 0)
    status = []
    taken = await env.ch.wait_taken(beats[PLAIN_TRIGGER_BEAT])
    cocotb.start_soon(poll_status(env, taken + 1, taken + 24, status))
    strobe = await strobe_after(env, beats[PLAIN_TRIGGER_BEAT])
    await wait_drained(env)

    due = strobe + COMMIT_DUE["strobe"]
    commit = commit_window(env, due, errors)
    board, counters, records = await finish(env, errors)
    taken = [b.cycle for b in beats]
    written = sum(1 for cycle in taken if cycle < due) // spec.SLV_NUM_ANT
    cocotb.log.info("measured: slot strobe in cycle %d, commit due in cycle %d, commit in cycle %s, channel beats "
                    "taken in cycles %s around it, %d tiles written before it", strobe, due, commit,
                    [c for c in taken if due - 3 <= c <= due + 3], written)

    # the commit and symbol 0 keep the timing of a commit without a covariance packet, never deferred
    if commit != due:
        errors.append(f"commit in cycle {commit}, expected exactly the due cycle {due}")
    else:
        errors += status_errors(status, strobe, commit)
    if due - 1 not in taken or due + 1 not in taken or due in taken:
        errors.append(f"the packet should be taken in cycles {due - 1} and {due + 1} but not {due}: "
                      f"{[c for c in taken if due - 3 <= c <= due + 3]}")

    erased = sorted(t.tile - plain.tiles()[0] for t in tiles_of(board, plain.rnti) if t.erase)
    if erased != list(range(written, len(plain.tiles()))):
        errors.append(f"erased tiles {erased}, expected every tile from {written} on")
    check_counters(counters, {"LATE_CHAN": 1, "ERASED_TILE": len(plain.tiles()) - written, "IRC_MISMATCH": 0,
                              "COV_MISPLACED": 0}, errors)
    late_chan = [r for r in records if r.kind == spec.SLV_LOG_LATE_CHAN]
    if [(r.alloc, r.slot) for r in late_chan] != [(0, 0)]:
        errors.append(f"late-channel records {late_chan}, expected one for allocation 0 of slot 0")
    report(errors)


async def deferred_commit(dut, seed, release_before_end):
    """Slot 1's strobe while symbol 13 of slot 0 is in progress, and an IRC packet for slot 1 let go
    `release_before_end` RE beats before that symbol ends, which makes the commit due."""
    env, scenario = await start_env(dut, seed)
    old = Allocation(0x7E0, 0, 2, layers=2, mod=QAM16)
    whitened = Allocation(0x7E1, 30, 4, layers=2, mod=QAM16, irc=True)
    plain = Allocation(0x7E2, 50, 2, layers=4, mod=QPSK)
    table = [whitened, plain]
    last = spec.SLV_NUM_SC - 1
    errors = []

    # slot 0 with all its strobes, then its symbol 13 alone
    await env.apb.program_slot([old])
    env.ch.send_packet(**scenario.packet(0, old, 0))
    await env.ch.wait_idle(40000)
    env.re.pacing.hold = True
    first = env.clock.cycle() + 10
    for symbol in range(spec.SYMBOLS_PER_SLOT):
        env.timer.schedule(first + STROBE_SPACING * symbol, slot=symbol == 0)
    send_symbol(env, scenario, [old], 0, 13)
    await env.clock.wait_cycle(first + 1)
    env.re.pacing.hold = False

    # slot 1's table and plain packet, its IRC packet held back, and its symbol 0 behind symbol 13
    await env.apb.program_slot(table)
    env.ch.send_packet(**scenario.packet(1, plain, 1))
    await env.ch.wait_idle(40000)
    env.ch.pacing.hold = True
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 1))
    env.ch.send_packet(**scenario.packet(1, plain, 2))
    send_symbol(env, scenario, table, 1, 0)
    taken = await wait_re_taken(env, 13, STROBE_IN_SYMBOL13)
    strobe = taken + STROBE_AFTER_TRIGGER
    env.timer.schedule(strobe, slot=True)
    status = []
    cocotb.start_soon(poll_status(env, strobe - 2, strobe + 12, status))
    release = await wait_re_taken(env, 13, last - release_before_end)
    env.ch.pacing.hold = False
    end = await wait_re_taken(env, 13, last)
    cocotb.start_soon(poll_status(env, end - 2, end + commit_hold_max() + 12, status))
    await wait_drained(env)

    due = end + COMMIT_DUE["symbol end"]
    commit = commit_window(env, due, errors, symbol0_after=end)
    whole, partial, after = split_prbs(beats, due)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: slot strobe in cycle %d, IRC packet let go in cycle %d, symbol 13 ended in cycle %d, "
                    "commit due in cycle %d, commit in cycle %s (held %s cycles), PRBs taken whole %s, in part %s, "
                    "after %s", strobe, release, end, due, commit, None if commit is None else commit - due, whole,
                    partial, after)
    cocotb.log.info("measured: counters %s, STATUS reads %s", counters, [(c, hex(w)) for c, w in status])

    # the model takes the commit as due at the end of symbol 13 and keeps the partly taken PRB out
    swap = board.model.swaps[-1] if board.model.swaps else None
    abandoned = None if not partial else whitened.start_prb + partial[0]
    if swap is None or (swap.cycle, swap.kind, swap.abandoned) != (due, "symbol end", abandoned):
        errors.append(f"the model's last swap {swap} is not the commit due at the end of symbol 13 in cycle {due} "
                      f"abandoning PRB {abandoned}")
    if commit is not None:
        errors += status_errors(status, strobe, commit)

    # slot 0's symbol 13 and slot 1's plain allocation detected, the IRC PRBs whitened only when whole
    if any(t.erase for t in tiles_of(board, old.rnti)) or any(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("a plain allocation has erased tiles")
    check_prbs(board, whitened, whole, errors)
    lost = spec.SLV_TILES_PER_PRB * (whitened.prb_count - len(whole))
    check_counters(counters, {"LATE_CHAN": 1, "ERASED_TILE": lost, "IRC_MISMATCH": lost,
                              "COV_MISPLACED": len(partial), "SYM_SEQ": 1, "SLOT_SKIPPED": 0}, errors)
    late_input = [(r.cause, r.symbol, r.slot) for r in records if r.kind == spec.SLV_LOG_LATE_INPUT]
    if late_input != [(1, 13, 0)]:
        errors.append(f"late-input records (cause, symbol, slot) {late_input}, expected one of cause 1 for the slot "
                      "strobe in symbol 13 of slot 0")
    return errors, commit, due, whole, partial


@cocotb.test()
async def irc_hold_deferred_commit_held(dut):
    errors, commit, due, whole, partial = await deferred_commit(dut, SEED_DEFERRED_HELD, RELEASE_HELD)
    # the covariance unit may take the next PRB's pair while it whitens PRB 0, and that PRB is then abandoned
    if whole != [0] or partial not in ([], [1]):
        errors.append(f"PRB 0 alone should be whole at the due cycle, whole {whole}, in part {partial}")
    if commit is not None and commit == due:
        errors.append(f"the commit was not held (due and taken in cycle {due}), so the case was missed")
    report(errors)


@cocotb.test()
async def irc_hold_deferred_commit_abandoned(dut):
    errors, commit, due, whole, partial = await deferred_commit(dut, SEED_DEFERRED_ABANDONED, RELEASE_ABANDONED)
    if whole or partial != [0]:
        errors.append(f"PRB 0 should be taken in part at the due cycle, whole {whole}, in part {partial}")
    if commit is not None and commit != due:
        errors.append(f"commit in cycle {commit}, expected the due cycle {due} with no whole PRB inside")
    report(errors)


@cocotb.test()
async def irc_hold_waiting_symbol0(dut):
    env, scenario = await bring_up(dut, SEED_WAITING_SYMBOL0)
    old = Allocation(0x7F4, 0, 2, layers=2, mod=QAM16)
    whitened = Allocation(0x7F5, 30, 2, layers=2, mod=QAM16, irc=True)
    errors = []

    # slot 0 detected in symbol 0 alone, so its symbol 13 never ends
    await env.apb.program_slot([old])
    env.ch.send_packet(**scenario.packet(0, old, 0))
    await env.ch.wait_idle(40000)
    send_symbol(env, scenario, [old], 0, 0)
    first = env.clock.cycle() + 10
    env.timer.schedule(first, slot=True)
    env.re.pacing.open_cycle = first + 1
    env.re.pacing.hold = False
    await env.re.wait_idle(40000)

    # slot 1's strobe after its IRC packet with its symbol 0 waiting, and a late packet offered from the due cycle
    await env.apb.program_slot([whitened])
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 1))
    env.re.pacing.hold = True
    send_symbol(env, scenario, [whitened], 1, 0)
    status = []
    taken = await env.ch.wait_taken(beats[-1])
    cocotb.start_soon(poll_status(env, taken + 1, taken + commit_hold_max() + 12, status))
    strobe = await strobe_after(env, beats[-1])
    due = strobe + COMMIT_DUE["strobe"]
    env.ch.pacing.open_cycle = due
    late_packet = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 0, covariance=other_covariance))
    await wait_drained(env)

    commit = commit_window(env, due, errors, symbol0_after=strobe)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: slot strobe in cycle %d, commit due in cycle %d, commit in cycle %s (held %s cycles), "
                    "first beat of the late packet in cycle %s", strobe, due, commit,
                    None if commit is None else commit - due, late_packet[0].cycle)
    cocotb.log.info("measured: counters %s, STATUS reads %s", counters, [(c, hex(w)) for c, w in status])

    # the model takes the commit as due for the waiting symbol 0 from the cycle after the capture
    swaps = [(swap.kind, swap.cycle, swap.commit) for swap in board.model.swaps]
    if swaps[-1:] != [("waiting", due, commit)]:
        errors.append(f"model swaps {swaps}, expected the last one for the waiting symbol 0 due in cycle {due}")
    if commit is not None and commit == due:
        errors.append(f"the commit was not held (due and taken in cycle {due}), so the case was missed")
    if commit is not None:
        errors += status_errors(status, strobe, commit)
        if late_packet[0].cycle != commit + 1:
            errors.append(f"first beat of the late packet taken in cycle {late_packet[0].cycle}, expected "
                          f"{commit + 1}, the cycle after the commit")
    check_prbs(board, whitened, range(whitened.prb_count), errors, slot=1)
    if any(t.erase for t in tiles_of(board, old.rnti)):
        errors.append("slot 0's plain allocation has erased tiles")
    check_counters(counters, {"LATE_CHAN": 1, "ERASED_TILE": 0, "IRC_MISMATCH": 0, "COV_MISPLACED": 0}, errors)
    report(errors)


@cocotb.test()
async def irc_hold_second_slot_strobe(dut):
    env, scenario = await bring_up(dut, SEED_SECOND_STROBE)
    whitened = Allocation(0x7F0, 30, 1, layers=3, mod=QAM64, irc=True)
    plain = Allocation(0x7F1, 50, 2, layers=2, mod=QAM16)
    errors = []

    # a one-PRB IRC packet whose commit is held, the table armed again, and a second slot strobe in the hold
    beats, strobe, due, second = await held_commit_second_strobe(env, scenario, whitened, plain)
    await env.apb.write_reg("ARM", 1)
    status = []
    cocotb.start_soon(poll_status(env, env.clock.cycle() + 4, second + 12, status))
    await wait_drained(env)

    commit = env.watch.first_after(due)
    first = first_re(env)
    whole, partial, _ = split_prbs(beats, due)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: slot strobes in cycles %d and %d, first due cycle %d, commit in cycle %s, symbol 0 "
                    "taken in cycle %s, PRBs whole %s", strobe, second, due, commit, first, whole)
    cocotb.log.info("measured: counters %s, STATUS reads %s", counters, [(c, hex(w)) for c, w in status])

    # the retag of the replacing capture leaves no PRB for the write bank, so the hold ends and the newer
    # table is committed as soon as it is due, within the bound counted from the first due cycle
    if whole != [0] or partial:
        errors.append(f"the PRB should be whole at the due cycle, whole {whole}, in part {partial}")
    expected_commit = second + COMMIT_DUE["strobe"]
    if commit != expected_commit:
        errors.append(f"commit in cycle {commit}, expected {expected_commit}, the second cycle after the second strobe")
    if first is None or commit is None or first != commit + 1:
        errors.append(f"symbol 0 taken in cycle {first}, expected the cycle after the commit {commit}")
    if commit is not None and commit - due > commit_hold_max():
        errors.append(f"commit {commit - due} cycles after the first due cycle, above the bound")
    if len(env.watch.commits) != 1:
        errors.append(f"commits seen in cycles {env.watch.commits}, expected exactly one")
    swaps = [(s.cycle, s.slot, s.commit) for s in board.model.swaps]
    if swaps != [(expected_commit, 1, commit)]:
        errors.append(f"the model's swaps {swaps}, expected one for slot 1 due in cycle {expected_commit}")
    if commit is not None:
        errors += status_errors(status, strobe, commit)
        for cycle, word in status:
            want = 0 if cycle <= second + 1 else 1
            if (word >> spec.SLV_ST_PEND_SLOT_LSB) & 0xFF != want:
                errors.append(f"STATUS read in cycle {cycle} names pending slot {(word >> 16) & 0xFF}, expected {want}")
                break

    # slot 1 is detected with the cleared bank: every tile erased, the IRC ones as mismatches
    if {t.slot for t in board.model.tiles} != {1}:
        errors.append(f"tiles of slots {sorted({t.slot for t in board.model.tiles})}, expected slot 1 alone")
    check_prbs(board, whitened, [], errors)
    if not all(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("the plain allocation has tiles that were not erased after the retag")
    check_counters(counters, {"SLOT_SKIPPED": 1, "LATE_CHAN": 0, "ERASED_TILE": 3 + 6, "IRC_MISMATCH": 3,
                              "COV_MISPLACED": 0}, errors)
    skipped = [(r.kind, r.slot) for r in records if r.kind == spec.SLV_LOG_SLOT_SKIPPED]
    if skipped != [(spec.SLV_LOG_SLOT_SKIPPED, 0)]:
        errors.append(f"skipped-slot records {skipped}, expected one for slot 0")
    report(errors)


@cocotb.test()
async def irc_hold_statistics_page(dut):
    env, scenario = await bring_up(dut, SEED_PAGE_AFTER_HOLD)
    measured = Allocation(0x7F8, 0, 2, layers=2, mod=QAM16)
    whitened = Allocation(0x7F9, 30, 1, layers=2, mod=QAM16, irc=True)
    errors = []

    # slot 0 with one plain allocation detected in symbol 13, which ends the slot before the next strobe
    await env.apb.program_slot([measured])
    env.ch.send_packet(**scenario.packet(0, measured, 0))
    await env.ch.wait_idle(40000)
    send_symbol(env, scenario, [measured], 0, 13)
    first = env.clock.cycle() + 10
    for symbol in range(spec.SYMBOLS_PER_SLOT):
        env.timer.schedule(first + STROBE_SPACING * symbol, slot=symbol == 0)
    env.re.pacing.open_cycle = first + 1
    env.re.pacing.hold = False
    await env.re.wait_idle(40000)

    # slot 1's strobe right after its IRC packet, so that the commit ending slot 0 is held
    await env.apb.program_slot([whitened])
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 1))
    env.re.pacing.hold = True
    send_symbol(env, scenario, [whitened], 1, 0)
    strobe = await strobe_after(env, beats[-1])
    due = strobe + COMMIT_DUE["strobe"]
    await wait_until(env, lambda: env.watch.first_after(due) is not None, commit_hold_max() + 8, "the commit")
    commit = env.watch.first_after(due)

    # STATS_STATUS where an unheld commit would place the page, in the placement cycle and after it
    place = commit + PAGE_DELAY
    for cycle in sorted({due + PAGE_DELAY, place, place + 3}):
        await access_at(env, cycle, False, spec.SLV_REG_STATS_STATUS)
    await read_page(env, 1)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    commit_window(env, due, errors, symbol0_after=strobe)

    board, counters, records = await finish(env, errors)
    model = stats_model_of(board, env)
    log_pages(model)
    _, read_errors = compare_reads(model, env)
    errors += read_errors
    pages = [(page.slot, page.commit, page.place) for page in model.published]
    cocotb.log.info("measured: slot strobe in cycle %d, commit due in cycle %d, commit in cycle %d (held %d cycles), "
                    "model pages %s", strobe, due, commit, commit - due, pages)
    if commit - due < 3:
        errors.append(f"the commit was held only {commit - due} cycles, too few to tell the page's cycle apart")
    swaps = [(swap.kind, swap.cycle) for swap in board.model.swaps]
    if swaps[-1:] != [("strobe", due)]:
        errors.append(f"model swaps {swaps}, expected the last one due at the strobe in cycle {due}")
    if pages != [(0, commit, place)]:
        errors.append(f"model pages {pages}, expected the page of slot 0 committed in cycle {commit} and placed in "
                      f"cycle {place}")
    check_prbs(board, whitened, [0], errors, slot=1)
    report(errors)


@cocotb.test()
async def irc_retag_with_whole_prb_inside(dut):
    env, scenario = await bring_up(dut, SEED_RETAG_WHOLE_PRB)
    whitened = Allocation(0x7FA, 20, 4, layers=2, mod=QAM16, irc=True)
    plain = Allocation(0x7FB, 40, 2, layers=4, mod=QPSK)
    table = [whitened, plain]
    errors = []

    # a SLOT_NEXT load of another number right after a PRB of the IRC packet is taken whole
    await env.apb.program_slot(table)
    env.ch.send_packet(**scenario.packet(1, plain, 0))
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 0))
    whole = await env.ch.wait_taken(irc_prb_sections(beats)[RETAG_PRB][-1])
    load = (await env.apb.write_reg("SLOT_NEXT", RETAG_SLOT)).cycle + 1

    # one PRB written again for the new number, then the slot strobe with symbol 0 waiting
    again = replace(whitened, start_prb=whitened.start_prb + REWRITTEN_PRB, prb_count=1)
    env.ch.send_irc_packet(**scenario.irc_packet(0, again, RETAG_SLOT))
    await env.ch.wait_idle(40000)
    send_symbol(env, scenario, table, RETAG_SLOT, 0)
    strobe = env.clock.cycle() + 10
    env.timer.schedule(strobe, slot=True)
    env.re.pacing.open_cycle = strobe + 1
    env.re.pacing.hold = False
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    commit = commit_window(env, strobe + COMMIT_DUE["strobe"], errors)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: PRB %d whole in cycle %d, SLOT_NEXT load in cycle %d, commit in cycle %s, counters %s",
                    RETAG_PRB, whole, load, commit, counters)

    # the retag must meet the PRB inside the covariance unit, which whitens it for about 49 cycles
    if load - whole > RETAG_REACH:
        errors.append(f"SLOT_NEXT loaded {load - whole} cycles after the PRB was whole, too late for the case")

    # after the retag neither store holds an entry of the write bank until it is written again
    if {t.slot for t in board.model.tiles} != {RETAG_SLOT}:
        errors.append(f"tiles of slots {sorted({t.slot for t in board.model.tiles})}, expected slot {RETAG_SLOT}")
    check_prbs(board, whitened, [REWRITTEN_PRB], errors)
    if not all(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("the plain allocation has tiles that were not erased after the retag")
    # a pair of the next PRB taken before the retag leaves the unit as a dropped PRB when the new packet starts
    lost = spec.SLV_TILES_PER_PRB * (whitened.prb_count - 1)
    cut = int(any(b.cycle < load for b in irc_prb_sections(beats)[RETAG_PRB + 1]))
    check_counters(counters, {"LATE_CHAN": 1, "ERASED_TILE": lost + 6, "IRC_MISMATCH": lost, "COV_MISPLACED": cut},
                   errors)
    report(errors)


@cocotb.test()
async def irc_hold_abandon_rest_written(dut):
    env, scenario = await bring_up(dut, SEED_ABANDON_REST_WRITTEN)
    long = Allocation(0x7FC, 10, 6, layers=2, mod=QAM16, irc=True)
    plain = Allocation(0x7FD, 40, 2, layers=4, mod=QPSK)
    table = [long, plain]
    errors = []

    # the strobe cuts a PRB of the long packet, and SLOT_NEXT is loaded in the capture cycle with the pending
    # slot's number, so the rest of the packet carries the tag of the new write bank and is written after the commit
    await env.apb.program_slot(table)
    env.ch.send_packet(**scenario.packet(1, plain, 0))
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, long, 0))
    send_symbol(env, scenario, table, 0, 0)
    taken = await env.ch.wait_taken(irc_prb_sections(beats)[REST_WRITTEN_PRB][0])
    strobe = taken + LOAD_LEAD
    env.timer.schedule(strobe, slot=True)
    env.re.pacing.open_cycle = strobe + 1
    env.re.pacing.hold = False
    load = (await access_at(env, strobe, True, spec.SLV_REG_SLOT_NEXT, 0)).cycle + 1
    await env.ch.wait_idle(40000)
    await env.re.wait_idle(40000)

    # the same table armed again and detected with the bank that the rest of the packet was written to
    await env.apb.write_reg("ARM", 1)
    await env.wait_llr_idle()
    env.re.pacing.hold = True
    send_symbol(env, scenario, table, 0, 0)
    second = env.clock.cycle() + 10
    env.timer.schedule(second, slot=True)
    env.re.pacing.open_cycle = second + 1
    env.re.pacing.hold = False
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    due = strobe + COMMIT_DUE["strobe"]
    commit = commit_window(env, due, errors)
    whole, partial, after = split_prbs(beats, due)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: slot strobes in cycles %d and %d, SLOT_NEXT load in cycle %d, commit due in cycle %d, "
                    "commits seen in cycles %s, PRBs taken whole %s, in part %s, after %s", strobe, second, load, due,
                    env.watch.commits, whole, partial, after)
    cocotb.log.info("measured: counters %s, model swaps %s", counters,
                    [(s.cycle, s.commit, s.slot, s.abandoned, s.written) for s in board.model.swaps])

    if partial != [REST_WRITTEN_PRB]:
        errors.append(f"PRB {REST_WRITTEN_PRB} should be the one taken in part at the due cycle, found {partial}")
    if load != strobe + 1:
        errors.append(f"SLOT_NEXT loaded in cycle {load}, expected the capture cycle {strobe + 1}")

    # the first table sees the PRBs taken whole, the second the PRBs after the abandoned one
    slots = [swap.slot for swap in board.model.swaps]
    if slots != [0, 0]:
        errors.append(f"model swaps for slots {slots}, expected two for slot 0")
    first_table = [t for t in tiles_of(board, long.rnti) if t.issue_cycle is not None and t.issue_cycle < second]
    second_table = [t for t in tiles_of(board, long.rnti) if t.issue_cycle is not None and t.issue_cycle > second]
    for label, tiles, want in (("first", first_table, set(whole)), ("second", second_table, set(after))):
        got = {t.tile // spec.SLV_TILES_PER_PRB - long.start_prb for t in tiles if not t.erase and t.irc}
        if got != want:
            errors.append(f"{label} slot 0 table: PRBs whitened {sorted(got)}, expected {sorted(want)}")
    lost = spec.SLV_TILES_PER_PRB * (2 * long.prb_count - len(whole) - len(after))
    check_counters(counters, {"LATE_CHAN": 0, "IRC_MISMATCH": lost, "COV_MISPLACED": 1, "SLOT_SKIPPED": 0},
                   errors)
    report(errors)


@cocotb.test()
async def irc_hold_second_strobe_same_number(dut):
    env, scenario = await bring_up(dut, SEED_SECOND_STROBE_SAME_NUMBER)
    whitened = Allocation(0x7F6, 30, 1, layers=3, mod=QAM64, irc=True)
    plain = Allocation(0x7F7, 50, 2, layers=2, mod=QAM16)
    errors = []

    # a held commit, SLOT_NEXT loaded with the pending slot's number, the table armed again and a second slot
    # strobe in the hold, whose capture retags the write bank with the same number
    beats, strobe, due, second = await held_commit_second_strobe(env, scenario, whitened, plain)
    load = (await env.apb.write_reg("SLOT_NEXT", 0)).cycle + 1
    await env.apb.write_reg("ARM", 1)
    status = []
    cocotb.start_soon(poll_status(env, env.clock.cycle() + 4, second + 12, status))
    await wait_drained(env)

    commit = env.watch.first_after(due)
    first = first_re(env)
    whole, partial, _ = split_prbs(beats, due)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: slot strobes in cycles %d and %d, SLOT_NEXT load in cycle %d, first due cycle %d, "
                    "commit in cycle %s, symbol 0 taken in cycle %s, PRBs whole %s", strobe, second, load, due, commit,
                    first, whole)
    cocotb.log.info("measured: counters %s, STATUS reads %s", counters, [(c, hex(w)) for c, w in status])

    if whole != [0] or partial:
        errors.append(f"the PRB should be whole at the due cycle, whole {whole}, in part {partial}")
    if load >= second:
        errors.append(f"SLOT_NEXT loaded in cycle {load}, not before the second strobe in cycle {second}")

    # the retag ends the whole PRB's claim on the write bank, so the hold ends and the newer table is committed
    # in the cycle after its capture
    expected_commit = second + COMMIT_DUE["strobe"]
    if commit != expected_commit:
        errors.append(f"commit in cycle {commit}, expected {expected_commit}, the second cycle after the second strobe")
    if first is None or commit is None or first != commit + 1:
        errors.append(f"symbol 0 taken in cycle {first}, expected the cycle after the commit {commit}")
    if len(env.watch.commits) != 1:
        errors.append(f"commits seen in cycles {env.watch.commits}, expected exactly one")
    swaps = [(s.cycle, s.slot, s.commit) for s in board.model.swaps]
    if swaps != [(expected_commit, 0, commit)]:
        errors.append(f"the model's swaps {swaps}, expected one for slot 0 due in cycle {expected_commit}")
    if commit is not None:
        errors += status_errors(status, strobe, commit)

    # the held PRB is not written, so the replacing table finds neither its tiles nor its entry
    if {t.slot for t in board.model.tiles} != {0}:
        errors.append(f"tiles of slots {sorted({t.slot for t in board.model.tiles})}, expected slot 0 alone")
    check_prbs(board, whitened, [], errors)
    if not all(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("the plain allocation has tiles that were not erased after the retag")
    check_counters(counters, {"SLOT_SKIPPED": 1, "LATE_CHAN": 0, "ERASED_TILE": 3 + 6, "IRC_MISMATCH": 3,
                              "COV_MISPLACED": 0}, errors)
    skipped = [(r.kind, r.slot) for r in records if r.kind == spec.SLV_LOG_SLOT_SKIPPED]
    if skipped != [(spec.SLV_LOG_SLOT_SKIPPED, 0)]:
        errors.append(f"skipped-slot records {skipped}, expected one for slot 0")
    report(errors)


@cocotb.test()
async def irc_hold_second_strobe_late_packet(dut):
    env, scenario = await bring_up(dut, SEED_SECOND_STROBE_LATE_PACKET)
    whitened = Allocation(0x7EC, 30, 1, layers=3, mod=QAM64, irc=True)
    plain = Allocation(0x7ED, 50, 2, layers=2, mod=QAM16)
    errors = []

    # a second slot strobe in the hold, and a late IRC packet offered from the first due cycle on. The admission
    # drops its beats ahead of the covariance unit, so its first handshake shows the first cycle with channel
    # TREADY high, while a plain packet would wait for the held PRB to leave the unit
    beats, strobe, due, second = await held_commit_second_strobe(env, scenario, whitened, plain)
    env.ch.pacing.open_cycle = due
    late_packet = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, LATE_SLOT, covariance=other_covariance))
    await env.apb.write_reg("ARM", 1)
    await wait_drained(env)

    commit = env.watch.first_after(due)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: slot strobes in cycles %d and %d, first due cycle %d, commit in cycle %s, first beat "
                    "of the late packet in cycle %s", strobe, second, due, commit, late_packet[0].cycle)

    # no beat from the first due cycle up to and including the commit, which follows the capture
    expected_commit = second + COMMIT_DUE["strobe"]
    if commit != expected_commit:
        errors.append(f"commit in cycle {commit}, expected {expected_commit}, the second cycle after the second strobe")
    if late_packet[0].cycle != expected_commit + 1:
        errors.append(f"first beat of the late packet taken in cycle {late_packet[0].cycle}, expected "
                      f"{expected_commit + 1}, the cycle after the commit")
    check_counters(counters, {"SLOT_SKIPPED": 1, "LATE_CHAN": 1, "IRC_MISMATCH": 3, "COV_MISPLACED": 0}, errors)
    report(errors)


@cocotb.test()
async def irc_hold_longest(dut):
    env, scenario = await bring_up(dut, SEED_LONGEST_HOLD)
    whitened = Allocation(0x7EE, 60, 1, layers=4, mod=QAM16, irc=True)
    errors = []

    # a one-PRB packet taken back to back, with the slot strobe placed so that its last tile beat falls in the
    # capture cycle
    await env.apb.program_slot([whitened])
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 0))
    send_symbol(env, scenario, [whitened], 0, 0)
    first = await env.ch.wait_taken(beats[0])
    strobe = first + len(beats) - 2
    env.timer.schedule(strobe, slot=True)
    env.re.pacing.open_cycle = strobe + 1
    env.re.pacing.hold = False
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    due = strobe + COMMIT_DUE["strobe"]
    commit = commit_window(env, due, errors)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: first beat in cycle %d, last beat in cycle %d, slot strobe in cycle %d, commit due in "
                    "cycle %d, commit in cycle %s (held %s cycles)", first, beats[-1].cycle, strobe, due, commit,
                    None if commit is None else commit - due)

    if beats[-1].cycle != strobe + 1:
        errors.append(f"last tile beat taken in cycle {beats[-1].cycle}, not in the capture cycle {strobe + 1}, "
                      "so the case was missed")
    elif commit is not None and commit - due != LONGEST_HOLD:
        errors.append(f"commit held {commit - due} cycles, the channel store chapter states {LONGEST_HOLD} for "
                      "this case")
    check_prbs(board, whitened, [0], errors)
    check_counters(counters, {"LATE_CHAN": 0, "ERASED_TILE": 0, "IRC_MISMATCH": 0, "COV_MISPLACED": 0}, errors)
    report(errors)


@cocotb.test()
async def irc_hold_prb_past_band(dut):
    env, scenario = await bring_up(dut, SEED_PAST_LAST_PRB)
    top = Allocation(0x7EF, spec.SLV_NUM_PRB - 3, 3, layers=2, mod=QAM16, irc=True)
    past = replace(top, start_prb=spec.SLV_NUM_PRB, prb_count=1)
    errors = []

    # a good PRB named past the band is taken whole right before the strobe, and must not hold the commit
    await env.apb.program_slot([top])
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, past, 0))
    send_symbol(env, scenario, [top], 0, 0)
    strobe = await strobe_after(env, beats[-1])
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    due = strobe + COMMIT_DUE["strobe"]
    commit = commit_window(env, due, errors)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: last beat in cycle %d, slot strobe in cycle %d, commit due in cycle %d, commit in "
                    "cycle %s", beats[-1].cycle, strobe, due, commit)

    if commit != due:
        errors.append(f"commit in cycle {commit}, expected the due cycle {due}, since PRB {spec.SLV_NUM_PRB} is not "
                      "written")
    check_prbs(board, top, [], errors)
    lost = spec.SLV_TILES_PER_PRB * top.prb_count
    check_counters(counters, {"LATE_CHAN": 0, "ERASED_TILE": lost, "IRC_MISMATCH": lost, "COV_MISPLACED": 0}, errors)
    report(errors)


async def replacing_capture_during_symbol13(dut, seed, place_strobe):
    """Slot 1's table captured during symbol 13 of slot 0, SLOT_NEXT loaded with 1, and a replacing slot strobe
    placed by `place_strobe(env, beats)` while slot 1's IRC packet is taken; returns what the checks need."""
    env, scenario = await start_env(dut, seed)
    old = Allocation(0x7E8, 0, 2, layers=2, mod=QAM16)
    whitened = Allocation(0x7E9, 30, 4, layers=2, mod=QAM16, irc=True)
    errors = []

    # slot 0 with all its strobes, then its symbol 13 alone, which keeps slot 1's commit deferred without a hold
    await env.apb.program_slot([old])
    env.ch.send_packet(**scenario.packet(0, old, 0))
    await env.ch.wait_idle(40000)
    env.re.pacing.hold = True
    first = env.clock.cycle() + 10
    for symbol in range(spec.SYMBOLS_PER_SLOT):
        env.timer.schedule(first + STROBE_SPACING * symbol, slot=symbol == 0)
    send_symbol(env, scenario, [old], 0, 13)
    await env.clock.wait_cycle(first + 1)
    env.re.pacing.hold = False

    # slot 1's table captured during symbol 13, SLOT_NEXT loaded with 1 and the table armed again
    await env.apb.program_slot([whitened])
    env.ch.pacing.hold = True
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 1))
    send_symbol(env, scenario, [whitened], 1, 0)
    taken = await wait_re_taken(env, 13, STROBE_EARLY_IN_SYMBOL13)
    strobe = taken + STROBE_AFTER_TRIGGER
    env.timer.schedule(strobe, slot=True)
    await env.clock.wait_cycle(strobe)
    load = (await env.apb.write_reg("SLOT_NEXT", 1)).cycle + 1
    await env.apb.write_reg("ARM", 1)

    # the IRC packet let go, and a replacing capture with the same number while it is taken
    env.ch.pacing.hold = False
    second = await place_strobe(env, beats)
    env.timer.schedule(second, slot=True)
    await env.ch.wait_idle(40000)
    end = await wait_re_taken(env, 13, spec.SLV_NUM_SC - 1)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    due = end + COMMIT_DUE["symbol end"]
    commit = commit_window(env, due, errors, symbol0_after=end)
    before, cut, after = split_prbs(beats, second + 1)
    board, counters, records = await finish(env, errors)
    cocotb.log.info("measured: slot strobes in cycles %d and %d, SLOT_NEXT load in cycle %d, symbol 13 ended in "
                    "cycle %d, commit in cycle %s, PRBs taken whole before the capture %s, in part %s, after %s",
                    strobe, second, load, end, commit, before, cut, after)
    cocotb.log.info("measured: counters %s, model swaps %s", counters,
                    [(s.cycle, s.commit, s.slot, s.abandoned, s.written) for s in board.model.swaps])

    if load >= second or end <= second:
        errors.append(f"SLOT_NEXT loaded in cycle {load} and symbol 13 ended in cycle {end}, but the replacing "
                      f"strobe came in cycle {second}, so the case was missed")
    return env, errors, board, counters, whitened, beats, second, (before, cut, after)


@cocotb.test()
async def irc_retag_same_number_splits_prb(dut):
    async def in_split_prb(env, beats):
        return await env.ch.wait_taken(irc_prb_sections(beats)[SPLIT_PRB][0]) + SPLIT_AFTER

    env, errors, board, counters, whitened, beats, second, prbs = await replacing_capture_during_symbol13(
        dut, SEED_RETAG_SPLITS_PRB, in_split_prb)
    before, cut, after = prbs
    if cut != [SPLIT_PRB]:
        errors.append(f"PRB {SPLIT_PRB} should be split by the replacing capture, found {cut}")

    # the retag keeps the PRBs taken before it and the split one from being written, and the later ones are
    check_prbs(board, whitened, after, errors, slot=1)
    lost = spec.SLV_TILES_PER_PRB * (len(before) + len(cut))
    check_counters(counters, {"SLOT_SKIPPED": 1, "LATE_CHAN": 0, "ERASED_TILE": lost, "IRC_MISMATCH": lost,
                              "COV_MISPLACED": 1}, errors)
    report(errors)


@cocotb.test()
async def irc_retag_same_number_at_prb_start(dut):
    async def before_next_prb(env, beats):
        first = await env.ch.wait_taken(beats[0])
        return first + IRC_PRB_BEATS - 1

    env, errors, board, counters, whitened, beats, second, prbs = await replacing_capture_during_symbol13(
        dut, SEED_RETAG_AT_PRB_START, before_next_prb)
    # the packet's beats back to back but for the capture cycle, which ends with the retag and takes no beat
    taken = [b.cycle for b in beats[:IRC_PRB_BEATS + spec.SLV_COV_BEATS]]
    cocotb.log.info("measured: beats of the packet taken in cycles %s", taken)
    expected = [c for c in range(taken[0], taken[0] + len(taken) + 1) if c != second + 1]
    if taken != expected:
        errors.append(f"beats taken in cycles {taken}, expected {expected}, back to back but for the capture cycle "
                      f"{second + 1}")

    # PRB 0 ends in the strobe cycle, so PRB 1's beats all follow the retag and it is written
    check_prbs(board, whitened, range(SPLIT_PRB, whitened.prb_count), errors, slot=1)
    lost = spec.SLV_TILES_PER_PRB * SPLIT_PRB
    check_counters(counters, {"SLOT_SKIPPED": 1, "LATE_CHAN": 0, "ERASED_TILE": lost, "IRC_MISMATCH": lost,
                              "COV_MISPLACED": 0}, errors)
    report(errors)


def run(testcase, seed):
    run_top("test_top_irc_hold", Path(__file__).parent, testcase, seed)


def test_irc_hold_strobe_mid_packet():
    run("irc_hold_strobe_mid_packet", SEED_STROBE_MID_PACKET)


def test_irc_hold_strobe_after_prb():
    run("irc_hold_strobe_after_prb", SEED_STROBE_AFTER_PRB)


def test_irc_hold_strobe_after_last_beat():
    run("irc_hold_strobe_after_last_beat", SEED_STROBE_AFTER_PACKET)


def test_plain_packet_across_strobe():
    run("plain_packet_across_strobe", SEED_PLAIN_ACROSS_STROBE)


def test_irc_hold_deferred_commit_held():
    run("irc_hold_deferred_commit_held", SEED_DEFERRED_HELD)


def test_irc_hold_deferred_commit_abandoned():
    run("irc_hold_deferred_commit_abandoned", SEED_DEFERRED_ABANDONED)


def test_irc_hold_waiting_symbol0():
    run("irc_hold_waiting_symbol0", SEED_WAITING_SYMBOL0)


def test_irc_hold_second_slot_strobe():
    run("irc_hold_second_slot_strobe", SEED_SECOND_STROBE)


def test_irc_hold_statistics_page():
    run("irc_hold_statistics_page", SEED_PAGE_AFTER_HOLD)


def test_irc_retag_with_whole_prb_inside():
    run("irc_retag_with_whole_prb_inside", SEED_RETAG_WHOLE_PRB)


def test_irc_hold_abandon_rest_written():
    run("irc_hold_abandon_rest_written", SEED_ABANDON_REST_WRITTEN)


def test_irc_retag_same_number_splits_prb():
    run("irc_retag_same_number_splits_prb", SEED_RETAG_SPLITS_PRB)


def test_irc_retag_same_number_at_prb_start():
    run("irc_retag_same_number_at_prb_start", SEED_RETAG_AT_PRB_START)


def test_irc_hold_prb_past_band():
    run("irc_hold_prb_past_band", SEED_PAST_LAST_PRB)


def test_irc_hold_longest():
    run("irc_hold_longest", SEED_LONGEST_HOLD)


def test_irc_hold_second_strobe_late_packet():
    run("irc_hold_second_strobe_late_packet", SEED_SECOND_STROBE_LATE_PACKET)


def test_irc_hold_second_strobe_same_number():
    run("irc_hold_second_strobe_same_number", SEED_SECOND_STROBE_SAME_NUMBER)


# the top model's commit hold alone, on hand-made logs

def hold_timeline(allocs):
    from test_top_model import Timeline

    timeline = Timeline()
    timeline.program(allocs)
    return timeline


def take(timeline, beats, skip=()):
    """One beat per cycle from the timeline's next cycle, no beat in the cycles of `skip`."""
    for beat in beats:
        cycle = timeline.tick()
        while cycle in skip:
            cycle = timeline.tick()
        beat.cycle = cycle
        timeline.ch.append(beat)


def irc_packet_beats(alloc, slot):
    from tb.chan_source import ChannelSource

    return ChannelSource.make_irc_packet(SimpleNamespace(packets=0), **Scenario(SEED_STROBE_MID_PACKET).irc_packet(
        0, alloc, slot))


def plain_packet_beats(alloc_index, alloc, slot):
    from tb.chan_source import ChannelSource

    return ChannelSource.make_packet(SimpleNamespace(packets=0), **Scenario(SEED_PLAIN_ACROSS_STROBE).packet(
        alloc_index, alloc, slot))


def test_model_hold_abandons_partly_taken_prb():
    alloc = Allocation(0x7D0, 0, 4, layers=2, mod=QAM16, irc=True)
    other = Allocation(0x7D1, 10, 1, layers=1, mod=QPSK)
    timeline = hold_timeline([alloc, other])
    beats = irc_packet_beats(alloc, 0)

    # the commit becomes due after four beats of PRB 2, the last of them in the capture cycle,
    # and no beat is taken in the due cycle
    prb2 = 2 * IRC_PRB_BEATS
    take(timeline, beats[:prb2 + 3])
    strobe = timeline.strobe(slot=True)
    due = strobe + COMMIT_DUE["strobe"]
    take(timeline, beats[prb2 + 3:], skip={due})
    take(timeline, plain_packet_beats(1, other, 1))
    timeline.symbol(0)
    model, _ = timeline.run()

    assert not model.violations, model.violations
    assert [(s.cycle, s.abandoned, s.written) for s in model.swaps] == [(due, 2, (0, 1))]
    erased = sorted({t.tile // spec.SLV_TILES_PER_PRB for t in model.tiles if t.erase})
    assert erased == [2, 3, 10]
    assert all(t.irc for t in model.tiles if t.tile // spec.SLV_TILES_PER_PRB < 2)
    assert model.counters["LATE_CHAN"] == 1 and model.counters["ERASED_TILE"] == 9
    assert model.irc_counters == {"IRC_FLOOR": 0, "IRC_MISMATCH": 6, "COV_MISPLACED": 1}


def test_model_hold_late_irc_start_does_not_release_abandoned_prb():
    alloc = Allocation(0x7D2, 0, 2, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])
    beats = irc_packet_beats(alloc, 0)
    take(timeline, beats[:IRC_PRB_BEATS + 2])
    strobe = timeline.strobe(slot=True)
    timeline.tick(COMMIT_DUE["strobe"])
    take(timeline, beats[IRC_PRB_BEATS + 2:])
    take(timeline, irc_packet_beats(alloc, 0))
    model, _ = timeline.run()
    assert [s.cycle for s in model.swaps] == [strobe + COMMIT_DUE["strobe"]]
    assert model.counters["LATE_CHAN"] == 2
    assert model.irc_counters["COV_MISPLACED"] == 0


def test_model_plain_beats_around_due_cycle():
    alloc = Allocation(0x7D3, 0, 2, layers=2, mod=QAM16)
    timeline = hold_timeline([alloc])
    beats = plain_packet_beats(0, alloc, 0)

    # beats in the capture cycle are written, the tile they leave split is not
    take(timeline, beats[:9])
    strobe = timeline.strobe(slot=True)
    take(timeline, beats[9:10])
    timeline.tick()
    take(timeline, beats[10:])
    timeline.symbol(0)
    model, _ = timeline.run()
    assert beats[9].cycle == strobe + 1 and beats[10].cycle == strobe + COMMIT_DUE["strobe"] + 1
    assert not model.violations, model.violations
    assert [t.erase for t in model.tiles] == [False, False, True, True, True, True]
    assert model.counters["LATE_CHAN"] == 1

    # a beat taken in the due cycle breaks the rule
    timeline = hold_timeline([alloc])
    take(timeline, beats[:9])
    strobe = timeline.strobe(slot=True)
    take(timeline, beats[9:])
    model, _ = timeline.run()
    assert model.violations == [f"channel beat taken in cycle {strobe + 2}, in which the commit is due"]


def run_with_commits(timeline, commits):
    from test_top_model import RESETS

    model = TopModel(llr_values=False)
    model.run(timeline.apb, timeline.strobes, timeline.re, timeline.ch, RESETS, commits=commits)
    return model


def held_commit(hold, late_beat):
    """A two-PRB IRC packet whose PRB 0 is whole at the strobe, the rest taken from `late_beat` cycles after due."""
    alloc = Allocation(0x7D4, 0, 2, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])
    beats = irc_packet_beats(alloc, 0)
    take(timeline, beats[:IRC_PRB_BEATS])
    strobe = timeline.strobe(slot=True)
    due = strobe + COMMIT_DUE["strobe"]
    timeline.cycle = due + late_beat - 1
    take(timeline, beats[IRC_PRB_BEATS:])
    timeline.cycle = due + hold + 1
    timeline.symbol(0)
    return timeline, due


def test_model_beat_inside_held_commit():
    timeline, due = held_commit(hold=10, late_beat=5)
    model = run_with_commits(timeline, [due + 10])
    assert model.violations == [f"channel beat taken in cycle {cycle}, while the commit of slot 0 was due "
                                f"(cycles {due} to {due + 10})" for cycle in range(due + 5, due + 11)]


def test_model_beat_after_held_commit():
    timeline, due = held_commit(hold=3, late_beat=5)
    model = run_with_commits(timeline, [due + 3])
    assert not model.violations, model.violations
    assert [(s.cycle, s.commit) for s in model.swaps] == [(due, due + 3)]
    assert model.stats.commits[0]["observed"] == due + 3
    model.stats.run(lane_values=False)
    assert model.stats.commits[0]["exact"] == due + 3


def test_model_commit_past_bound_or_missing():
    bound = commit_hold_max()
    timeline, due = held_commit(hold=bound + 1, late_beat=bound + 3)
    model = run_with_commits(timeline, [due + bound + 1])
    assert any("more than SLV_IRC_COMMIT_HOLD_MAX" in text for text in model.violations), model.violations
    timeline, due = held_commit(hold=3, late_beat=5)
    model = run_with_commits(timeline, [])
    assert f"no commit observed for the commit of slot 0 due in cycle {due}" in model.violations


def test_model_symbol_before_observed_commit():
    timeline, due = held_commit(hold=3, late_beat=5)
    model = run_with_commits(timeline, [due + 8])
    assert any(text.startswith("symbol 0 of slot 0 started") for text in model.violations), model.violations


def test_model_second_strobe_replaces_held_table():
    alloc = Allocation(0x7D5, 0, 1, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])
    take(timeline, irc_packet_beats(alloc, 0))
    strobe = timeline.strobe(slot=True)
    timeline.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, timeline.tick()))
    timeline.cycle = strobe + COMMIT_DUE["strobe"] + SECOND_STROBE_AFTER_DUE - 1
    second = timeline.strobe(slot=True)
    commit = second + COMMIT_DUE["strobe"]
    timeline.cycle = commit
    timeline.symbol(0)
    model = run_with_commits(timeline, [commit])
    assert not model.violations, model.violations
    assert model.counters["SLOT_SKIPPED"] == 1
    assert [(s.cycle, s.slot, s.commit) for s in model.swaps] == [(commit, 1, commit)]
    assert [(cycle, slot) for cycle, slot, _ in model.commits] == [(second, 1)]
    assert {t.slot for t in model.tiles} == {1} and all(t.erase for t in model.tiles)
    assert model.irc_counters["IRC_MISMATCH"] == 3

    # a commit seen before the second strobe keeps the first table
    model = run_with_commits(timeline, [strobe + COMMIT_DUE["strobe"] + 4, commit])
    assert model.counters["SLOT_SKIPPED"] == 0
    assert [s.slot for s in model.swaps] == [0, 1]


def test_model_slot_next_retag_clears_both_stores():
    alloc = Allocation(0x7D6, 0, 3, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])
    beats = irc_packet_beats(alloc, 0)
    take(timeline, beats[:IRC_PRB_BEATS + spec.SLV_COV_BEATS])
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, RETAG_SLOT, False, timeline.tick()))
    timeline.tick()
    take(timeline, beats[IRC_PRB_BEATS + spec.SLV_COV_BEATS:])
    take(timeline, irc_packet_beats(replace(alloc, start_prb=REWRITTEN_PRB, prb_count=1), RETAG_SLOT))
    timeline.strobe(slot=True)
    timeline.tick(COMMIT_DUE["strobe"])
    timeline.symbol(0)
    model, _ = timeline.run()
    assert not model.violations, model.violations
    assert [t.slot for t in model.tiles] == [RETAG_SLOT] * 9
    whitened = sorted({t.tile // spec.SLV_TILES_PER_PRB for t in model.tiles if t.irc and not t.erase})
    assert whitened == [REWRITTEN_PRB]
    # PRB 1's pair was taken before the retag, so the new packet's start drops it
    assert model.counters["LATE_CHAN"] == 1
    assert model.irc_counters == {"IRC_FLOOR": 0, "IRC_MISMATCH": 6, "COV_MISPLACED": 1}



def test_model_hold_second_strobe_replaces_held_table():
    alloc = Allocation(0x7D4, 0, 2, layers=2, mod=QAM16, irc=True)
    other = Allocation(0x7D5, 10, 1, layers=1, mod=QPSK)
    timeline = hold_timeline([alloc])

    # the packet's last beat just before the strobe, so that its last PRB holds the commit
    take(timeline, irc_packet_beats(alloc, 0))
    strobe = timeline.strobe(slot=True)
    due = strobe + COMMIT_DUE["strobe"]
    timeline.program([other])
    timeline.cycle = due + SECOND_STROBE_AFTER_DUE - 1
    second = timeline.strobe(slot=True)
    commit = second + COMMIT_DUE["strobe"]
    timeline.cycle = commit
    timeline.symbol(0)
    model = run_with_commits(timeline, [commit])

    # the capture of the second strobe replaces the held table of slot 0, whose commit had not taken place
    assert not model.violations, model.violations
    assert model.counters["SLOT_SKIPPED"] == 1
    assert [slot for _, slot, _ in model.commits] == [1]
    assert [(s.slot, s.commit, s.written) for s in model.swaps] == [(1, commit, ())]
    assert [(t.entry.rnti, t.erase, t.reason) for t in model.tiles] == [(other.rnti, True, "no channel")] * 3

    # held on after the replacing capture, although its retag left no whole PRB for the write bank
    model = run_with_commits(timeline, [commit + 3])
    assert model.violations == [f"commit of slot 1 held from cycle {commit} to {commit + 3}, while the covariance "
                                "unit held no whole PRB for the write bank",
                                f"symbol 0 of slot 1 started in cycle {commit + 1}, not after its commit in cycle "
                                f"{commit + 3}"]


def test_model_hold_replacing_commit_bounded_from_first_due():
    bound = commit_hold_max()
    alloc = Allocation(0x7D7, 0, 1, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])
    take(timeline, irc_packet_beats(alloc, 0))
    strobe = timeline.strobe(slot=True)
    due = strobe + COMMIT_DUE["strobe"]
    timeline.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, timeline.tick()))

    # a second strobe so late in the hold that the replacing commit cannot meet the bound
    timeline.cycle = due + bound - 2
    second = timeline.strobe(slot=True)
    commit = second + COMMIT_DUE["strobe"]
    model = run_with_commits(timeline, [commit])
    assert model.violations == [f"commit of slot 1 in cycle {commit}, {bound + 1} cycles after the replaced table's "
                                f"commit became due in cycle {due}, more than SLV_IRC_COMMIT_HOLD_MAX = {bound}"]

    # one cycle earlier the commit falls on the bound
    timeline = hold_timeline([alloc])
    take(timeline, irc_packet_beats(alloc, 0))
    assert timeline.strobe(slot=True) + COMMIT_DUE["strobe"] == due
    timeline.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, timeline.tick()))
    timeline.cycle = due + bound - 3
    second = timeline.strobe(slot=True)
    model = run_with_commits(timeline, [second + COMMIT_DUE["strobe"]])
    assert not model.violations, model.violations


def test_model_hold_abandoned_prb_rest_not_late():
    alloc = Allocation(0x7D6, 0, 4, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])
    beats = irc_packet_beats(alloc, 0)

    # PRB 0 whole and the pair of PRB 1 taken before the commit becomes due, and SLOT_NEXT loaded in the capture
    # cycle with the pending slot's number, so that the write bank keeps slot 0 after the commit
    take(timeline, beats[:IRC_PRB_BEATS + spec.SLV_COV_BEATS])
    strobe = timeline.strobe(slot=True)
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, 0, False, timeline.tick()))
    due = strobe + COMMIT_DUE["strobe"]
    commit = due + HELD_CYCLES
    timeline.cycle = commit
    take(timeline, beats[IRC_PRB_BEATS + spec.SLV_COV_BEATS:])
    model = run_with_commits(timeline, [commit])

    # PRB 1 leaves dropped once its twelve tile beats are in, PRBs 2 and 3 are written to the new write bank
    assert not model.violations, model.violations
    assert [(s.cycle, s.commit, s.abandoned, s.written) for s in model.swaps] == [(due, commit, 1, (0,))]
    assert model.counters["LATE_CHAN"] == 0
    assert model.irc_counters["COV_MISPLACED"] == 1
    assert model.write_bank.slot == 0 and sorted(model.write_bank.whitening) == [2, 3]
    assert sorted(model.write_bank.tiles) == list(range(2 * spec.SLV_TILES_PER_PRB, 4 * spec.SLV_TILES_PER_PRB))


def test_model_hold_retag_same_number_ends_claim():
    alloc = Allocation(0x7D8, 0, 1, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])

    # a whole PRB holds the commit of slot 0, SLOT_NEXT is loaded with 0 and the table armed again, and the
    # second strobe's capture retags the write bank with the same number
    take(timeline, irc_packet_beats(alloc, 0))
    strobe = timeline.strobe(slot=True)
    due = strobe + COMMIT_DUE["strobe"]
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, 0, False, timeline.tick()))
    timeline.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, timeline.tick()))
    timeline.cycle = due + SECOND_STROBE_AFTER_DUE - 1
    second = timeline.strobe(slot=True)
    commit = second + COMMIT_DUE["strobe"]
    timeline.cycle = commit
    timeline.symbol(0)
    model = run_with_commits(timeline, [commit])

    # the retag ends the PRB's claim, so it is not written and holds the commit no longer
    assert not model.violations, model.violations
    assert model.counters["SLOT_SKIPPED"] == 1
    assert [(s.slot, s.commit, s.written) for s in model.swaps] == [(0, commit, ())]
    assert [(t.slot, t.erase, t.irc) for t in model.tiles] == [(0, True, False)] * 3
    assert model.irc_counters["IRC_MISMATCH"] == 3

    # a commit still held by the PRB after the retag breaks the rule
    late = due + SECOND_STROBE_AFTER_DUE + HELD_CYCLES
    timeline.re.clear()
    timeline.cycle = late
    timeline.symbol(0)
    model = run_with_commits(timeline, [late])
    assert model.violations == [f"commit of slot 0 held from cycle {commit} to {late}, while the covariance unit "
                                "held no whole PRB for the write bank"]


def replacing_capture_timeline(skip_capture):
    """Slot 1's IRC packet split in PRB 1 by a replacing capture with the same number, while symbol 13 of slot 0
    keeps the commit deferred; returns the timeline and the replacing strobe's cycle."""
    old = Allocation(0x7D9, 100, 1, layers=2, mod=QAM16)
    alloc = Allocation(0x7DA, 0, 3, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([old])
    timeline.strobe(slot=True)
    for _ in range(spec.SYMBOLS_PER_SLOT - 1):
        timeline.strobe()
    timeline.symbol(13, length=spec.SLV_TILE_VEC)
    timeline.program([alloc])
    timeline.strobe(slot=True)
    beats = irc_packet_beats(alloc, 1)
    take(timeline, beats[:IRC_PRB_BEATS + spec.SLV_COV_BEATS + 4])
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, 1, False, timeline.tick()))
    timeline.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, timeline.tick()))
    second = timeline.strobe(slot=True)
    take(timeline, beats[IRC_PRB_BEATS + spec.SLV_COV_BEATS + 4:], skip={second + 1} if skip_capture else ())
    timeline.tick(COMMIT_DUE["strobe"])
    timeline.symbol(0)
    return timeline, second


def test_model_replacing_capture_same_number_drops_split_prb():
    timeline, second = replacing_capture_timeline(skip_capture=True)
    model, _ = timeline.run()

    # the retag clears PRB 0 and drops PRB 1, and PRB 2, taken after it, is whitened
    assert not model.violations, model.violations
    assert model.counters["SLOT_SKIPPED"] == 1 and model.counters["LATE_CHAN"] == 0
    assert [(s.slot, s.written) for s in model.swaps] == [(0, ()), (1, (2,))]
    slot1 = [t for t in model.tiles if t.slot == 1]
    assert sorted({t.tile // spec.SLV_TILES_PER_PRB for t in slot1 if t.irc and not t.erase}) == [2]
    assert model.irc_counters["COV_MISPLACED"] == 1

    # no channel beat in the capture cycle, which ends with the retag
    timeline, second = replacing_capture_timeline(skip_capture=False)
    model, _ = timeline.run()
    assert model.violations == [f"channel beat taken in cycle {second + 1}, the cycle of a retag"]


def test_model_beat_in_slot_next_retag_cycle():
    alloc = Allocation(0x7DB, 0, 2, layers=2, mod=QAM16)
    timeline = hold_timeline([alloc])
    beats = plain_packet_beats(0, alloc, RETAG_SLOT)

    # a load of another number with no table pending retags the write bank in the cycle after the write
    load = timeline.tick() + 1
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, RETAG_SLOT, False, load - 1))
    take(timeline, beats)
    model, _ = timeline.run()
    # the beat is judged against the old number as well, which it is ahead of
    assert beats[0].cycle == load
    assert model.violations == [f"channel beat tagged slot {RETAG_SLOT} accepted in cycle {load} while the write "
                                "bank holds slot 0, it must wait",
                                f"channel beat taken in cycle {load}, the cycle of a retag"]
    assert model.write_bank.slot == RETAG_SLOT

    # one cycle later the packet is written for the new number
    timeline = hold_timeline([alloc])
    load = timeline.tick() + 1
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, RETAG_SLOT, False, load - 1))
    take(timeline, beats, skip={load})
    model, _ = timeline.run()
    assert not model.violations, model.violations
    assert sorted(model.write_bank.tiles) == list(alloc.tiles())
