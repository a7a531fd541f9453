from model import spec_constants as spec
from model.top_model import Allocation, TopModel, compare, check_stream_invariants
from tb.apb import ApbResult, descriptor_words, entry_address
from tb.cases import allocation_case
from tb.chan_source import ChannelBeat, pack_channel_row
from tb.llr_sink import LlrBeat
from tb.radio_timer import Strobe
from tb.re_source import ReBeat

RESETS = [(0, 5, 9)]
STROBE_TIME = 1000
ORDER_CASES = ("overlap_hidden_by_invalid_entry", "overlap_hidden_by_empty_entry", "in_order_after_hidden_overlap")


class Timeline:
    """Hand-made monitor logs for the model, one event per cycle unless told."""

    def __init__(self):
        self.apb, self.strobes, self.re, self.ch = [], [], [], []
        self.cycle = 10

    def program(self, allocs, arm=True):
        for index, alloc in enumerate(allocs):
            for word, value in enumerate(descriptor_words(alloc)):
                self.apb.append(ApbResult(True, entry_address(spec.SLV_REG_SHADOW_BASE, index, word), value,
                                          False, self.tick()))
        self.apb.append(ApbResult(True, spec.SLV_REG_ALLOC_COUNT, len(allocs), False, self.tick()))
        if arm:
            self.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, self.tick()))

    def tick(self, count=1):
        self.cycle += count
        return self.cycle

    def strobe(self, slot=False):
        cycle = self.tick()
        self.strobes.append(Strobe(cycle, slot, STROBE_TIME + cycle))
        return cycle

    def packet(self, alloc, first_tile, tiles, slot, nvar=0x100, keep=None):
        beats = []
        for tile in range(tiles):
            for row in range(4):
                beats.append(ChannelBeat(pack_channel_row([(row + 1, tile)] * 4), alloc, first_tile, nvar, slot))
        beats[0].sop = True
        beats[-1].last = True
        for beat in beats[:keep]:
            beat.cycle = self.tick()
            self.ch.append(beat)

    def symbol(self, index, length=spec.SLV_NUM_SC, tlast_at=spec.SLV_NUM_SC - 1):
        beats = []
        for subcarrier in range(length):
            beat = ReBeat(subcarrier, index, subcarrier == tlast_at, subcarrier, self.tick())
            beats.append(beat)
        self.re.extend(beats)
        return beats

    def run(self, model=None):
        model = model or TopModel(llr_values=False)
        expected = model.run(self.apb, self.strobes, self.re, self.ch, RESETS)
        return model, expected


def packets(expected):
    sizes, count = [], 0
    for beat in expected:
        count += bin(beat.keep).count("1")
        if beat.last:
            sizes.append((beat.tile.entry.rnti, beat.tile.symbol, count))
            count = 0
    return sizes


def test_two_allocations_dmrs_and_timing():
    timeline = Timeline()
    first = Allocation(0x1111, 0, 2, layers=4, mod=spec.SLV_MOD_QPSK)
    second = Allocation(0x2222, 10, 3, layers=2, mod=spec.SLV_MOD_QAM16, dmrs_mask=0b100, dmrs_mode=1)
    third = Allocation(0x3333, 20, 1, layers=1, mod=spec.SLV_MOD_QAM256, dmrs_mask=0b100, dmrs_mode=0)
    timeline.program([first, second, third])
    timeline.packet(0, 0, 6, slot=0)
    timeline.packet(1, 30, 9, slot=0)
    timeline.packet(2, 60, 3, slot=0)
    timeline.tick(10)
    model, expected = timeline.run()
    assert model.pending is None and model.active is None and len(model.write_bank.tiles) == 18

    timeline.strobe(slot=True)
    for index in range(3):
        timeline.symbol(index)
        timeline.strobe()
    model, expected = timeline.run()
    assert [commit[1] for commit in model.commits] == [0]
    assert not model.violations, model.violations
    sizes = packets(expected)
    assert sizes[:3] == [(0x1111, 0, 6 * 4 * 4 * 2), (0x2222, 0, 9 * 4 * 2 * 4), (0x3333, 0, 3 * 4 * 1 * 8)]
    assert (0x2222, 2, 9 * 2 * 2 * 4) in sizes
    assert not any(rnti == 0x3333 and symbol == 2 for rnti, symbol, _ in sizes)
    assert [t.vmask for t in model.tiles if t.symbol == 2 and t.entry.rnti == 0x2222] == [0b1010] * 9
    tile = model.tiles[0]
    last_beat = [e for e in expected if e.tile is tile][-1]
    assert last_beat.cycle == tile.issue_cycle + spec.TILE_LATENCY
    assert tile.issue_cycle == timeline.re[3].cycle


def test_missing_channel_is_erased_with_zero_llrs():
    timeline = Timeline()
    timeline.program([Allocation(7, 0, 1, layers=1)])
    timeline.packet(0, 0, 2, slot=0)
    timeline.strobe(slot=True)
    timeline.symbol(0)
    model, expected = timeline.run()
    assert [t.erase for t in model.tiles] == [False, False, True]
    assert model.counters["ERASED_TILE"] == 1
    assert all(e.llrs == [0] * bin(e.keep).count("1") for e in expected if e.tile.erase)


def test_early_tlast_and_new_index_keep_packet_length():
    timeline = Timeline()
    timeline.program([Allocation(7, 100, 4, layers=2, mod=spec.SLV_MOD_QAM64)])
    timeline.packet(0, 300, 12, slot=0)
    timeline.strobe(slot=True)
    timeline.symbol(0, length=1210, tlast_at=1209)
    timeline.strobe()
    timeline.symbol(1, length=1205, tlast_at=None)
    timeline.strobe()
    timeline.symbol(2)
    model, expected = timeline.run()
    assert model.counters["EARLY_END"] == 2
    assert model.counters["SYM_SEQ"] == 0
    sizes = packets(expected)
    assert [s[2] for s in sizes] == [12 * 4 * 2 * 6] * 3
    erased = [t.tile for t in model.tiles if t.erase]
    assert erased == list(range(302, 312)) + list(range(301, 312))
    assert all(t.issue_cycle is None for t in model.tiles if t.erase)


def test_missing_tlast_drops_same_index():
    timeline = Timeline()
    timeline.program([Allocation(7, 0, 1, layers=1)])
    timeline.packet(0, 0, 3, slot=0)
    timeline.strobe(slot=True)
    timeline.symbol(0, tlast_at=None)
    timeline.symbol(0, length=5, tlast_at=4)
    timeline.strobe()
    timeline.symbol(1)
    model, expected = timeline.run()
    assert model.counters["TLAST_MISSING"] == 1
    assert [(t.symbol, t.tile) for t in model.tiles] == [(0, 0), (0, 1), (0, 2), (1, 0), (1, 1), (1, 2)]


def test_out_of_sequence_index_and_late_channel():
    timeline = Timeline()
    timeline.program([Allocation(7, 0, 1, layers=1)])
    timeline.packet(0, 0, 3, slot=0)
    timeline.strobe(slot=True)
    timeline.strobe()
    timeline.strobe()
    timeline.symbol(0)
    timeline.symbol(2)
    timeline.packet(0, 0, 3, slot=0)
    model, expected = timeline.run()
    assert model.counters["SLOT_SKIPPED"] == 0
    assert model.counters["SYM_SEQ"] == 1
    assert model.counters["LATE_CHAN"] == 1
    assert [t.symbol for t in model.tiles] == [0, 0, 0, 2, 2, 2]


def test_skipped_slot_retags_write_bank():
    timeline = Timeline()
    timeline.program([Allocation(7, 0, 1, layers=1)])
    timeline.strobe(slot=True)
    timeline.symbol(0)
    timeline.packet(0, 0, 3, slot=1)
    timeline.program([Allocation(9, 0, 1, layers=1)])
    timeline.strobe(slot=True)
    timeline.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, timeline.tick()))
    timeline.strobe(slot=True)
    timeline.symbol(0)
    model, expected = timeline.run()
    assert model.counters["SLOT_SKIPPED"] == 1
    assert [(t.slot, t.entry.rnti, t.erase) for t in model.tiles][-3:] == [(2, 9, True)] * 3


def test_invalid_descriptors_are_counted_and_skipped():
    timeline = Timeline()
    good = Allocation(1, 0, 2)
    overlapping = Allocation(2, 1, 2)
    no_layers = Allocation(3, 10, 2, layers=0)
    past_band = Allocation(4, 272, 2)
    too_long = Allocation(5, 280 - 7, 1, start_sym=10, sym_count=5)
    timeline.program([good, overlapping, no_layers, past_band, too_long])
    timeline.strobe(slot=True)
    timeline.symbol(0)
    model, expected = timeline.run()
    assert model.counters["INVALID_DESC"] == 4
    assert {t.entry.rnti for t in model.tiles} == {1}


def test_allocation_order_against_every_earlier_end():
    for name in ORDER_CASES:
        case = allocation_case("alloc_order.csv", name)
        timeline = Timeline()
        timeline.program(case.table)
        timeline.strobe(slot=True)
        timeline.symbol(0)
        model, _ = timeline.run()
        active = [entry for entry, alloc in enumerate(model.active.entries) if alloc is not None]
        assert active == case.active, name
        assert model.counters["INVALID_DESC"] == len(case.table) - len(case.active), name
        assert {t.entry.rnti for t in model.tiles} == {case.table[entry].rnti for entry in case.active}, name


def test_source_ahead_of_strobe_is_a_violation():
    timeline = Timeline()
    timeline.program([Allocation(1, 0, 2)])
    timeline.strobe(slot=True)
    timeline.symbol(0)
    timeline.symbol(1)
    model, _ = timeline.run()
    assert any("before its strobe" in v for v in model.violations)


def test_compare_finds_each_kind_of_fault():
    timeline = Timeline()
    timeline.program([Allocation(1, 0, 1, layers=3, mod=spec.SLV_MOD_QAM64)])
    timeline.strobe(slot=True)
    timeline.symbol(0)
    model, expected = timeline.run()
    good = [LlrBeat(0, e.keep, e.last, e.user, e.cycle) for e in expected]
    for beat, prediction in zip(good, expected):
        prediction.llrs = [0] * bin(prediction.keep).count("1")
    assert compare(expected, good, RESETS, check_timing=True).errors == []
    assert not check_stream_invariants(good, RESETS)
    for fault in ("keep", "last", "user", "cycle", "data", "drop"):
        bad = [LlrBeat(b.data, b.keep, b.last, b.user, b.cycle) for b in good]
        if fault == "keep":
            bad[-1].keep >>= 1
        elif fault == "last":
            bad[0].last = True
        elif fault == "user":
            bad[1].user ^= 1 << spec.SLV_LU_SLOT_LSB
        elif fault == "cycle":
            bad[2].cycle += 1
        elif fault == "data":
            bad[0].data = 1
        else:
            bad.pop(3)
        assert compare(expected, bad, RESETS, check_timing=True).errors, fault


def test_writes_at_the_slot_strobe():
    timeline = Timeline()
    timeline.program([Allocation(7, 0, 1, layers=1)])
    strobe = timeline.cycle + 5
    timeline.apb.append(ApbResult(True, entry_address(spec.SLV_REG_SHADOW_BASE, 0, 0), 0x0000_0008, False, strobe))
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, 0x40, False, strobe))
    timeline.strobes.append(Strobe(strobe, True, STROBE_TIME))
    timeline.cycle = strobe
    timeline.symbol(0)
    timeline.apb.append(ApbResult(True, spec.SLV_REG_SLOT_NEXT, 0x80, False, timeline.tick()))
    timeline.apb.append(ApbResult(True, spec.SLV_REG_ARM, 1, False, timeline.tick()))
    timeline.strobe(slot=True)
    timeline.symbol(0)
    model, _ = timeline.run()
    assert [(t.slot, t.entry.rnti) for t in model.tiles] == [(0, 8)] * 3 + [(0x80, 8)] * 3


def test_latency_figure_matches_the_design_statement():
    assert spec.TILE_LATENCY == spec.SLV_TILE_LAT
