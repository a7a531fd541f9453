from pathlib import Path

import cocotb

from model import spec_constants as spec
from model.top_model import EVLOG_DATA, Allocation, EventLogModel, TopModel, evlog_latency
from tb import SlvEnv
from tb.apb import ApbResult, descriptor_words, entry_address
from tb.events import EventLogReader, LastBeatHold
from tb.llr_sink import LlrBeat
from tb.radio_timer import Strobe
from tb.re_source import ReBeat
from tb.runner import run_top
from tb.scoreboard import Scoreboard
from tb.sequences import send_channels, send_symbol, wait_until
from tb.stimulus import Scenario

SEED_STALL_LATE_OUTPUT = 9101
SEED_OUTPUT_BOUNDARY = 9102
SEED_INPUT_DEADLINE = 9103
SEED_INPUT_OVERRUN = 9104
SEED_LOG_OVERFLOW = 9105
SEED_READ_MEETS_ARRIVAL = 9106
SEED_RESET_WITH_RECORDS = 9107
SEED_OTHER_KINDS = 9108
SEED_RECORDS_ONE_CYCLE = 9109

QPSK, QAM16, QAM64 = spec.SLV_MOD_QPSK, spec.SLV_MOD_QAM16, spec.SLV_MOD_QAM64
LATE_INPUT, LATE_OUTPUT, SLOT_SKIPPED = spec.SLV_LOG_LATE_INPUT, spec.SLV_LOG_LATE_OUTPUT, spec.SLV_LOG_SLOT_SKIPPED
LATE_CHAN, TLAST_MISSING = spec.SLV_LOG_LATE_CHAN, spec.SLV_LOG_TLAST_MISSING
EARLY_END, SYM_SEQ = spec.SLV_LOG_EARLY_END, spec.SLV_LOG_SYM_SEQ
NO_DEADLINE = 0xFFFF
STROBE_SPACING = 4

STALL_DEADLINE = 1500
STALL_CYCLES = 3000
BOUNDARY_DEADLINE = 1000
INPUT_DEADLINE = 300
LOWERED_DEADLINE = 200
LOWERED_OFFER = 250
TIME_JUMP_OFFSET = 100
TIME_BEFORE_WRAP = 0x0000_7777_FFFF_F830
OVERFLOW_ALLOCS = 14
OVERFLOW_FIRST_PRB = 200
STROBE_GAP = 20
HOLD_UNTIL_TOLD = 1 << 40


# helpers

async def bring_up(dut, seed, gate=None):
    env = SlvEnv(dut)
    await env.start()
    if gate is not None:
        env.sink.gate = gate
    return env, Scenario(seed)


async def load_slot0(env, scenario, table):
    await env.apb.program_slot(table)
    send_channels(env, scenario, table, slot=0)
    await env.ch.wait_idle(40000)


def strobes_before_traffic(env, count, lead=10):
    """`count` strobes of a slot a few cycles apart; the RE source stays closed until after the last."""
    first = env.clock.cycle() + lead
    cycles = [first + STROBE_SPACING * position for position in range(count)]
    for position, cycle in enumerate(cycles):
        env.timer.schedule(cycle, slot=position == 0)
    env.re.pacing.open_cycle = cycles[-1] + 2
    return cycles


def first_beat_cycle(env, symbol, after=0):
    for beat in env.re.accepted:
        if beat.symbol == symbol and beat.subcarrier == 0 and beat.cycle > after:
            return beat.cycle
    return None


def summary(records):
    return [(r.kind, r.cause, r.alloc, r.symbol, r.slot, r.rnti, r.time) for r in records]


async def finish(env, sink_always_ready=False):
    env.log_summary()
    counters = await env.apb.read_counters()
    board = Scoreboard(env)
    board.check(check_timing=False, counters=counters)
    events = board.check_events(sink_always_ready=sink_always_ready)
    return board, events


def show(name, records):
    cocotb.log.info("measured: %s, %d records", name, len(records))
    for record in records:
        cocotb.log.info("  %s", record)


# late output

@cocotb.test()
async def late_output_long_stall(dut):
    env, scenario = await bring_up(dut, SEED_STALL_LATE_OUTPUT)
    table = [Allocation(0x9A01, 0, 2, layers=2, mod=QAM16, deadline=STALL_DEADLINE),
             Allocation(0x9A02, 40, 1, layers=4, mod=QAM64, deadline=STALL_DEADLINE),
             Allocation(0x9A03, 100, 2, layers=1, mod=QPSK, deadline=NO_DEADLINE)]
    await load_slot0(env, scenario, table)
    await env.apb.write_reg("IRQ_MASK", 1 << spec.SLV_IRQ_LATE_OUTPUT)
    strobes = strobes_before_traffic(env, 2)
    await env.clock.wait_cycle(strobes[-1])
    env.sink.pacing.hold = True
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 1)
    await env.cycles(STALL_CYCLES)
    env.sink.pacing.hold = False
    await env.re.wait_idle(60000)
    await env.wait_llr_idle()

    irq_before = int(dut.irq.value)
    counters = await env.apb.read_event_counters()
    reader = EventLogReader(env.apb)
    records = await reader.drain()
    show("late outputs after a sink stall", records)

    # independent of the model: every TLAST beat against its allocation's deadline
    deadline_of = {alloc.rnti: (index, alloc.deadline) for index, alloc in enumerate(table)}
    wanted = []
    for beat in env.sink.beats:
        if beat.last:
            index, deadline = deadline_of[beat.rnti]
            if beat.cycle - strobes[beat.symbol] > deadline:
                wanted.append((LATE_OUTPUT, 0, index, beat.symbol, 0, beat.rnti, env.timer.time_at(beat.cycle)))
    cocotb.log.info("measured: TLAST handshakes after the strobe %s",
                    [(b.rnti, b.symbol, b.cycle - strobes[b.symbol]) for b in env.sink.beats if b.last])
    assert len(wanted) == 4, f"the stall was meant to make four last beats late, it made {len(wanted)}"
    assert summary(records) == wanted, f"log {summary(records)}, expected {wanted}"
    assert counters["LATE_OUTPUT"] == 4, counters
    assert irq_before == 1, "irq low with LATE_OUTPUT set and enabled"
    await env.apb.write_reg("IRQ_STATUS", 1 << spec.SLV_IRQ_LATE_OUTPUT)
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq still high after the status bit was cleared"
    await env.apb.read_reg("IRQ_STATUS")
    await finish(env)


@cocotb.test()
async def late_output_deadline_boundary(dut):
    hold = LastBeatHold(hold_all=False)
    env, scenario = await bring_up(dut, SEED_OUTPUT_BOUNDARY, gate=hold)
    edge = Allocation(0x9B01, 0, 1, layers=1, mod=QPSK, deadline=BOUNDARY_DEADLINE)
    loose = Allocation(0x9B02, 10, 1, layers=2, mod=QAM16, deadline=NO_DEADLINE)
    table = [edge, loose]
    await load_slot0(env, scenario, table)

    # symbol 0 finishes exactly at its deadline
    strobe0 = strobes_before_traffic(env, 1)[0]
    hold.hold_until(edge.rnti, 0, strobe0 + BOUNDARY_DEADLINE)
    send_symbol(env, scenario, table, 0, 0)
    await env.re.wait_idle(40000)
    await env.clock.wait_cycle(strobe0 + BOUNDARY_DEADLINE + 50)

    # symbol 1 one cycle after it
    strobe1 = env.clock.cycle() + 10
    env.timer.schedule(strobe1)
    hold.hold_until(edge.rnti, 1, strobe1 + BOUNDARY_DEADLINE + 1)
    send_symbol(env, scenario, table, 0, 1)
    await env.re.wait_idle(40000)
    await env.clock.wait_cycle(strobe1 + BOUNDARY_DEADLINE + 50)
    await env.wait_llr_idle()

    finished = {(b.rnti, b.symbol): b.cycle for b in env.sink.beats if b.last}
    cocotb.log.info("measured: last beat of 0x%04x at strobe + %d (symbol 0) and strobe + %d (symbol 1), "
                    "deadline %d", edge.rnti, finished[(edge.rnti, 0)] - strobe0,
                    finished[(edge.rnti, 1)] - strobe1, BOUNDARY_DEADLINE)
    assert finished[(edge.rnti, 0)] == strobe0 + BOUNDARY_DEADLINE, "the stimulus missed the deadline cycle"
    assert finished[(edge.rnti, 1)] == strobe1 + BOUNDARY_DEADLINE + 1, "the stimulus missed the cycle after"
    records = await EventLogReader(env.apb).drain()
    show("deadline boundary", records)
    late = finished[(edge.rnti, 1)]
    assert summary(records) == [(LATE_OUTPUT, 0, 0, 1, 0, edge.rnti, env.timer.time_at(late))]
    await finish(env)


# late input

@cocotb.test()
async def late_input_after_deadline(dut):
    env, scenario = await bring_up(dut, SEED_INPUT_DEADLINE)
    table = [Allocation(0x9C01, 0, 1, layers=1, mod=QPSK)]
    await load_slot0(env, scenario, table)
    await env.apb.write_reg("IN_DEADLINE", INPUT_DEADLINE)

    # first beat exactly at the deadline; time_count jumps on the way, which must not matter
    strobe0 = env.clock.cycle() + 10
    env.timer.schedule(strobe0, slot=True)
    env.timer.jump_time(strobe0 + TIME_JUMP_OFFSET, TIME_BEFORE_WRAP)
    env.re.pacing.open_cycle = strobe0 + INPUT_DEADLINE
    send_symbol(env, scenario, table, 0, 0)
    await env.re.wait_idle(40000)

    # one cycle after the deadline
    strobe1 = env.clock.cycle() + 10
    env.timer.schedule(strobe1)
    env.re.pacing.open_cycle = strobe1 + INPUT_DEADLINE + 1
    send_symbol(env, scenario, table, 0, 1)
    await env.re.wait_idle(40000)

    # IN_DEADLINE lowered by a write completing in the cycle before the first beat
    strobe2 = env.clock.cycle() + 10
    env.timer.schedule(strobe2)
    offer2 = strobe2 + LOWERED_OFFER
    env.re.pacing.open_cycle = offer2
    send_symbol(env, scenario, table, 0, 2)
    await env.apb.transfer_at(offer2 - 1, True, spec.SLV_REG_IN_DEADLINE, LOWERED_DEADLINE)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    starts = [first_beat_cycle(env, symbol) for symbol in range(3)]
    offsets = [start - strobe for start, strobe in zip(starts, (strobe0, strobe1, strobe2))]
    cocotb.log.info("measured: first beats at strobe + %s, IN_DEADLINE %d, %d, then %d", offsets, INPUT_DEADLINE,
                    INPUT_DEADLINE, LOWERED_DEADLINE)
    assert offsets == [INPUT_DEADLINE, INPUT_DEADLINE + 1, LOWERED_OFFER], "the stimulus missed its cycles"
    records = await EventLogReader(env.apb).drain()
    show("late input of cause 0", records)
    wanted = [(LATE_INPUT, 0, 0, 1, 0, 0, env.timer.time_at(starts[1])),
              (LATE_INPUT, 0, 0, 2, 0, 0, env.timer.time_at(starts[2]))]
    assert summary(records) == wanted, f"log {summary(records)}, expected {wanted}"
    assert (await env.apb.read_event_counters())["LATE_INPUT"] == 2
    await finish(env)


@cocotb.test()
async def late_input_overrun_next_strobe(dut):
    env, scenario = await bring_up(dut, SEED_INPUT_OVERRUN)
    table = [Allocation(0x9D01, 0, 2, layers=2, mod=QPSK)]
    await load_slot0(env, scenario, table)
    strobes_before_traffic(env, 1)
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 1)

    # strobe 1 in the middle of symbol 0
    await wait_until(env, lambda: len(env.re.accepted) > 1000, 20000, "symbol 0 under way")
    strobe1 = env.clock.cycle() + 20
    env.timer.schedule(strobe1)

    # strobe 2 in the cycle of symbol 1's last handshake, past the allocation at one beat per cycle
    probe = spec.SLV_NUM_SC + 3000
    await wait_until(env, lambda: len(env.re.accepted) > probe, 20000, "symbol 1 near its end")
    strobe2 = env.re.accepted[probe].cycle + spec.SLV_NUM_SC - 1 - env.re.accepted[probe].subcarrier
    env.timer.schedule(strobe2)
    await env.re.wait_idle(20000)

    # strobe 3 in the cycle of symbol 2's first handshake
    offer2 = env.clock.cycle() + 50
    env.re.pacing.open_cycle = offer2
    env.timer.schedule(offer2)
    send_symbol(env, scenario, table, 0, 2)
    send_symbol(env, scenario, table, 0, 3)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    end1 = env.re.accepted[2 * spec.SLV_NUM_SC - 1].cycle
    start2 = first_beat_cycle(env, 2)
    cocotb.log.info("measured: strobe 1 in cycle %d, symbol 1 ended in %d with strobe 2 in %d, symbol 2 began "
                    "in %d with strobe 3 in %d", strobe1, end1, strobe2, start2, offer2)
    assert end1 == strobe2 and start2 == offer2, "the stimulus missed its cycles"
    records = await EventLogReader(env.apb).drain()
    show("late input of cause 1", records)
    wanted = [(LATE_INPUT, 1, 0, 0, 0, 0, env.timer.time_at(strobe1)),
              (LATE_INPUT, 1, 0, 1, 0, 0, env.timer.time_at(strobe2))]
    assert summary(records) == wanted, f"log {summary(records)}, expected {wanted}"
    await finish(env)


# the log

@cocotb.test()
async def event_log_overflow_and_drain(dut):
    env, scenario = await bring_up(dut, SEED_LOG_OVERFLOW)
    table = [Allocation(0x9E00 + index, OVERFLOW_FIRST_PRB + index, 1, layers=1, mod=QPSK, deadline=1)
             for index in range(OVERFLOW_ALLOCS)]
    await load_slot0(env, scenario, table)
    await env.apb.write_reg("IRQ_MASK", 1 << spec.SLV_IRQ_EVLOG_LOST)
    strobes_before_traffic(env, 2)
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 1)

    # two slot strobes during symbol 1, the second meeting a pending table with one place left
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 1000, 20000, "symbol 1 under way")
    capture = env.clock.cycle() + 10
    skip = capture + 20
    env.timer.schedule(capture, slot=True)
    env.timer.schedule(skip, slot=True)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    reader = EventLogReader(env.apb)
    full = await reader.status()
    counters = await env.apb.read_event_counters()
    irq_status = await env.apb.read_reg("IRQ_STATUS")
    irq_line = int(dut.irq.value)
    records = await reader.drain()
    show("overflow", records)
    emptied = await reader.status()
    empty_words = [(await env.apb.read(addr)).data for addr in EVLOG_DATA]
    after_empty_read = await reader.status()
    await env.apb.write(spec.SLV_REG_EVLOG_STATUS, 1 << spec.SLV_ELS_LOST, strb=0b0001)
    kept_by_strobe = await reader.status()
    await reader.clear_lost()
    cleared = await reader.status()
    await env.apb.write_reg("IRQ_STATUS", (1 << spec.SLV_NUM_IRQ) - 1)
    await env.cycles(2)
    irq_after = int(dut.irq.value)
    await env.apb.write(spec.SLV_REG_CNT_CLEAR, 0x7 << spec.SLV_CNT_LATE_INPUT, strb=0b0010)
    counters_cleared = await env.apb.read_event_counters()
    cocotb.log.info("measured: status %s full, %s drained, %s after lane-0 clear, %s after clear; counters %s "
                    "then %s; IRQ_STATUS 0x%03x, irq %d then %d", full, emptied, kept_by_strobe, cleared, counters,
                    counters_cleared, irq_status, irq_line, irq_after)

    wanted = [(LATE_OUTPUT, 0, index, 0, 0, 0x9E00 + index) for index in range(OVERFLOW_ALLOCS)]
    wanted += [(LATE_INPUT, 1, 0, 1, 0, 0), (LATE_INPUT, 1, 0, 1, 0, 0)]
    assert [s[:6] for s in summary(records)] == wanted, summary(records)
    assert [r.time for r in records[-2:]] == [env.timer.time_at(capture), env.timer.time_at(skip)]
    assert full == (spec.SLV_LOG_DEPTH, True) and emptied == (0, True) and after_empty_read == (0, True)
    assert empty_words == [0, 0, 0, 0]
    assert kept_by_strobe == (0, True), "a W1C write without byte lane 1 cleared bit 8"
    assert cleared == (0, False)
    assert counters == {"LATE_INPUT": 2, "LATE_OUTPUT": 2 * OVERFLOW_ALLOCS, "EVLOG_LOST": OVERFLOW_ALLOCS + 1}
    for bit in (spec.SLV_IRQ_SLOT_SKIPPED, spec.SLV_IRQ_LATE_INPUT, spec.SLV_IRQ_LATE_OUTPUT, spec.SLV_IRQ_EVLOG_LOST):
        assert (irq_status >> bit) & 1, f"IRQ_STATUS bit {bit} not set"
    assert irq_line == 1 and irq_after == 0
    assert counters_cleared == {"LATE_INPUT": 0, "LATE_OUTPUT": 0, "EVLOG_LOST": 0}
    _, events = await finish(env)
    lost = [r for r in events.records if not getattr(r, "logged", True)]
    assert lost and lost[0].kind == SLOT_SKIPPED and lost[0].cycle == skip, "kind order at the last place"


@cocotb.test()
async def event_log_read_meets_arrival(dut):
    hold = LastBeatHold()
    env, scenario = await bring_up(dut, SEED_READ_MEETS_ARRIVAL, gate=hold)
    latency = evlog_latency()
    assert latency is not None, "SLV_EVLOG_LAT is not in the include files"
    table = [Allocation(0x9F00 + index, index, 1, layers=1, mod=QPSK, deadline=1) for index in range(16)]
    await load_slot0(env, scenario, table)
    strobes_before_traffic(env, 2)
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 1)
    reader = EventLogReader(env.apb)

    async def held():
        await wait_until(env, lambda: hold.held is not None, 40000, "a last beat waiting")

    async def release_now():
        await held()
        cycle = env.clock.cycle() + 2
        hold.release(cycle)
        await env.clock.wait_cycle(cycle)
        return cycle

    async def release_meeting(write, addr, data=0, strb=0xF):
        # the record of the released beat enters the log at the edge that completes this access
        await held()
        access = env.clock.cycle() + latency + 8
        hold.release(access - latency)
        return await env.apb.transfer_at(access, write, addr, data, strb)

    # one record, then a read of word 3 that removes it as the next one arrives
    await release_now()
    await env.cycles(latency + 2)
    first = await env.apb.read(EVLOG_DATA[0])
    meet_last = await release_meeting(False, EVLOG_DATA[3])
    after_last = await reader.status()

    # a full log, then a read of word 3 as one more arrives
    for _ in range(spec.SLV_LOG_DEPTH - 1):
        await release_now()
    await env.cycles(latency + 2)
    before_full = await reader.status()
    meet_full = await release_meeting(False, EVLOG_DATA[3])
    after_full = await reader.status()

    # a record lost in the cycle of a write clearing EVLOG_STATUS bit 8
    meet_lost = await release_meeting(True, spec.SLV_REG_EVLOG_STATUS, 1 << spec.SLV_ELS_LOST, strb=0b0010)
    after_lost = await reader.status()

    hold.passing = True
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    records = await reader.drain()
    show("log after the meetings", records)
    cocotb.log.info("measured: status %s after the last record met an arrival, %s full, %s after the full-log "
                    "meeting, %s after the loss met a clear; accesses in cycles %d, %d, %d", after_last,
                    before_full, after_full, after_lost, meet_last.cycle, meet_full.cycle, meet_lost.cycle)
    assert first.data >> spec.SLV_EL0_VALID, "word 0 showed no record"
    assert after_last == (1, False)
    assert before_full == (spec.SLV_LOG_DEPTH, False) and after_full == (spec.SLV_LOG_DEPTH, False)
    assert after_lost == (spec.SLV_LOG_DEPTH, True)
    _, events = await finish(env)
    meetings = {cycle for cycle, *_ in events.meetings}
    assert {meet_last.cycle, meet_full.cycle} <= meetings, f"model saw meetings in {sorted(meetings)}"


@cocotb.test()
async def event_log_reset_mid_traffic(dut):
    env, scenario = await bring_up(dut, SEED_RESET_WITH_RECORDS)
    table = [Allocation(0xA100 + index, 20 * index, 2, layers=2, mod=QAM16, deadline=1) for index in range(4)]
    await load_slot0(env, scenario, table)
    await env.apb.write_reg("IN_DEADLINE", 0x1234)
    strobes_before_traffic(env, 2)
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 1)
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 1500, 40000, "symbol 1 under way")
    reader = EventLogReader(env.apb)
    before = await reader.status()

    # reset with records in the log; a read of word 3 waits through the release
    reset = cocotb.start_soon(env.reset(low_cycles=3))
    await env.clock.edge(2)
    read = cocotb.start_soon(env.apb.read(EVLOG_DATA[3]))
    await reset
    first = await read
    status = await reader.status()
    in_deadline = await env.apb.read_reg("IN_DEADLINE")
    counters = await env.apb.read_event_counters()
    irq_status = await env.apb.read_reg("IRQ_STATUS")
    cocotb.log.info("measured: status %s before reset; word 3 read in cycle %d (ready %d) gave 0x%08x; then "
                    "status %s, IN_DEADLINE 0x%04x, counters %s, IRQ_STATUS 0x%03x", before, first.cycle,
                    env.clock.ready_cycle, first.data, status, in_deadline, counters, irq_status)
    assert before[0] > 0, "no record in the log before the reset"
    assert first.cycle == env.clock.ready_cycle and first.data == 0 and not first.slverr
    assert status == (0, False) and in_deadline == spec.SLV_IN_DEADLINE_RESET and irq_status == 0
    assert counters == {"LATE_INPUT": 0, "LATE_OUTPUT": 0, "EVLOG_LOST": 0}

    # the log works again after the reset
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    await load_slot0(env, scenario, table)
    strobes_before_traffic(env, 1)
    send_symbol(env, scenario, table, 0, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    records = await reader.drain()
    show("after reset", records)
    assert [(r.kind, r.rnti) for r in records] == [(LATE_OUTPUT, alloc.rnti) for alloc in table]
    await finish(env)


@cocotb.test()
async def event_log_other_kinds(dut):
    env, scenario = await bring_up(dut, SEED_OTHER_KINDS)
    table = [Allocation(0xA201, 10, 4, layers=2, mod=QPSK), Allocation(0xA202, 100, 2, layers=4, mod=QAM16)]
    await load_slot0(env, scenario, table)
    strobes_before_traffic(env, spec.SYMBOLS_PER_SLOT)

    # symbol 1 without TLAST and three stray beats, 2 with an early TLAST, 3 cut by the index of 4,
    # then 6 out of sequence
    send_symbol(env, scenario, table, 0, 0)
    missing = send_symbol(env, scenario, table, 0, 1, tlast_at=None)
    env.re.send_symbol(1, length=3, tlast_at=2)
    early = send_symbol(env, scenario, table, 0, 2, length=151, tlast_at=150)
    send_symbol(env, scenario, table, 0, 3, length=140, tlast_at=None)
    cutting = send_symbol(env, scenario, table, 0, 4)
    skipping = send_symbol(env, scenario, table, 0, 6)
    await env.re.wait_idle(20000 * spec.SYMBOLS_PER_SLOT)
    await env.wait_llr_idle()

    # a packet for the active slot, then two slot strobes with no commit between them
    late = env.ch.send_packet(**scenario.packet(1, table[1], 0))
    await env.ch.wait_idle(20000)
    capture = env.clock.cycle() + 10
    skip = capture + 20
    env.timer.schedule(capture, slot=True)
    env.timer.schedule(skip, slot=True)
    await env.cycles(200)

    records = await EventLogReader(env.apb).drain()
    show("framing, late channel and skipped slot", records)
    time = env.timer.time_at
    wanted = [(TLAST_MISSING, 0, 0, 1, 0, 0, time(missing[-1].cycle)),
              (EARLY_END, 0, 0, 2, 0, 0, time(early[-1].cycle)),
              (EARLY_END, 0, 0, 3, 0, 0, time(cutting[0].offered)),
              (SYM_SEQ, 0, 0, 6, 0, 0, time(skipping[0].cycle)),
              (LATE_CHAN, 0, 1, 0, 0, 0, time(late[0].cycle)),
              (SLOT_SKIPPED, 0, 0, 0, 1, 0, time(skip))]
    cocotb.log.info("measured: index 4 offered in cycle %d and taken in %d", cutting[0].offered, cutting[0].cycle)
    assert summary(records) == wanted, f"log {summary(records)}, expected {wanted}"
    await finish(env, sink_always_ready=True)


@cocotb.test()
async def event_log_records_in_one_cycle(dut):
    hold = LastBeatHold(hold_all=False)
    env, scenario = await bring_up(dut, SEED_RECORDS_ONE_CYCLE, gate=hold)
    alloc = Allocation(0xA301, 0, 1, layers=1, mod=QPSK, deadline=1)
    table = [alloc]
    await load_slot0(env, scenario, table)
    hold.hold_until(alloc.rnti, 0, HOLD_UNTIL_TOLD)
    strobes_before_traffic(env, 2)
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 1)

    # three slot strobes in symbol 1: the first captures, the second and third each replace a pending table,
    # and the last beat of symbol 0, held since it arrived, is taken in the cycle of the third
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 1000, 20000, "symbol 1 under way")
    capture = env.clock.cycle() + 10
    skip = capture + STROBE_GAP
    skip_again = skip + STROBE_GAP
    for cycle in (capture, skip, skip_again):
        env.timer.schedule(cycle, slot=True)
    hold.hold_until(alloc.rnti, 0, skip_again)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    finished = {b.symbol: b.cycle for b in env.sink.beats if b.last}
    end1 = env.re.accepted[2 * spec.SLV_NUM_SC - 1].cycle
    cocotb.log.info("measured: strobes in cycles %d, %d and %d, symbol 1 ended in %d, last beats in %s",
                    capture, skip, skip_again, end1, finished)
    assert finished[0] == skip_again and end1 > skip_again, "the stimulus missed its cycles"
    counters = await env.apb.read_event_counters()
    records = await EventLogReader(env.apb).drain()
    show("records of one cycle", records)
    time = env.timer.time_at
    wanted = [(LATE_INPUT, 1, 0, 1, 0, 0, time(capture)),
              (LATE_INPUT, 1, 0, 1, 0, 0, time(skip)),
              (SLOT_SKIPPED, 0, 0, 0, 1, 0, time(skip)),
              (LATE_INPUT, 1, 0, 1, 0, 0, time(skip_again)),
              (LATE_OUTPUT, 0, 0, 0, 0, alloc.rnti, time(skip_again)),
              (SLOT_SKIPPED, 0, 0, 0, 2, 0, time(skip_again)),
              (LATE_OUTPUT, 0, 0, 1, 0, alloc.rnti, time(finished[1]))]
    assert summary(records) == wanted, f"log {summary(records)}, expected {wanted}"
    assert counters == {"LATE_INPUT": 3, "LATE_OUTPUT": 2, "EVLOG_LOST": 0}, counters
    await finish(env)


# the model alone on hand-made logs

class Timeline:
    """Monitor logs made by hand, with time_count equal to the cycle."""

    def __init__(self):
        self.apb, self.strobes, self.re, self.llr = [], [], [], []
        self.cycle = 10

    def tick(self, count=1):
        self.cycle += count
        return self.cycle

    def write(self, addr, data, strb=0xF, cycle=None):
        self.apb.append(ApbResult(True, addr, data, False, cycle or self.tick(), strb))

    def read(self, addr, cycle):
        self.apb.append(ApbResult(False, addr, 0, False, cycle))

    def program(self, allocs):
        for index, alloc in enumerate(allocs):
            for word, value in enumerate(descriptor_words(alloc)):
                self.write(entry_address(spec.SLV_REG_SHADOW_BASE, index, word), value)
        self.write(spec.SLV_REG_ALLOC_COUNT, len(allocs))
        self.write(spec.SLV_REG_ARM, 1)

    def strobe(self, cycle, slot=False):
        self.strobes.append(Strobe(cycle, slot, cycle))

    def symbol(self, index, first_cycle, length=spec.SLV_NUM_SC):
        self.re += [ReBeat(0, index, sc == spec.SLV_NUM_SC - 1, sc, first_cycle + sc, first_cycle + sc)
                    for sc in range(length)]
        self.cycle = first_cycle + length

    def run(self, latency=3):
        model = TopModel(llr_values=False)
        expected = model.run(self.apb, self.strobes, self.re, (), [(0, 5, 9)])
        self.apb.sort(key=lambda transfer: transfer.cycle)
        events = EventLogModel(model, lambda cycle: cycle, latency)
        return model, expected, events


def test_model_late_input_both_causes():
    timeline = Timeline()
    timeline.program([Allocation(1, 0, 1, layers=1)])
    timeline.write(spec.SLV_REG_IN_DEADLINE, 0x12_0064, strb=0b0011)
    timeline.strobe(100, slot=True)
    timeline.symbol(0, 201)
    timeline.strobe(210)
    end0 = timeline.cycle - 1
    timeline.strobe(end0 + 1)
    timeline.symbol(1, end0 + 201)
    timeline.strobe(timeline.cycle - 1)
    model, expected, events = timeline.run()
    records = events.build(expected, [], timeline.strobes)
    assert model.in_deadline == 0x64
    assert [(r.kind, r.cause, r.symbol, r.cycle) for r in records] == [
        (LATE_INPUT, 0, 0, 201), (LATE_INPUT, 1, 0, 210), (LATE_INPUT, 0, 1, end0 + 201),
        (LATE_INPUT, 1, 1, timeline.cycle - 1)]


def test_model_late_output_boundary():
    timeline = Timeline()
    timeline.program([Allocation(5, 0, 1, layers=1, deadline=400)])
    timeline.strobe(100, slot=True)
    timeline.symbol(0, 110)
    timeline.strobe(timeline.cycle + 10)
    timeline.symbol(1, timeline.cycle + 20)
    model, expected, events = timeline.run()
    strobe_of = {0: 100, 1: timeline.strobes[1].cycle}
    observed = []
    for prediction in expected:
        late = 401 if prediction.tile.symbol == 1 else 400
        cycle = strobe_of[prediction.tile.symbol] + late - (0 if prediction.last else 5 - prediction.index)
        observed.append(LlrBeat(0, prediction.keep, prediction.last, prediction.user, cycle))
    records = events.build(expected, observed, timeline.strobes)
    assert [(r.kind, r.symbol, r.rnti, r.cycle) for r in records] == [(LATE_OUTPUT, 1, 5, strobe_of[1] + 401)]


def test_model_log_limit_kind_order_and_meetings():
    timeline = Timeline()
    model, expected, events = timeline.run(latency=3)
    from model.top_model import EventRecord
    records = [EventRecord(100 + index, LATE_OUTPUT, alloc=index) for index in range(15)]
    records += [EventRecord(200, SLOT_SKIPPED, slot=7), EventRecord(200, LATE_INPUT, cause=1)]
    records += [EventRecord(300, LATE_OUTPUT, alloc=1)]
    for record in records:
        record.time = record.cycle
    events.records = sorted(records, key=lambda record: (record.cycle, record.kind))
    timeline.read(spec.SLV_REG_EVLOG_STATUS, 203)
    timeline.read(spec.SLV_REG_EVLOG_STATUS, 204)
    timeline.read(EVLOG_DATA[3], 303)
    timeline.write(spec.SLV_REG_EVLOG_STATUS, 1 << spec.SLV_ELS_LOST, strb=0b0010, cycle=203)
    timeline.apb.sort(key=lambda transfer: transfer.cycle)
    reads = events.replay(timeline.apb)
    values = {transfer.cycle: expected_value for transfer, expected_value, _mask, _note in reads}
    assert values[203] == 15 and values[204] == 16 | 1 << spec.SLV_ELS_LOST
    assert values[303] == 0 and events.meetings == [(303, 16, 1, 16)]
    assert [r.kind for r in events.log][-2:] == [LATE_INPUT, LATE_OUTPUT]
    assert [r.kind for r in records if not getattr(r, "logged", True)] == [SLOT_SKIPPED]
    assert events.final_counters()["EVLOG_LOST"] == 1 and events.lost


def test_model_stats_dropped_counter_bit_and_kind():
    timeline = Timeline()
    _model, _expected, events = timeline.run(latency=3)
    from model.top_model import EventRecord, _Settling
    records = [EventRecord(100 + index, LATE_OUTPUT, alloc=index) for index in range(15)]
    records += [EventRecord(200, SYM_SEQ, slot=9, symbol=3)]
    for record in records:
        record.time = record.cycle
    events.records = sorted(records, key=lambda record: (record.cycle, record.kind))
    # three records of slot 9 dropped in cycle 200, one more in 201 that is not reported again
    events.add_drops([(200, None)] * 3 + [(201, None)], [(200, 4, 9)])
    dropped_counter = spec.SLV_REG_CNT_BASE + 4 * spec.SLV_CNT_STATS_DROPPED
    timeline.read(dropped_counter, 230)
    timeline.read(spec.SLV_REG_IRQ_STATUS, 231)
    timeline.write(spec.SLV_REG_CNT_CLEAR, 1 << spec.SLV_CNT_STATS_DROPPED, strb=0b0001, cycle=240)
    timeline.read(dropped_counter, 241)
    timeline.write(spec.SLV_REG_CNT_CLEAR, 1 << spec.SLV_CNT_STATS_DROPPED, strb=0b0010, cycle=250)
    timeline.write(spec.SLV_REG_IRQ_STATUS, 1 << spec.SLV_IRQ_STATS_DROPPED, strb=0b0010, cycle=251)
    timeline.read(dropped_counter, 252)
    timeline.read(spec.SLV_REG_IRQ_STATUS, 253)
    timeline.apb.sort(key=lambda transfer: transfer.cycle)
    reads = events.replay(timeline.apb)
    values = {transfer.cycle: (expected_value, mask) for transfer, expected_value, mask, _note in reads}
    dropped_bit = 1 << spec.SLV_IRQ_STATS_DROPPED
    lost_bit = 1 << spec.SLV_IRQ_EVLOG_LOST
    assert values[230][0] == 4 and values[241][0] == 4 and values[252][0] == 0
    others = 1 << spec.SLV_IRQ_FRAMING | 1 << spec.SLV_IRQ_LATE_OUTPUT
    assert values[231][0] & values[231][1] == dropped_bit | lost_bit | others
    assert values[253][0] & values[253][1] & dropped_bit == 0
    # the report arrives with SYM_SEQ at a log with room for one and, being the higher kind, is the one lost
    assert events.log[-1].kind == SYM_SEQ
    lost = [r for r in events.records if not getattr(r, "logged", True)]
    assert [(r.kind, r.alloc, r.slot, r.time) for r in lost] == [(spec.SLV_LOG_STATS_DROPPED, 4, 9, 200)]
    assert events.final_counters()["EVLOG_LOST"] == 1
    # the counter holds at all ones where the others wrap
    held, wrapped = _Settling(), _Settling()
    held.value = wrapped.value = 0xFFFF_FFFE
    held.bump(0, 3, saturate=True)
    wrapped.bump(0, 3)
    assert held.value == 0xFFFF_FFFF and wrapped.value == 1


# runners

def test_late_output_long_stall():
    run_top("test_top_events", Path(__file__).parent, "late_output_long_stall", SEED_STALL_LATE_OUTPUT)


def test_late_output_deadline_boundary():
    run_top("test_top_events", Path(__file__).parent, "late_output_deadline_boundary", SEED_OUTPUT_BOUNDARY)


def test_late_input_after_deadline():
    run_top("test_top_events", Path(__file__).parent, "late_input_after_deadline", SEED_INPUT_DEADLINE)


def test_late_input_overrun_next_strobe():
    run_top("test_top_events", Path(__file__).parent, "late_input_overrun_next_strobe", SEED_INPUT_OVERRUN)


def test_event_log_overflow_and_drain():
    run_top("test_top_events", Path(__file__).parent, "event_log_overflow_and_drain", SEED_LOG_OVERFLOW)


def test_event_log_read_meets_arrival():
    run_top("test_top_events", Path(__file__).parent, "event_log_read_meets_arrival", SEED_READ_MEETS_ARRIVAL)


def test_event_log_reset_mid_traffic():
    run_top("test_top_events", Path(__file__).parent, "event_log_reset_mid_traffic", SEED_RESET_WITH_RECORDS)


def test_event_log_other_kinds():
    run_top("test_top_events", Path(__file__).parent, "event_log_other_kinds", SEED_OTHER_KINDS)


def test_event_log_records_in_one_cycle():
    run_top("test_top_events", Path(__file__).parent, "event_log_records_in_one_cycle", SEED_RECORDS_ONE_CYCLE)
