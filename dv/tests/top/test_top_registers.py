import random
from pathlib import Path

import cocotb

from model import spec_constants as spec
from model.top_model import Allocation
from tb import SlvEnv
from tb.apb import COUNTERS, descriptor_words, entry_address
from tb.runner import run_top

SEED_REGISTERS = 5101
SEED_SHADOW_PATTERN = 5102
SEED_EVENT_REGISTERS = 5103

UNMAPPED = [0x084, 0x0F8, 0x0FC, 0x800, 0xFFC]
HOLES = [0x084, 0x088, 0x0A0, 0x0F0, 0x0FC, 0x800, 0x804, 0xA00, 0xC3C, 0xFF0, 0xFFC]
EVENT_COUNTER_RANGE = range(spec.SLV_CNT_LATE_INPUT, spec.SLV_NUM_CNT)
TABLE_WORDS = spec.SLV_NUM_ALLOC * spec.SLV_DW_PER_ENTRY


def random_allocation(rng):
    return Allocation(rnti=rng.randrange(1 << 16), start_prb=rng.randrange(1 << spec.SLV_PRB_W),
                      prb_count=rng.randrange(1 << spec.SLV_PRB_W), start_sym=rng.randrange(16),
                      sym_count=rng.randrange(16), dmrs_mask=rng.randrange(1 << 14), dmrs_mode=rng.randrange(2),
                      layers=rng.randrange(8), mod=rng.randrange(4), scale=rng.randrange(256),
                      deadline=rng.randrange(1 << 16))


@cocotb.test()
async def registers_first_access_and_map(dut):
    env = SlvEnv(dut)
    env.clock.start()
    env.apb.start()
    env.timer.start()
    env.re.start()
    env.ch.start()
    env.sink.start()
    reset = cocotb.start_soon(env.reset())
    await env.clock.edge(2)
    first = await env.apb.read(spec.SLV_REG_ID)
    await reset
    cocotb.log.info("measured: first APB read completed in cycle %d, ports ready from cycle %d",
                    first.cycle, env.clock.ready_cycle)
    assert first.cycle == env.clock.ready_cycle, "an access waiting over the release must complete on the ready edge"
    assert first.data == spec.SLV_ID_VALUE and not first.slverr
    # block code and release 1.0 as the register map gives them
    assert (first.data >> 16, (first.data >> 8) & 0xFF, first.data & 0xFF) == (0x534C, 1, 0)

    errors = []

    def expect(result, data=None, slverr=False, what=""):
        if result.slverr != slverr:
            errors.append(f"{what} 0x{result.addr:03x}: PSLVERR {int(result.slverr)}, expected {int(slverr)}")
        if data is not None and not result.write and result.data != data:
            errors.append(f"{what} 0x{result.addr:03x}: read 0x{result.data:08x}, expected 0x{data:08x}")

    # reset values
    expect(await env.apb.read(spec.SLV_REG_STATUS), 0, what="STATUS after reset")
    expect(await env.apb.read(spec.SLV_REG_IRQ_STATUS), 0, what="IRQ_STATUS after reset")
    expect(await env.apb.read(spec.SLV_REG_ALLOC_COUNT), 0, what="ALLOC_COUNT after reset")
    expect(await env.apb.read(spec.SLV_REG_SLOT_NEXT), 0, what="SLOT_NEXT after reset")
    for name, index in COUNTERS.items():
        expect(await env.apb.read(spec.SLV_REG_CNT_BASE + 4 * index), 0, what=f"counter {name}")
    for base, name in ((spec.SLV_REG_ACTIVE_BASE, "active"), (spec.SLV_REG_PENDING_BASE, "pending")):
        for word in range(TABLE_WORDS):
            expect(await env.apb.read(base + 4 * word), 0, what=f"{name} table")

    # read and write registers
    for addr, value in ((spec.SLV_REG_ALLOC_COUNT, 16), (spec.SLV_REG_IRQ_MASK, (1 << spec.SLV_NUM_IRQ) - 1),
                        (spec.SLV_REG_SLOT_NEXT, 0x5A)):
        expect(await env.apb.write(addr, value), what="write")
        expect(await env.apb.read(addr), value, what="read back")
    expect(await env.apb.write(spec.SLV_REG_SLOT_NEXT, 0), what="write")
    expect(await env.apb.write(spec.SLV_REG_IRQ_MASK, 0), what="write")
    expect(await env.apb.write(spec.SLV_REG_IRQ_STATUS, 0), what="write")
    expect(await env.apb.write(spec.SLV_REG_CNT_CLEAR, (1 << spec.SLV_NUM_CNT) - 1), what="write")
    expect(await env.apb.read(spec.SLV_REG_ARM), what="read")
    expect(await env.apb.read(spec.SLV_REG_IRQ_MASK), 0, what="read back")

    # every shadow word
    rng = random.Random(SEED_SHADOW_PATTERN)
    shadow = []
    for index in range(spec.SLV_NUM_ALLOC):
        words = descriptor_words(random_allocation(rng))
        shadow.append(words)
        for word, value in enumerate(words):
            expect(await env.apb.write(entry_address(spec.SLV_REG_SHADOW_BASE, index, word), value), what="shadow")
    for index in range(spec.SLV_NUM_ALLOC):
        for word, value in enumerate(shadow[index]):
            expect(await env.apb.read(entry_address(spec.SLV_REG_SHADOW_BASE, index, word)), value,
                   what=f"shadow entry {index} word {word}")

    # read-only registers refuse writes and keep their value
    read_only = [spec.SLV_REG_ID, spec.SLV_REG_STATUS, spec.SLV_REG_CNT_BASE,
                 spec.SLV_REG_CNT_BASE + 4 * (spec.SLV_NUM_CNT - 1), spec.SLV_REG_ACTIVE_BASE,
                 spec.SLV_REG_ACTIVE_BASE + 4 * (TABLE_WORDS - 1), spec.SLV_REG_PENDING_BASE,
                 spec.SLV_REG_PENDING_BASE + 4 * (TABLE_WORDS - 1)]
    for addr in read_only:
        expect(await env.apb.write(addr, 0xFFFFFFFF), slverr=True, what="write to read-only")
    expect(await env.apb.read(spec.SLV_REG_ID), spec.SLV_ID_VALUE, what="ID after write")
    expect(await env.apb.read(spec.SLV_REG_STATUS), 0, what="STATUS after write")
    expect(await env.apb.read(spec.SLV_REG_CNT_BASE), 0, what="counter after write")
    expect(await env.apb.read(spec.SLV_REG_ACTIVE_BASE), 0, what="active table after write")

    # byte strobes, count limit, misaligned addresses
    expect(await env.apb.write(spec.SLV_REG_ALLOC_COUNT, 5, strb=0b1110), what="write without lane 0")
    expect(await env.apb.read(spec.SLV_REG_ALLOC_COUNT), 16, what="ALLOC_COUNT kept by PSTRB")
    expect(await env.apb.write(spec.SLV_REG_ALLOC_COUNT, 17), slverr=True, what="ALLOC_COUNT above 16")
    expect(await env.apb.write(spec.SLV_REG_ALLOC_COUNT, 32), slverr=True, what="ALLOC_COUNT of 32")
    shadow_word = entry_address(spec.SLV_REG_SHADOW_BASE, 1, 3)
    expect(await env.apb.write(shadow_word, 0xA5A5_5A5A, strb=0b0101), what="shadow byte write")
    merged = (shadow[1][3] & 0xFF00_FF00) | 0x00A5_005A
    expect(await env.apb.read(shadow_word), merged, what="shadow after byte write")
    shadow[1][3] = merged
    for addr in (spec.SLV_REG_ALLOC_COUNT + 1, spec.SLV_REG_SHADOW_BASE + 2, spec.SLV_REG_ID + 3):
        expect(await env.apb.read(addr), slverr=True, what="misaligned read")
        expect(await env.apb.write(addr, 0), slverr=True, what="misaligned write")
    expect(await env.apb.read(spec.SLV_REG_CNT_CLEAR), 0, what="write-only CNT_CLEAR")
    expect(await env.apb.write(spec.SLV_REG_ARM, 1), what="arm")
    expect(await env.apb.read(spec.SLV_REG_ARM), 1, what="ARM read back")
    expect(await env.apb.read(spec.SLV_REG_STATUS), 1 << spec.SLV_ST_ARMED, what="STATUS armed")
    expect(await env.apb.write(spec.SLV_REG_ARM, 0), what="disarm")
    expect(await env.apb.read(spec.SLV_REG_STATUS), 0, what="STATUS disarmed")

    # unmapped addresses
    for addr in UNMAPPED:
        expect(await env.apb.read(addr), slverr=True, what="unmapped read")
        expect(await env.apb.write(addr, 0xFFFFFFFF), slverr=True, what="unmapped write")
    expect(await env.apb.read(spec.SLV_REG_ALLOC_COUNT), 16, what="ALLOC_COUNT after refused writes")
    expect(await env.apb.read(entry_address(spec.SLV_REG_SHADOW_BASE, 0)), shadow[0][0], what="shadow after refused")
    expect(await env.apb.read(spec.SLV_REG_STATUS), 0, what="STATUS after refused writes")
    assert int(dut.irq.value) == 0, "irq with nothing pending"

    cocotb.log.info("measured: %d APB transfers, %d disagreements", len(env.apb.log), len(errors))
    for text in errors:
        cocotb.log.error("%s", text)
    assert not errors, errors[0]


@cocotb.test()
async def registers_access_on_ready_edge(dut):
    env = SlvEnv(dut)
    await env.start()
    await env.reset()
    ready = env.clock.ready_cycle
    await env.clock.wait_cycle(ready - 3)
    write = await env.apb.write(spec.SLV_REG_ALLOC_COUNT, 7)
    read = await env.apb.read(spec.SLV_REG_ALLOC_COUNT)
    cocotb.log.info("measured: write with its access phase on the ready edge completed in cycle %d (ready %d)",
                    write.cycle, ready)
    assert write.cycle == ready and not write.slverr
    assert read.data == 7 and not read.slverr


@cocotb.test()
async def registers_event_map(dut):
    env = SlvEnv(dut)
    await env.start()
    errors = []

    def expect(result, data=None, slverr=False, what=""):
        if result.slverr != slverr:
            errors.append(f"{what} 0x{result.addr:03x}: PSLVERR {int(result.slverr)}, expected {int(slverr)}")
        if data is not None and not result.write and result.data != data:
            errors.append(f"{what} 0x{result.addr:03x}: read 0x{result.data:08x}, expected 0x{data:08x}")

    # reset values
    expect(await env.apb.read(spec.SLV_REG_IN_DEADLINE), spec.SLV_IN_DEADLINE_RESET, what="IN_DEADLINE after reset")
    expect(await env.apb.read(spec.SLV_REG_EVLOG_STATUS), 0, what="EVLOG_STATUS after reset")
    for word in range(4):
        expect(await env.apb.read(spec.SLV_REG_EVLOG_DATA0 + 4 * word), 0, what=f"EVLOG_DATA{word} when empty")
    for index in EVENT_COUNTER_RANGE:
        expect(await env.apb.read(spec.SLV_REG_CNT_BASE + 4 * index), 0, what=f"counter {index} after reset")

    # IN_DEADLINE is 16 bits wide and follows the byte strobes
    expect(await env.apb.write(spec.SLV_REG_IN_DEADLINE, 0x1234_5678), what="IN_DEADLINE write")
    expect(await env.apb.read(spec.SLV_REG_IN_DEADLINE), 0x5678, what="IN_DEADLINE upper bits")
    expect(await env.apb.write(spec.SLV_REG_IN_DEADLINE, 0x0000_AB00, strb=0b0010), what="IN_DEADLINE lane 1")
    expect(await env.apb.read(spec.SLV_REG_IN_DEADLINE), 0xAB78, what="IN_DEADLINE after lane 1")
    expect(await env.apb.write(spec.SLV_REG_IN_DEADLINE, 0xFFFF_00CD, strb=0b1101), what="IN_DEADLINE lanes 0, 2, 3")
    expect(await env.apb.read(spec.SLV_REG_IN_DEADLINE), 0xABCD, what="IN_DEADLINE after lanes 0, 2, 3")
    expect(await env.apb.write(spec.SLV_REG_IN_DEADLINE, 0), what="IN_DEADLINE zero")
    expect(await env.apb.read(spec.SLV_REG_IN_DEADLINE), 0, what="IN_DEADLINE zero")

    # EVLOG_STATUS takes writes without error and changes nothing while no record was lost
    expect(await env.apb.write(spec.SLV_REG_EVLOG_STATUS, 0xFFFF_FFFF), what="EVLOG_STATUS write")
    expect(await env.apb.read(spec.SLV_REG_EVLOG_STATUS), 0, what="EVLOG_STATUS after write")

    # the records and counters are read-only, and a refused write removes nothing
    for word in range(4):
        expect(await env.apb.write(spec.SLV_REG_EVLOG_DATA0 + 4 * word, 0xFFFF_FFFF), slverr=True,
               what=f"write to EVLOG_DATA{word}")
    for index in EVENT_COUNTER_RANGE:
        expect(await env.apb.write(spec.SLV_REG_CNT_BASE + 4 * index, 0xFFFF_FFFF), slverr=True,
               what=f"write to counter {index}")
        expect(await env.apb.read(spec.SLV_REG_CNT_BASE + 4 * index), 0, what=f"counter {index} after write")
    expect(await env.apb.write(spec.SLV_REG_CNT_CLEAR, 0x1F00, strb=0b0010), what="CNT_CLEAR of counters 8 to 12")

    # IRQ bits 6 to 8 and 10 in mask and status
    event_bits = sum(1 << bit for bit in (spec.SLV_IRQ_LATE_INPUT, spec.SLV_IRQ_LATE_OUTPUT, spec.SLV_IRQ_EVLOG_LOST,
                                          spec.SLV_IRQ_STATS_DROPPED))
    expect(await env.apb.write(spec.SLV_REG_IRQ_MASK, event_bits), what="IRQ_MASK bits 6 to 8 and 10")
    expect(await env.apb.read(spec.SLV_REG_IRQ_MASK), event_bits, what="IRQ_MASK read back")
    expect(await env.apb.write(spec.SLV_REG_IRQ_MASK, 0xFFFF_FFFF, strb=0b0001), what="IRQ_MASK lane 0")
    expect(await env.apb.read(spec.SLV_REG_IRQ_MASK), 0xFF | event_bits, what="IRQ_MASK after lane 0")
    expect(await env.apb.write(spec.SLV_REG_IRQ_STATUS, 0xFFFF_FFFF), what="IRQ_STATUS clear")
    expect(await env.apb.read(spec.SLV_REG_IRQ_STATUS), 0, what="IRQ_STATUS with nothing set")
    irq = int(dut.irq.value)

    # holes of the new map, misaligned addresses, and nothing changed by them
    expect(await env.apb.write(spec.SLV_REG_IN_DEADLINE, 0x0321), what="IN_DEADLINE")
    for addr in HOLES:
        expect(await env.apb.read(addr), slverr=True, what="hole read")
        expect(await env.apb.write(addr, 0xFFFF_FFFF), slverr=True, what="hole write")
    for addr in (spec.SLV_REG_IN_DEADLINE + 1, spec.SLV_REG_EVLOG_STATUS + 2, spec.SLV_REG_EVLOG_DATA0 + 3,
                 spec.SLV_REG_CNT_BASE + 4 * spec.SLV_CNT_LATE_OUTPUT + 1):
        expect(await env.apb.read(addr), slverr=True, what="misaligned read")
        expect(await env.apb.write(addr, 0), slverr=True, what="misaligned write")
    expect(await env.apb.read(spec.SLV_REG_IN_DEADLINE), 0x0321, what="IN_DEADLINE after refused accesses")
    expect(await env.apb.read(spec.SLV_REG_EVLOG_STATUS), 0, what="EVLOG_STATUS after refused accesses")
    expect(await env.apb.read(spec.SLV_REG_IRQ_MASK), 0xFF | event_bits, what="IRQ_MASK after refused accesses")

    # a reset puts IN_DEADLINE back
    await env.reset()
    expect(await env.apb.read(spec.SLV_REG_IN_DEADLINE), spec.SLV_IN_DEADLINE_RESET, what="IN_DEADLINE after reset")
    expect(await env.apb.read(spec.SLV_REG_IRQ_MASK), 0, what="IRQ_MASK after reset")

    cocotb.log.info("measured: %d APB transfers, irq %d with nothing set, %d disagreements", len(env.apb.log), irq,
                    len(errors))
    for text in errors:
        cocotb.log.error("%s", text)
    assert irq == 0, "irq with nothing pending"
    assert not errors, errors[0]


def test_registers_first_access_and_map():
    run_top("test_top_registers", Path(__file__).parent, "registers_first_access_and_map", SEED_REGISTERS)


def test_registers_access_on_ready_edge():
    run_top("test_top_registers", Path(__file__).parent, "registers_access_on_ready_edge", SEED_REGISTERS)


def test_registers_event_map():
    run_top("test_top_registers", Path(__file__).parent, "registers_event_map", SEED_EVENT_REGISTERS)
