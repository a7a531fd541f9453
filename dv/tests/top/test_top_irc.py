from dataclasses import replace
from pathlib import Path

import cocotb
import numpy as np

from model import spec_constants as spec
from model.top_model import Allocation
from tb import SlvEnv
from tb.events import EventLogReader
from tb.runner import run_top
from tb.scoreboard import Scoreboard
from tb.sequences import send_irc_channels, send_symbol, wait_until
from tb.stats import StatsScenario, compare_reads, log_pages, read_page, stats_model_of
from tb.stimulus import Scenario

SEED_AHEAD_AND_LATE = 7201
SEED_DESCRIPTOR_CHANGE = 7202
SEED_MISPLACED = 7203
SEED_STROBE_AFTER_LAST_RE = 7204
SEED_STATS = 7205
SEED_RESET = 7206

QPSK, QAM16, QAM64, QAM256 = (spec.SLV_MOD_QPSK, spec.SLV_MOD_QAM16, spec.SLV_MOD_QAM64, spec.SLV_MOD_QAM256)
STROBE_SPACING = 4
PRB_BEATS = spec.SLV_TILES_PER_PRB * spec.SLV_NUM_ANT
STATS_DELAY = 288 + 2048


def schedule_slot(env, first_cycle, symbols=range(spec.SYMBOLS_PER_SLOT)):
    """The strobes of one slot a few cycles apart; the design counts strobes, not cycles."""
    for position, symbol in enumerate(symbols):
        env.timer.schedule(first_cycle + STROBE_SPACING * position, slot=symbol == 0)


async def bring_up(dut, seed, load_shift=4, load_enable=True):
    env = SlvEnv(dut)
    await env.start()
    await env.apb.write_irc_control(load_shift, load_enable)
    return env, Scenario(seed)


async def start_slot0(env, scenario, table):
    await env.apb.program_slot(table)
    send_irc_channels(env, scenario, table, slot=0)
    await env.ch.wait_idle(40000)
    schedule_slot(env, env.clock.cycle() + 10)
    await env.timer.wait_strobe()


async def finish(env, check_timing=True, events=False):
    env.log_summary()
    if events:
        records = await EventLogReader(env.apb).drain()
        for record in records:
            cocotb.log.info("design record: %s", record)
    counters = await env.apb.read_counters(irc=True)
    board = Scoreboard(env)
    board.check(check_timing=check_timing, counters=counters)
    if events:
        board.check_events(sink_always_ready=True)
    assert not board.model.llr_agnostic, "no lane model, so no LLR value was compared"
    whitened = [t for t in board.model.tiles if t.irc]
    assert all(board.model.tile_llrs(t) is not None for t in whitened), \
        "the whitening arithmetic of the model is missing, so whitened tiles were not compared"
    return board, counters


def outcome(board, slot=None):
    """(slot, symbol, rnti, erased, whitened) of every tile, as a sorted set."""
    return sorted({(t.slot, t.symbol, t.entry.rnti, t.erase, t.irc) for t in board.model.tiles
                   if slot is None or t.slot == slot})


def first_beat(env, symbol, after=0):
    for beat in env.re.accepted:
        if beat.symbol == symbol and beat.subcarrier == 0 and beat.cycle > after:
            return beat.cycle
    return None


def other_covariance(scale):
    """A covariance per PRB unlike the scenario's, so that a W written by the wrong packet shows in the LLRs."""
    def matrix(prb):
        rng = np.random.default_rng([prb, int(scale * 1000)])
        g = (rng.standard_normal((4, 2)) + 1j * rng.standard_normal((4, 2))) * scale
        return g @ g.conj().T + 0.01 * np.eye(4)
    return matrix


@cocotb.test()
async def irc_packet_ahead_and_late(dut):
    env, scenario = await bring_up(dut, SEED_AHEAD_AND_LATE)
    table0 = [Allocation(0x1A0, 0, 3, layers=2, mod=QAM16, irc=True), Allocation(0x1A1, 10, 2, layers=4, mod=QPSK)]
    table1 = [Allocation(0x1B0, 0, 3, layers=4, mod=QAM64, irc=True), Allocation(0x1B1, 10, 2, layers=1, mod=QAM256)]
    table2 = [Allocation(0x1C0, 0, 3, layers=3, mod=QAM16, irc=True)]

    # slot 0 with slot 1's IRC packet in the write bank
    await start_slot0(env, scenario, table0)
    send_symbol(env, scenario, table0, 0, 0)
    send_symbol(env, scenario, table0, 0, 13)
    await env.apb.program_slot(table1)
    send_irc_channels(env, scenario, table1, slot=1)
    await env.ch.wait_idle(40000)

    # slot strobe 1 while symbol 13 runs, so the commit is deferred
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 300, 40000, "symbol 13 under way")
    deferred_strobe = env.clock.cycle() + 5
    schedule_slot(env, deferred_strobe)
    await env.clock.wait_cycle(deferred_strobe + 2)

    # a late IRC packet for slot 0, then one for slot 2, both over slot 1's PRBs with other covariances
    late = scenario.irc_packet(0, table1[0], slot=0, covariance=other_covariance(3.0))
    ahead = scenario.irc_packet(0, table2[0], slot=2, covariance=other_covariance(0.7))
    env.ch.send_irc_packet(**late)
    env.ch.send_irc_packet(**ahead)
    await env.clock.wait_cycle(deferred_strobe + 200)
    late_taken = [b.cycle for b in env.ch.accepted if b.slot == 0 and b.cycle > deferred_strobe]
    ahead_before_commit = sum(1 for b in env.ch.accepted if b.slot == 2)
    send_symbol(env, scenario, table1, 1, 0)
    await env.re.wait_idle(60000)
    await env.ch.wait_idle(40000)

    # slot 2 detected with the packet that waited
    await env.apb.program_slot(table2)
    schedule_slot(env, env.clock.cycle() + 10)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, table2, 2, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    board, counters = await finish(env)
    seen = outcome(board)
    cocotb.log.info("measured: late packet taken in %d cycles after the deferred strobe, %d beats of the slot 2 "
                    "packet taken before symbol 13 ended, commits %s", len(late_taken), ahead_before_commit,
                    board.model.commits)
    cocotb.log.info("measured: (slot, symbol, rnti, erased, whitened) %s", seen)
    assert len(late_taken) == len(late["h_tiles"]) * 4 + 2 * len(late["covariances"]), "the late packet was not taken"
    assert counters["LATE_CHAN"] == 1
    assert ahead_before_commit == 0
    assert (1, 0, 0x1B0, False, True) in seen and (2, 0, 0x1C0, False, True) in seen
    assert not any(erased for _, _, _, erased, _ in seen)


@cocotb.test()
async def irc_descriptor_changed_after_packet(dut):
    env, scenario = await bring_up(dut, SEED_DESCRIPTOR_CHANGE)
    sent = [Allocation(0x2A0, 0, 2, layers=2, mod=QAM16, irc=True),
            Allocation(0x2A1, 5, 2, layers=4, mod=QPSK),
            Allocation(0x2A2, 10, 2, layers=3, mod=QAM64, irc=True),
            Allocation(0x2A3, 12, 1, layers=2, mod=QAM256),
            Allocation(0x2A4, 20, 2, layers=4, mod=QAM16, irc=True)]
    inserted = Allocation(0x2A9, 15, 2, layers=1, mod=QPSK)

    # packets by the first table, then IRC turned off and on and an entry inserted ahead of the last
    await env.apb.program_slot(sent)
    send_irc_channels(env, scenario, sent, slot=0)
    await env.ch.wait_idle(40000)
    changed = [replace(sent[0], irc=False), replace(sent[1], irc=True), sent[2], sent[3], inserted, sent[4]]
    await env.apb.program_slot(changed)
    env.ch.send_packet(**scenario.packet(4, inserted, slot=0))
    await env.ch.wait_idle(40000)
    schedule_slot(env, env.clock.cycle() + 10)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, changed, 0, 0)
    send_symbol(env, scenario, changed, 0, 1)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    board, counters = await finish(env, events=True)
    seen = outcome(board)
    mismatched = board.model.irc_counters["IRC_MISMATCH"]
    cocotb.log.info("measured: (slot, symbol, rnti, erased, whitened) %s, IRC_MISMATCH %d", seen, mismatched)
    erased = {rnti for _, _, rnti, erase, _ in seen if erase}
    assert erased == {0x2A0, 0x2A1, 0x2A4}
    assert mismatched == 2 * (2 + 2 + 2) * spec.SLV_TILES_PER_PRB
    assert counters["IRC_MISMATCH"] == mismatched


def damaged_packet(env, scenario, index, alloc, slot, fault, prb_offset):
    """An IRC packet with one fault in the section of PRB start_prb + prb_offset."""
    beats = env.ch.make_irc_packet(**scenario.irc_packet(index, alloc, slot))
    section = (2 + PRB_BEATS) * prb_offset
    if fault == "missing":
        del beats[section + 1]
    elif fault == "extra":
        beats.insert(section + 2, replace(beats[section + 1]))
    elif fault == "misplaced":
        moved = beats.pop(section + 2 + PRB_BEATS)
        beats.insert(section + 2, moved)
    elif fault == "inside_tiles":
        moved = beats.pop(section + 1)
        beats.insert(section + 1 + 4, moved)
    elif fault == "no_covariance":
        beats = [b for b in beats if not b.cov]
    for position, beat in enumerate(beats):
        beat.sop = position == 0
        beat.last = position == len(beats) - 1
    return beats


@cocotb.test()
async def irc_misplaced_covariance_beats(dut):
    env, scenario = await bring_up(dut, SEED_MISPLACED)
    table = [Allocation(0x3A0, 30, 6, layers=2, mod=QAM16, irc=True),
             Allocation(0x3A1, 36, 6, layers=4, mod=QPSK, irc=True),
             Allocation(0x3A2, 42, 3, layers=3, mod=QAM64, irc=True),
             Allocation(0x3A3, 45, 2, layers=2, mod=QAM256, irc=True),
             Allocation(0x3A4, 47, 2, layers=1, mod=QPSK),
             Allocation(0x3A5, 50, 4, layers=4, mod=QAM16, irc=True)]
    faults = {0: ("missing", 2), 1: ("extra", 4), 2: ("misplaced", 0), 3: ("no_covariance", 0),
              5: ("inside_tiles", 1)}

    await env.apb.program_slot(table)
    for index, alloc in enumerate(table):
        if index in faults:
            fault, offset = faults[index]
            env.ch.send(damaged_packet(env, scenario, index, alloc, 0, fault, offset))
        else:
            env.ch.send_packet(**scenario.packet(index, alloc, 0))
    await env.ch.wait_idle(40000)
    schedule_slot(env, env.clock.cycle() + 10)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, table, 0, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    board, counters = await finish(env)
    erased_prbs = sorted({t.tile // spec.SLV_TILES_PER_PRB for t in board.model.tiles if t.erase})
    cocotb.log.info("measured: erased PRBs %s, COV_MISPLACED %d, IRC_MISMATCH %d", erased_prbs,
                    counters["COV_MISPLACED"], counters["IRC_MISMATCH"])
    # the misplaced beat is PRB 43's first covariance beat, moved to the end of PRB 42's run
    damaged = [32, 40, 42, 43, 51]
    assert erased_prbs == sorted(damaged + [45, 46])
    assert counters["COV_MISPLACED"] == len(damaged)


@cocotb.test()
async def irc_slot_strobe_after_last_re(dut):
    env, scenario = await bring_up(dut, SEED_STROBE_AFTER_LAST_RE)
    top = spec.SLV_NUM_PRB - 3
    table0 = [Allocation(0x4A0, 100, 2, layers=2, mod=QAM64, irc=True),
              Allocation(0x4A1, top, 3, layers=4, mod=QAM16, irc=True)]
    table1 = [Allocation(0x4B0, 100, 2, layers=3, mod=QAM16, irc=True),
              Allocation(0x4B1, top, 3, layers=4, mod=QAM16, irc=True)]
    await start_slot0(env, scenario, table0)
    send_symbol(env, scenario, table0, 0, 0)
    await env.apb.program_slot(table1)
    send_irc_channels(env, scenario, table1, slot=1)
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)

    # symbol 13 but its last RE, which is offered alone once the lanes are idle
    words = scenario.symbol_words(table0, 0, 13)
    beats = env.re.send_symbol(13, samples=lambda subcarrier: words[subcarrier])
    last = beats[-1]
    env.re.queue.remove(last)
    await env.re.wait_idle(40000)
    await env.cycles(300)
    offer = env.clock.cycle() + 10
    env.re.pacing.open_cycle = offer
    env.re.send([last])
    schedule_slot(env, offer + 1)
    send_symbol(env, scenario, table1, 1, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    cocotb.log.info("measured: last RE of symbol 13 taken in cycle %d, slot strobe in cycle %d", last.cycle, offer + 1)
    assert last.cycle == offer, f"the last RE was taken in cycle {last.cycle}, not {offer}, so the case was missed"
    board, counters = await finish(env)
    seen = outcome(board)
    cocotb.log.info("measured: (slot, symbol, rnti, erased, whitened) %s", seen)
    assert (0, 13, 0x4A1, False, True) in seen and (1, 0, 0x4B1, False, True) in seen
    assert not any(erased for _, _, _, erased, _ in seen)


@cocotb.test()
async def irc_statistics_against_model(dut):
    env, _ = await bring_up(dut, SEED_STATS)
    table = [Allocation(0x5A0, 0, 4, layers=4, mod=QAM16, irc=True),
             Allocation(0x5A1, 8, 3, layers=2, mod=QAM64),
             Allocation(0x5A2, 20, 3, layers=3, mod=QPSK, irc=True)]
    # e follows the packet's noise variance, so the two IRC allocations get their own
    scenario = StatsScenario(SEED_STATS, nvar_by_rnti={0x5A0: 0.01, 0x5A1: 0.02, 0x5A2: 0.25})
    for prb in range(30):
        scenario.covariance(0, prb, 3.0 * (prb % 11))

    await start_slot0(env, scenario, table)
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 13)
    await env.re.wait_idle(40000)
    strobe = env.clock.cycle() + 10
    schedule_slot(env, strobe)
    await env.clock.wait_cycle(strobe + STATS_DELAY + 100)
    status, words = await read_page(env, len(table))
    await env.wait_llr_idle()
    board, counters = await finish(env)
    model = stats_model_of(board, env)
    log_pages(model)
    checked, errors = compare_reads(model, env)
    exponents = sorted({t.wexp for t in board.model.tiles if t.irc})
    cocotb.log.info("measured: STATS_STATUS 0x%08x, exponents of the whitened tiles %s", status, exponents)
    assert len(exponents) > 1, "both IRC allocations had the same exponent, so the weighting was not exercised"
    assert checked, "no statistics read was compared"
    assert not errors, f"{len(errors)} statistics disagreements, first: {errors[0]}"


@cocotb.test()
async def irc_reset_mid_covariance_and_symbol(dut):
    env, scenario = await bring_up(dut, SEED_RESET)
    wide = Allocation(0x6A0, 0, 100, layers=2, mod=QAM16, irc=True)
    narrow = Allocation(0x6A1, 150, 2, layers=4, mod=QPSK, irc=True)
    table = [wide, narrow]

    await start_slot0(env, scenario, table)
    send_symbol(env, scenario, table, 0, 0)

    # slot 1's packet stopped after the first covariance beat of its third PRB, symbol 0 under way
    await wait_until(env, lambda: len(env.re.accepted) > 600, 20000, "symbol 0 under way")
    packet = env.ch.make_irc_packet(**scenario.irc_packet(0, wide, 1))
    cut = 2 * (2 + PRB_BEATS) + 1
    env.ch.send(packet[:cut])
    await env.ch.wait_idle(40000)
    assert env.ch.accepted[-1].cov, "the cut does not fall in a covariance section"

    # reset with an APB write waiting, which must complete in the first cycle the ports are ready
    reset = cocotb.start_soon(env.reset(low_cycles=3))
    await env.clock.edge(1)
    write = cocotb.start_soon(env.apb.write_irc_control(4, True))
    await reset
    result = await write
    cocotb.log.info("measured: ports ready from cycle %d, IRC_CTRL write completed in cycle %d",
                    env.clock.ready_cycle, result.cycle)
    assert result.cycle == env.clock.ready_cycle and not result.slverr
    readback = (await env.apb.read(spec.SLV_REG_IRC_CTRL)).data
    assert readback == (4 << spec.SLV_IC_LOAD_SHIFT_LSB) | (1 << spec.SLV_IC_LOAD_EN)

    # the remainder has no start of packet and is dropped, full packets then work
    await env.apb.write_reg("SLOT_NEXT", 1)
    env.ch.send(packet[cut:])
    send_irc_channels(env, scenario, [None, narrow], slot=1)
    await env.ch.wait_idle(20000)
    await env.re.wait_idle(40000)
    await env.apb.program_slot(table)
    schedule_slot(env, env.clock.cycle() + 10)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, table, 1, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    board, counters = await finish(env)
    after = [t for t in board.model.tiles if t.epoch == 1]
    cocotb.log.info("measured: after reset %d tiles, %d erased", len(after), sum(t.erase for t in after))
    assert all(t.erase for t in after if t.entry.rnti == wide.rnti)
    assert not any(t.erase for t in after if t.entry.rnti == narrow.rnti)
    assert all(t.irc for t in after if t.entry.rnti == narrow.rnti)


def run(testcase, seed):
    run_top("test_top_irc", Path(__file__).parent, testcase, seed)


def test_irc_packet_ahead_and_late():
    run("irc_packet_ahead_and_late", SEED_AHEAD_AND_LATE)


def test_irc_descriptor_changed_after_packet():
    run("irc_descriptor_changed_after_packet", SEED_DESCRIPTOR_CHANGE)


def test_irc_misplaced_covariance_beats():
    run("irc_misplaced_covariance_beats", SEED_MISPLACED)


def test_irc_slot_strobe_after_last_re():
    run("irc_slot_strobe_after_last_re", SEED_STROBE_AFTER_LAST_RE)


def test_irc_statistics_against_model():
    run("irc_statistics_against_model", SEED_STATS)


def test_irc_reset_mid_covariance_and_symbol():
    run("irc_reset_mid_covariance_and_symbol", SEED_RESET)


# the top model's own rules for interference rejection, on hand-made logs

def irc_beats(timeline, alloc_index, alloc, slot, fault=None, prb_offset=0):
    from types import SimpleNamespace
    from tb.chan_source import ChannelSource

    scenario = Scenario(SEED_MISPLACED)
    fields = scenario.irc_packet(alloc_index, alloc, slot)
    source = SimpleNamespace(packets=0, ch=None)
    source.ch = SimpleNamespace(make_irc_packet=lambda **kw: ChannelSource.make_irc_packet(source, **kw))
    if fault is None:
        beats = source.ch.make_irc_packet(**fields)
    else:
        scenario_stub = SimpleNamespace(irc_packet=lambda *args: fields)
        beats = damaged_packet(source, scenario_stub, alloc_index, alloc, slot, fault, prb_offset)
    for beat in beats:
        beat.cycle = timeline.tick()
        timeline.ch.append(beat)
    return beats


def model_slot(allocs, packets, changed=None):
    from test_top_model import Timeline

    timeline = Timeline()
    timeline.program(allocs)
    for send in packets:
        send(timeline)
    if changed is not None:
        timeline.program(changed)
    timeline.strobe(slot=True)
    timeline.symbol(0)
    model, _ = timeline.run()
    return model


def test_model_irc_tiles_whitened():
    alloc = Allocation(0x10, 0, 2, layers=2, mod=QAM16, irc=True)
    model = model_slot([alloc], [lambda t: irc_beats(t, 0, alloc, 0)])
    assert len(model.tiles) == 6 and all(t.irc and not t.erase for t in model.tiles)
    assert set(model.read_bank.whitening) == {0, 1}
    assert model.irc_counters == {"IRC_FLOOR": 0, "IRC_MISMATCH": 0, "COV_MISPLACED": 0}


def test_model_irc_descriptor_changed():
    whitened = Allocation(0x10, 0, 2, layers=2, mod=QAM16, irc=True)
    plain = Allocation(0x11, 4, 1, layers=1, mod=QPSK)

    def plain_packet(timeline):
        timeline.packet(1, 12, 3, slot=0)

    changed = [replace(whitened, irc=False), replace(plain, irc=True)]
    model = model_slot([whitened, plain], [lambda t: irc_beats(t, 0, whitened, 0), plain_packet], changed)
    assert all(t.erase and not t.irc for t in model.tiles)
    assert model.irc_counters["IRC_MISMATCH"] == 9
    assert [c.kind for c in model.conditions] == [spec.SLV_LOG_IRC_MISMATCH] * 9


def test_model_irc_misplaced_beats():
    # a discarded beat at the end of the packet makes TLAST leave on a dropped PRB 13
    cases = (("missing", 1, [11], 1), ("extra", 1, [11], 1), ("misplaced", 0, [10, 11], 2),
             ("misplaced", 1, [11, 12], 3), ("missing", 0, [10], 1), ("extra", 2, [12], 1),
             ("inside_tiles", 2, [12], 2))
    for fault, offset, damaged, dropped in cases:
        alloc = Allocation(0x20, 10, 3, layers=2, mod=QAM16, irc=True)
        model = model_slot([alloc], [lambda t: irc_beats(t, 0, alloc, 0, fault, offset)])
        erased = sorted({t.tile // spec.SLV_TILES_PER_PRB for t in model.tiles if t.erase})
        assert erased == damaged, (fault, offset, erased)
        assert model.irc_counters["COV_MISPLACED"] == dropped, fault


def test_model_irc_covariance_beat_inside_tiles():
    alloc = Allocation(0x22, 10, 4, layers=2, mod=QAM16, irc=True)
    neighbour = Allocation(0x23, 14, 1, layers=2, mod=QAM16, irc=True)

    def neighbour_first(timeline):
        irc_beats(timeline, 1, neighbour, 0)
        irc_beats(timeline, 0, alloc, 0, "inside_tiles", 1)

    model = model_slot([alloc, neighbour], [neighbour_first])
    erased = sorted({t.tile // spec.SLV_TILES_PER_PRB for t in model.tiles if t.erase})
    assert erased == [11], erased
    assert model.irc_counters["COV_MISPLACED"] == 1
    assert model.read_bank.whitening[14].alloc == 1


def test_model_irc_packet_without_covariance():
    alloc = Allocation(0x21, 10, 2, layers=2, mod=QAM16, irc=True)
    model = model_slot([alloc], [lambda t: irc_beats(t, 0, alloc, 0, "no_covariance")])
    assert all(t.erase for t in model.tiles)
    assert model.irc_counters == {"IRC_FLOOR": 0, "IRC_MISMATCH": 6, "COV_MISPLACED": 0}


def test_model_plain_packet_clears_entry():
    alloc = Allocation(0x30, 0, 1, layers=2, mod=QAM16, irc=True)

    def plain_over(timeline):
        timeline.packet(0, 0, 1, slot=0)

    model = model_slot([alloc], [lambda t: irc_beats(t, 0, alloc, 0), plain_over])
    assert [t.erase for t in model.tiles] == [True, True, True]
    assert model.irc_counters["IRC_MISMATCH"] == 3


def test_model_late_irc_packet_dropped():
    alloc = Allocation(0x40, 0, 1, layers=2, mod=QAM16, irc=True)

    def late_then_own(timeline):
        timeline.apb.append(__import__("tb.apb", fromlist=["ApbResult"]).ApbResult(
            True, spec.SLV_REG_SLOT_NEXT, 5, False, timeline.tick()))
        timeline.tick(2)
        irc_beats(timeline, 0, alloc, 4)
        irc_beats(timeline, 0, alloc, 5)

    from test_top_model import Timeline
    timeline = Timeline()
    timeline.program([alloc])
    late_then_own(timeline)
    timeline.strobe(slot=True)
    timeline.symbol(0)
    model, _ = timeline.run()
    assert model.counters["LATE_CHAN"] == 1
    assert all(t.irc and not t.erase for t in model.tiles)


# the floating-point whitened references

def test_float_whitened_references():
    from model import float_ref as ref
    from model import irc_float_ref as irc

    rng = np.random.default_rng(SEED_MISPLACED)
    count, nvar = 40, 0.3
    h = 4.0 * ref.rayleigh(rng, count, 4, 2)
    index, _ = ref.random_symbols(rng, count, 2, QAM16)
    y = ref.transmit(rng, h, index, QAM16, nvar)
    identity = np.repeat(nvar * np.eye(4)[None], count, 0)
    whitened, _ = irc.whitened_ml(h, y, identity, QAM16)
    plain, _ = ref.ml_maxlog(h, y, nvar, QAM16)
    assert np.allclose(whitened, plain)

    g = irc.interference_channels(rng, count, 30, nvar)
    r = irc.covariance(g, np.full(count, nvar))
    factor = np.linalg.cholesky(r)
    inverse = np.linalg.inv(factor)
    assert np.allclose(inverse @ r @ inverse.conj().transpose(0, 2, 1), np.eye(4))
    for matrix in r[:8]:
        values, exponent = irc.covariance_codes(matrix)
        assert 1 << 14 <= max(values[:4]) < 1 << 15
        lsb = 2.0 ** (exponent - 14)
        error = irc.covariance_value(values, exponent) - matrix
        assert max(np.abs(error.real).max(), np.abs(error.imag).max()) <= lsb / 2 + 1e-12
