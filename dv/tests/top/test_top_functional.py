from pathlib import Path

import cocotb

from model import spec_constants as spec
from model.top_model import Allocation
from tb import SlvEnv
from tb.apb import descriptor_words, entry_address
from tb.cases import allocation_case
from tb.runner import run_top
from tb.scoreboard import Scoreboard
from tb.sequences import full_band_alloc_cycles, send_channels, send_symbol, wait_until
from tb.stimulus import Scenario

SEED_MIXED = 6101
SEED_TABLES = 6102
SEED_FRAMING = 6103
SEED_FRAMING_SINK = 6104
SEED_SYMBOL13 = 6105
SEED_DMRS = 6106
SEED_DMRS_SINK = 6107
SEED_ORDER_INVALID = 6108
SEED_ORDER_EMPTY = 6109
SEED_ORDER_RESTORED = 6110

QPSK, QAM16, QAM64, QAM256 = (spec.SLV_MOD_QPSK, spec.SLV_MOD_QAM16, spec.SLV_MOD_QAM64, spec.SLV_MOD_QAM256)
TABLE_WORDS = spec.SLV_NUM_ALLOC * spec.SLV_DW_PER_ENTRY
ORDER_CASES = "alloc_order.csv"

MIXED = [
    Allocation(0x0101, 0, 4, layers=4, mod=QAM256, scale=16),
    Allocation(0x0202, 4, 2, layers=1, mod=QPSK, scale=24),
    Allocation(0x0303, 6, 3, layers=3, mod=QAM64, dmrs_mask=0b10, dmrs_mode=1, scale=8),
    Allocation(0x0404, 9, 2, layers=2, mod=QAM16, dmrs_mask=0b10, dmrs_mode=0),
    Allocation(0x0505, 200, 2, layers=4, mod=QPSK, start_sym=1, sym_count=2),
]


async def bring_up(dut, seed, sink_pacing=None):
    env = SlvEnv(dut, sink_pacing=sink_pacing)
    await env.start()
    return env, Scenario(seed)


async def first_slot(env, scenario, allocs, symbols, period=None):
    """Program slot 0, load its channels and run the given symbols on periodic strobes."""
    await env.apb.program_slot(allocs)
    send_channels(env, scenario, allocs, slot=0)
    await env.ch.wait_idle(40000)
    env.timer.run(env.clock.cycle() + 10, slots=1, symbol_period=period or full_band_alloc_cycles(allocs))
    await env.timer.wait_strobe()
    for symbol in symbols:
        send_symbol(env, scenario, allocs, 0, symbol)
    await env.re.wait_idle(14 * 20000)
    await env.wait_llr_idle()


async def finish(env, check_timing):
    env.log_summary()
    counters = await env.apb.read_counters()
    board = Scoreboard(env)
    comparison = board.check(check_timing=check_timing, counters=counters)
    if comparison.latencies:
        cocotb.log.info("measured tile latency: min %d, max %d cycles over %d tiles", min(comparison.latencies),
                        max(comparison.latencies), len(comparison.latencies))
    return board


@cocotb.test()
async def mixed_allocations_one_symbol(dut):
    env, scenario = await bring_up(dut, SEED_MIXED)
    await first_slot(env, scenario, MIXED, symbols=(0, 1, 2))
    board = await finish(env, check_timing=True)
    modes = {(t.entry.layers, t.entry.mod, t.vmask) for t in board.model.tiles}
    cocotb.log.info("measured: %d tile kinds (layers, modulation, valid mask) %s", len(modes), sorted(modes))
    assert len(modes) >= 6


@cocotb.test()
async def dmrs_modes_backpressure(dut):
    sink = SlvEnv.random_pacing(0.55, SEED_DMRS_SINK)
    env, scenario = await bring_up(dut, SEED_DMRS, sink)
    allocs = [
        Allocation(0x0A01, 20, 3, layers=4, mod=QAM64, dmrs_mask=0b0000_0000_0101, dmrs_mode=1),
        Allocation(0x0A02, 23, 3, layers=2, mod=QAM256, dmrs_mask=0b0000_0000_0101, dmrs_mode=0),
        Allocation(0x0A03, 26, 1, layers=1, mod=QPSK, dmrs_mask=0b0000_0000_0001, dmrs_mode=1),
    ]
    await first_slot(env, scenario, allocs, symbols=(0, 1, 2))
    board = await finish(env, check_timing=False)
    padded = sum(1 for t in board.model.tiles if t.vmask == 0b1010)
    cocotb.log.info("measured: %d padded tiles, %d sink stall cycles", padded, env.sink.stall_cycles)
    assert padded == 2 * 9 + 3


@cocotb.test()
async def allocation_tables_and_commit(dut):
    env, scenario = await bring_up(dut, SEED_TABLES)
    five = [Allocation(0x10 + k, 10 * k, 2, layers=1 + k % 4, mod=k % 4) for k in range(5)]
    three = [Allocation(0x20, 5, 3, layers=2, mod=QAM16), Allocation(0x21, 50, 1, layers=4, mod=QAM256),
             Allocation(0x22, 100, 2, layers=3, mod=QPSK)]
    period = 6000

    # slot 0 with five entries
    await env.apb.program_slot(five)
    send_channels(env, scenario, five, slot=0)
    await env.ch.wait_idle(40000)
    strobe = env.clock.cycle() + 10
    env.timer.schedule(strobe, slot=True)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, five, 0, 0)

    # slot 1 written mid-symbol, three entries over the old five
    await wait_until(env, lambda: len(env.re.accepted) > 1500, 20000, "symbol 0 half way")
    for index, alloc in enumerate(three):
        await env.apb.write_alloc(index, alloc)
    await env.apb.write_reg("ALLOC_COUNT", 3)
    await env.apb.write_reg("ARM", 1)
    send_channels(env, scenario, three, slot=1)
    await env.re.wait_idle(20000)
    await env.ch.wait_idle(40000)

    # slot strobe 1 with a shadow write in the same cycle, which the capture includes
    strobe = env.clock.cycle() + 20
    env.timer.schedule(strobe, slot=True)
    await env.clock.wait_cycle(strobe - 3)
    changed = await env.apb.write(entry_address(spec.SLV_REG_SHADOW_BASE, 0, 0), 0x0005_0099)
    cocotb.log.info("measured: shadow write completed in cycle %d, slot strobe in cycle %d", changed.cycle, strobe)
    assert changed.cycle == strobe, "the write did not land in the strobe cycle, the case was not exercised"
    send_symbol(env, scenario, three, 1, 0)
    await env.re.wait_idle(20000)

    # slot 2 unarmed
    env.timer.schedule(env.clock.cycle() + 20, slot=True)
    send_symbol(env, scenario, [], 2, 0)
    await env.re.wait_idle(20000)

    # slot 3 with two invalid entries and the interrupt enabled
    invalid = [Allocation(0x30, 110, 2, layers=0), Allocation(0x31, 120, 2, start_sym=10, sym_count=5)]
    table = [Allocation(0x99, 5, 3, layers=2, mod=QAM16)] + three[1:] + invalid
    await env.apb.write_reg("IRQ_MASK", 1 << spec.SLV_IRQ_INVALID_DESC)
    for index, alloc in enumerate(invalid, start=3):
        await env.apb.write_alloc(index, alloc)
    await env.apb.write_reg("ALLOC_COUNT", 5)
    await env.apb.write_reg("ARM", 1)
    send_channels(env, scenario, table[:3], slot=3)
    await env.ch.wait_idle(40000)
    env.timer.schedule(env.clock.cycle() + 20, slot=True)
    send_symbol(env, scenario, table, 3, 0)
    await env.re.wait_idle(period * 3)
    await env.wait_llr_idle()

    irq_status = await env.apb.read_reg("IRQ_STATUS")
    irq = int(dut.irq.value)
    status = await env.apb.read_reg("STATUS")
    expected_status = ((1 << spec.SLV_ST_ACTIVE) | (3 << spec.SLV_ST_ACT_SLOT_LSB) | (3 << spec.SLV_ST_PEND_SLOT_LSB)
                       | (3 << spec.SLV_ST_ACT_COUNT_LSB))
    cocotb.log.info("measured: STATUS 0x%08x after the slot 3 commit, expected 0x%08x", status, expected_status)
    board = await finish(env, check_timing=True)
    slots = sorted({(t.slot, t.entry.rnti) for t in board.model.tiles})
    cocotb.log.info("measured: (slot, rnti) pairs detected %s, IRQ_STATUS 0x%x, irq %d", slots, irq_status, irq)
    assert {rnti for slot, rnti in slots if slot == 1} == {0x99, 0x21, 0x22}
    assert not any(slot == 2 for slot, _ in slots)
    assert (irq_status >> spec.SLV_IRQ_INVALID_DESC) & 1 and irq == 1
    assert status == expected_status


@cocotb.test()
async def framing_errors(dut):
    sink = SlvEnv.random_pacing(0.7, SEED_FRAMING_SINK)
    env, scenario = await bring_up(dut, SEED_FRAMING, sink)
    allocs = [Allocation(0x0F01, 10, 4, layers=2, mod=QPSK), Allocation(0x0F02, 100, 2, layers=4, mod=QAM16)]
    await env.apb.program_slot(allocs)
    send_channels(env, scenario, allocs, slot=0)
    await env.ch.wait_idle(40000)

    # symbol 0 normal, 1 without TLAST and three stray beats, 2 with an early TLAST,
    # 3 cut by the index of 4, then 6 out of sequence
    env.timer.run(env.clock.cycle() + 10, slots=1, symbol_period=full_band_alloc_cycles(allocs))
    await env.timer.wait_strobe()
    send_symbol(env, scenario, allocs, 0, 0)
    send_symbol(env, scenario, allocs, 0, 1, tlast_at=None)
    env.re.send_symbol(1, length=3, tlast_at=2, first_subcarrier=0)
    send_symbol(env, scenario, allocs, 0, 2, length=151, tlast_at=150)
    send_symbol(env, scenario, allocs, 0, 3, length=140, tlast_at=None)
    send_symbol(env, scenario, allocs, 0, 4)
    send_symbol(env, scenario, allocs, 0, 6)
    await env.re.wait_idle(14 * 20000)
    await env.wait_llr_idle()
    board = await finish(env, check_timing=False)
    counters = board.model.counters
    cocotb.log.info("measured: model counts TLAST missing %d, early end %d, out of sequence %d, erased %d",
                    counters["TLAST_MISSING"], counters["EARLY_END"], counters["SYM_SEQ"], counters["ERASED_TILE"])
    assert (counters["TLAST_MISSING"], counters["EARLY_END"], counters["SYM_SEQ"]) == (1, 2, 1)


@cocotb.test()
async def missing_tlast_on_symbol_13(dut):
    env, scenario = await bring_up(dut, SEED_SYMBOL13)
    first = [Allocation(0x1301, 0, 3, layers=2, mod=QAM16)]
    second = [Allocation(0x1302, 0, 2, layers=4, mod=QPSK), Allocation(0x1303, 272, 1, layers=1, mod=QAM64)]
    await env.apb.program_slot(first)
    send_channels(env, scenario, first, slot=0)
    await env.ch.wait_idle(40000)

    # slot 0 strobes all at once, symbol 13 has no TLAST
    for symbol in range(spec.SYMBOLS_PER_SLOT):
        env.timer.schedule(env.clock.cycle() + 10 + 4 * symbol, slot=symbol == 0)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, first, 0, 0)
    send_symbol(env, scenario, first, 0, 13, tlast_at=None)
    await env.apb.program_slot(second)
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 100, 30000, "symbol 13 started")
    send_channels(env, scenario, second, slot=1)
    await env.ch.wait_idle(40000)

    # slot 1 right behind it
    send_symbol(env, scenario, second, 1, 0)
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    board = await finish(env, check_timing=True)
    slot1 = [t for t in board.model.tiles if t.slot == 1]
    cocotb.log.info("measured: %d tiles of slot 1 symbol 0 predicted, %d erased", len(slot1),
                    sum(t.erase for t in slot1))
    assert len(slot1) == 9 and not any(t.erase for t in slot1)


async def allocation_order(dut, name, seed):
    """One slot of an alloc_order.csv case after reset, one full symbol, and the commit's outcome."""
    env, scenario = await bring_up(dut, seed)
    case = allocation_case(ORDER_CASES, name)
    await env.apb.program_slot(case.table)
    send_channels(env, scenario, case.table, slot=0, skip=case.skipped())
    await env.ch.wait_idle(40000)
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, case.table, 0, 0)
    await env.re.wait_idle(20000)
    await env.wait_llr_idle()

    status = await env.apb.read_reg("STATUS")
    active_words = [(await env.apb.read(spec.SLV_REG_ACTIVE_BASE + 4 * word)).data for word in range(TABLE_WORDS)]
    counters = await env.apb.read_counters()
    board = Scoreboard(env)
    board.predict()
    model = board.model
    assert model.active is not None, "the model saw no commit"
    errors = []

    # the model against the case
    modelled = [entry for entry, alloc in enumerate(model.active.entries) if alloc is not None]
    if modelled != case.active:
        errors.append(f"model: entries {modelled} active, the case expects {case.active}")
    invalid = len(case.table) - len(case.active)
    if counters["INVALID_DESC"] != invalid:
        errors.append(f"INVALID_DESC reads {counters['INVALID_DESC']}, expected {invalid}")

    # active table and STATUS
    for entry in range(spec.SLV_NUM_ALLOC):
        alloc = model.active.entries[entry] if entry < len(model.active.entries) else None
        want = descriptor_words(alloc) if alloc is not None else [0] * spec.SLV_DW_PER_ENTRY
        got = active_words[spec.SLV_DW_PER_ENTRY * entry:spec.SLV_DW_PER_ENTRY * (entry + 1)]
        if got != want:
            errors.append(f"ACTIVE entry {entry} reads {[f'0x{w:08x}' for w in got]}, "
                          f"expected {[f'0x{w:08x}' for w in want]}")
    expected_status = ((int(model.armed) << spec.SLV_ST_ARMED) | (1 << spec.SLV_ST_ACTIVE)
                       | (int(model.pending is not None) << spec.SLV_ST_PENDING)
                       | (model.active.slot << spec.SLV_ST_ACT_SLOT_LSB)
                       | (model.active.slot << spec.SLV_ST_PEND_SLOT_LSB) | (len(modelled) << spec.SLV_ST_ACT_COUNT_LSB))
    if status != expected_status:
        errors.append(f"STATUS reads 0x{status:08x}, expected 0x{expected_status:08x}")

    # exactly the active entries' tiles, unerased, each ending with TLAST
    plan = []
    for entry in case.active:
        alloc = case.table[entry]
        vectors = bin(alloc.vmask(0)).count("1")
        beats = len(alloc.tiles()) * spec.tile_beats(vectors, alloc.layers, alloc.mod) if vectors else 0
        plan += [(entry, alloc.rnti, position == beats - 1) for position in range(beats)]
    observed = env.sink.beats
    if len(observed) != len(plan):
        errors.append(f"{len(observed)} LLR beats, expected {len(plan)} for the tiles of entries {case.active}")
    for position, beat in enumerate(observed):
        if position >= len(plan):
            errors.append(f"LLR beat {position} beyond the active entries' tiles: RNTI 0x{beat.rnti:03X}, "
                          f"TLAST {int(beat.last)}, erased {int(beat.erase)}")
            break
        entry, rnti, last = plan[position]
        if (beat.rnti, beat.last, beat.erase) != (rnti, last, False):
            errors.append(f"LLR beat {position}: RNTI 0x{beat.rnti:03X}, TLAST {int(beat.last)}, erased "
                          f"{int(beat.erase)}, expected entry {entry} with RNTI 0x{rnti:03X}, TLAST {int(last)}, "
                          "not erased")
            break

    cocotb.log.info("measured: STATUS 0x%08x, INVALID_DESC %d, %d LLR beats, TLAST on beats %s", status,
                    counters["INVALID_DESC"], len(observed), [k for k, beat in enumerate(observed) if beat.last])
    env.log_summary()
    board.check(check_timing=True, counters=counters, extra_errors=errors)


@cocotb.test()
async def allocation_order_hidden_by_invalid_entry(dut):
    await allocation_order(dut, "overlap_hidden_by_invalid_entry", SEED_ORDER_INVALID)


@cocotb.test()
async def allocation_order_hidden_by_empty_entry(dut):
    await allocation_order(dut, "overlap_hidden_by_empty_entry", SEED_ORDER_EMPTY)


@cocotb.test()
async def allocation_order_restored_after_hidden_entry(dut):
    await allocation_order(dut, "in_order_after_hidden_overlap", SEED_ORDER_RESTORED)


def run(testcase, seed):
    run_top("test_top_functional", Path(__file__).parent, testcase, seed)


def test_mixed_allocations_one_symbol():
    run("mixed_allocations_one_symbol", SEED_MIXED)


def test_dmrs_modes_backpressure():
    run("dmrs_modes_backpressure", SEED_DMRS)


def test_allocation_tables_and_commit():
    run("allocation_tables_and_commit", SEED_TABLES)


def test_framing_errors():
    run("framing_errors", SEED_FRAMING)


def test_missing_tlast_on_symbol_13():
    run("missing_tlast_on_symbol_13", SEED_SYMBOL13)


def test_allocation_order_hidden_by_invalid_entry():
    run("allocation_order_hidden_by_invalid_entry", SEED_ORDER_INVALID)


def test_allocation_order_hidden_by_empty_entry():
    run("allocation_order_hidden_by_empty_entry", SEED_ORDER_EMPTY)


def test_allocation_order_restored_after_hidden_entry():
    run("allocation_order_restored_after_hidden_entry", SEED_ORDER_RESTORED)
