from dataclasses import replace
from pathlib import Path
from types import SimpleNamespace

import cocotb
import numpy as np
import pytest

from model import spec_constants as spec
from model.top_model import COMMIT_DUE, IRC_PRB_BEATS, Allocation, commit_hold_max
from tb import SlvEnv
from tb.apb import ApbResult
from tb.chan_source import irc_prb_sections
from tb.events import EventLogReader
from tb.runner import run_top
from tb.scoreboard import Scoreboard
from tb.sequences import send_symbol
from tb.stimulus import Scenario

SEED_STROBE_MID_PACKET = 7301
SEED_STROBE_AFTER_PACKET = 7302
SEED_PLAIN_ACROSS_STROBE = 7303
SEED_STROBE_AFTER_PRB = 7304

QPSK, QAM16, QAM64 = spec.SLV_MOD_QPSK, spec.SLV_MOD_QAM16, spec.SLV_MOD_QAM64
LOAD_SHIFT = 4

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

# cycles from the due cycle to a second slot strobe, well inside the hold of a PRB whose factorization starts
# twelve cycles before the first strobe
SECOND_STROBE_AFTER_DUE = 10


async def bring_up(dut, seed):
    env = SlvEnv(dut)
    await env.start()
    await env.apb.write_irc_control(LOAD_SHIFT, True)
    # symbol 0 is queued early and offered only after the strobe, since the ingest drops beats until then
    env.re.pacing.hold = True
    return env, Scenario(seed)


async def strobe_after(env, beat):
    """Slot strobe a few cycles after `beat` is taken, with symbol 0 offered from the next cycle."""
    taken = await env.ch.wait_taken(beat)
    strobe = max(taken + STROBE_AFTER_TRIGGER, env.clock.cycle() + 2)
    env.timer.schedule(strobe, slot=True)
    env.re.pacing.open_cycle = strobe + 1
    env.re.pacing.hold = False
    await env.clock.wait_cycle(strobe)
    return strobe


def other_covariance(prb):
    """A covariance unlike the scenario's, so that a W written from the late packet would show in the LLRs."""
    rng = np.random.default_rng([SEED_STROBE_AFTER_PACKET, prb])
    g = (rng.standard_normal((4, 2)) + 1j * rng.standard_normal((4, 2))) * 0.7
    return g @ g.conj().T + 0.01 * np.eye(4)


def first_re(env, symbol=0):
    return next((b.cycle for b in env.re.accepted if b.symbol == symbol and b.subcarrier == 0), None)


def commit_window(env, strobe, errors):
    """(due, commit) of the slot strobe's commit, from the first RE of the waiting symbol 0."""
    due = strobe + COMMIT_DUE["strobe"]
    first = first_re(env)
    if first is None:
        errors.append("symbol 0 was never taken")
        return due, None
    commit = first - 1
    bound = commit_hold_max()
    if bound is None:
        errors.append("SLV_IRC_COMMIT_HOLD_MAX is not defined in slv_irc.vh, so the hold bound cannot be checked")
    elif commit - due > bound:
        errors.append(f"commit in cycle {commit}, {commit - due} cycles after it became due in cycle {due}, "
                      f"more than SLV_IRC_COMMIT_HOLD_MAX = {bound}")
    if commit < due:
        errors.append(f"symbol 0 taken in cycle {first}, before the commit could be due in cycle {due}")
    during = [b.cycle for b in env.ch.accepted if due <= b.cycle <= commit]
    if during:
        errors.append(f"channel beats taken in cycles {during[:8]} while the commit was due (cycles {due} to {commit})")
    return due, commit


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
    board = Scoreboard(env)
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
    return board, counters, records


def tiles_of(board, rnti):
    return [t for t in board.model.tiles if t.entry.rnti == rnti]


def prb_outcome(board, alloc):
    """{PRB offset in the allocation: set of (erased, whitened)} over the allocation's tiles."""
    outcome = {}
    for tile in tiles_of(board, alloc.rnti):
        prb = tile.tile // spec.SLV_TILES_PER_PRB - alloc.start_prb
        outcome.setdefault(prb, set()).add((tile.erase, tile.irc))
    return outcome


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
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)
    await env.wait_llr_idle()

    due, commit = commit_window(env, strobe, errors)
    whole, partial, after = split_prbs(beats, due)
    board, counters, records = await finish(env, errors)
    outcome = prb_outcome(board, long)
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
    for prb in range(long.prb_count):
        want = {(False, True)} if prb in whole else {(True, False)}
        if outcome.get(prb) != want:
            errors.append(f"PRB {long.start_prb + prb}: tiles (erased, whitened) {outcome.get(prb)}, expected {want}")
    if any(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("the plain allocation sent before the strobe has erased tiles")

    # counters and the event of the late packet
    lost = spec.SLV_TILES_PER_PRB * (long.prb_count - len(whole))
    misplaced = 0 if late_irc_packet else len(partial)
    expected = {"LATE_CHAN": late_packets, "ERASED_TILE": lost, "IRC_MISMATCH": lost, "COV_MISPLACED": misplaced}
    for name, value in expected.items():
        if counters.get(name) != value:
            errors.append(f"counter {name} reads {counters.get(name)}, expected {value}")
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

    # slot strobe just after the IRC packet's last beat
    await env.apb.program_slot(table)
    env.ch.send_packet(**scenario.packet(1, plain, 0))
    beats = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, 0))
    send_symbol(env, scenario, table, 0, 0)
    strobe = await strobe_after(env, beats[-1])

    # a late IRC packet with other covariances offered from the due cycle, which the admission drops
    due = strobe + COMMIT_DUE["strobe"]
    env.ch.pacing.open_cycle = due
    late_packet = env.ch.send_irc_packet(**scenario.irc_packet(0, whitened, LATE_SLOT, covariance=other_covariance))
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)
    await env.wait_llr_idle()

    due, commit = commit_window(env, strobe, errors)
    board, counters, records = await finish(env, errors)
    outcome = prb_outcome(board, whitened)
    last_taken = beats[-1].cycle
    cocotb.log.info("measured: last beat in cycle %d, slot strobe in cycle %d, commit due in cycle %d, commit in "
                    "cycle %s (held %s cycles), first beat of the late packet in cycle %s", last_taken, strobe,
                    due, commit, None if commit is None else commit - due, late_packet[0].cycle)
    cocotb.log.info("measured: counters %s, model swap %s", counters, board.model.swaps[:1])

    # the last PRB is still being whitened at the due cycle, else the case was missed
    if commit is not None and commit == due:
        errors.append(f"the commit was not held (due and taken in cycle {due}), so the hold by whole PRBs was missed")

    # every PRB written and detected
    for prb in range(whitened.prb_count):
        if outcome.get(prb) != {(False, True)}:
            errors.append(f"PRB {whitened.start_prb + prb}: tiles (erased, whitened) {outcome.get(prb)}, "
                          "expected all whitened")
    if board.model.swaps and board.model.swaps[0].abandoned is not None:
        errors.append(f"the model abandons PRB {board.model.swaps[0].abandoned}, but the packet ended before the strobe")

    if any(t.erase for t in tiles_of(board, plain.rnti)):
        errors.append("the plain allocation sent before the strobe has erased tiles")

    # the port takes the next beat in the cycle after the commit, and that packet is late
    if commit is not None and late_packet[0].cycle != commit + 1:
        errors.append(f"first beat of the late packet taken in cycle {late_packet[0].cycle}, expected {commit + 1}, "
                      "the cycle after the commit")
    expected = {"LATE_CHAN": 1, "ERASED_TILE": 0, "IRC_MISMATCH": 0, "COV_MISPLACED": 0}
    for name, value in expected.items():
        if counters.get(name) != value:
            errors.append(f"counter {name} reads {counters.get(name)}, expected {value}")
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
    strobe = await strobe_after(env, beats[PLAIN_TRIGGER_BEAT])
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)
    await env.wait_llr_idle()

    due, commit = commit_window(env, strobe, errors)
    board, counters, records = await finish(env, errors)
    taken = [b.cycle for b in beats]
    written = sum(1 for cycle in taken if cycle < due) // spec.SLV_NUM_ANT
    cocotb.log.info("measured: slot strobe in cycle %d, commit due in cycle %d, commit in cycle %s, channel beats "
                    "taken in cycles %s around it, %d tiles written before it", strobe, due, commit,
                    [c for c in taken if due - 3 <= c <= due + 3], written)

    # the commit and symbol 0 keep the timing of a commit without a covariance packet
    if commit != due:
        errors.append(f"commit in cycle {commit}, expected exactly the due cycle {due}")
    if due - 1 not in taken or due + 1 not in taken or due in taken:
        errors.append(f"the packet should be taken in cycles {due - 1} and {due + 1} but not {due}: "
                      f"{[c for c in taken if due - 3 <= c <= due + 3]}")

    erased = sorted(t.tile - plain.tiles()[0] for t in tiles_of(board, plain.rnti) if t.erase)
    if erased != list(range(written, len(plain.tiles()))):
        errors.append(f"erased tiles {erased}, expected every tile from {written} on")
    expected = {"LATE_CHAN": 1, "ERASED_TILE": len(plain.tiles()) - written, "IRC_MISMATCH": 0, "COV_MISPLACED": 0}
    for name, value in expected.items():
        if counters.get(name) != value:
            errors.append(f"counter {name} reads {counters.get(name)}, expected {value}")
    late_chan = [r for r in records if r.kind == spec.SLV_LOG_LATE_CHAN]
    if [(r.alloc, r.slot) for r in late_chan] != [(0, 0)]:
        errors.append(f"late-channel records {late_chan}, expected one for allocation 0 of slot 0")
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


@pytest.mark.xfail(strict=True, reason="the model commits the table at the slot strobe and swaps the banks in the "
                   "due cycle, so a slot strobe during the hold finds no pending table, while the held table is "
                   "still pending and is replaced by the next capture")
def test_model_hold_second_strobe_replaces_held_table():
    alloc = Allocation(0x7D4, 0, 2, layers=2, mod=QAM16, irc=True)
    other = Allocation(0x7D5, 10, 1, layers=1, mod=QPSK)
    timeline = hold_timeline([alloc])

    # the packet's last beat just before the strobe, so its last PRB waits for its factorization from the due cycle
    take(timeline, irc_packet_beats(alloc, 0))
    strobe = timeline.strobe(slot=True)
    due = strobe + COMMIT_DUE["strobe"]
    timeline.program([other])
    timeline.tick(due + SECOND_STROBE_AFTER_DUE - timeline.cycle - 1)
    second = timeline.strobe(slot=True)
    assert second == due + SECOND_STROBE_AFTER_DUE
    model, _ = timeline.run()

    # the capture of the second strobe replaces the held table of slot 0, whose commit had not taken place
    assert model.counters["SLOT_SKIPPED"] == 1
    assert [slot for _, slot, _ in model.commits] == [1]


@pytest.mark.xfail(strict=True, reason="the model moves on to the next PRB when a commit abandons one, while the "
                   "covariance unit keeps the abandoned PRB current until it is emitted, so when the rest of the "
                   "packet is not late the model takes that PRB's tile beats for the next PRB and loses it")
def test_model_hold_abandoned_prb_rest_not_late():
    alloc = Allocation(0x7D6, 0, 4, layers=2, mod=QAM16, irc=True)
    timeline = hold_timeline([alloc])
    beats = irc_packet_beats(alloc, 0)

    # PRB 0 whole and the pair of PRB 1 taken before the commit becomes due, and SLOT_NEXT loaded in the capture
    # cycle with the pending slot's number, so that the write bank keeps slot 0 at the commit
    take(timeline, beats[:IRC_PRB_BEATS + spec.SLV_COV_BEATS])
    strobe = timeline.strobe(slot=True)
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, 0, False, timeline.tick()))
    timeline.tick(strobe + COMMIT_DUE["strobe"] - timeline.cycle)
    take(timeline, beats[IRC_PRB_BEATS + spec.SLV_COV_BEATS:])
    model, _ = timeline.run()

    # PRB 1 leaves dropped once its twelve tile beats are in, PRBs 2 and 3 are written to the new write bank
    assert not model.violations, model.violations
    assert [swap.abandoned for swap in model.swaps] == [1]
    assert model.counters["LATE_CHAN"] == 0
    assert model.irc_counters["COV_MISPLACED"] == 1
    assert model.write_bank.slot == 0 and sorted(model.write_bank.whitening) == [2, 3]
