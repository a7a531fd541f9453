from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import stats_unit_model as sm
from common import slv_runner

SEED_STATS_UNIT = 5400
SEED_STATS_FORWARD = 5401
SEED_STATS_SLOTS = 5402
SEED_STATS_RELEASE = 5403
SEED_STATS_RESET = 5404
SEED_STATS_REAL_PERM = 5405
SEED_STATS_DROPPED = 5406
SEED_STATS_IRC = 5407

RTL_DIR = slv_runner.RTL
STATS_SOURCES = ("stats/slv_stats.v", "stats/slv_stats_acc.v", "stats/slv_stats_div.v", "stats/slv_stats_form.v",
                 "stats/slv_stats_page.v", "common/slv_ram_1r1w.v", "sim/fakeregfile_128x64.v")
STATS_CHECKERS = ("checkers/slv_stats_chk.sv",)

C = sm.STATS
REC_W = C["SLV_ST_REC_W"]
AE_W = C["SLV_AE_W"]
PUBLISH_AFTER = sm.FORM_WAIT + sm.FORM_CYCLES


def paired(order):
    """Real columns at each sorted real position for a layer order that keeps every layer's I and Q together."""
    return tuple(2 * layer + part for layer in order for part in (0, 1))


IDENTITY = paired((0, 1, 2, 3))
REVERSED = paired((3, 2, 1, 0))


def nrec_code(mant, exp):
    return ((exp & 0x3F) << 16) | mant


def make_record(rng, alloc, slot, layers=4, perm=IDENTITY, erase=0, nrec=None, vmask=0xF, full_scale=False,
                irc=0, wexp=0):
    """Record of a tile as the lane forms it: rows of idle positions carry zeros."""
    rows = 2 * layers
    rdiag = [int(rng.integers(0, 32768 if full_scale else 3000)) if i < rows else 0 for i in range(8)]
    res_max = 4 * 32767 ** 2 if full_scale else 1 << 22
    sig_max = 4 * (32767 * 15) ** 2 if full_scale else 1 << 32
    res = [int(rng.integers(0, res_max + 1)) if i < rows else 0 for i in range(8)]
    sig = [int(rng.integers(0, sig_max + 1)) if i < rows else 0 for i in range(8)]
    if nrec is None:
        nrec = nrec_code(int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-4, 8)))
    word = sm.pack_record(alloc, slot, list(perm), vmask, erase, nrec, rdiag, res, sig, irc=irc, wexp=wexp)
    return word


def make_table(rng, entries):
    """entries: alloc -> (rnti, layers); the other fields are random."""
    word = 0
    table = []
    for a in range(16):
        raw = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62)
        raw &= (1 << AE_W) - 1
        if a in entries:
            rnti, layers = entries[a]
            valid = 1
        else:
            rnti, layers, valid = int(rng.integers(0, 1 << 16)), int(rng.integers(1, 5)), 0
        for lsb, width, value in ((C["SLV_AE_VALID_LSB"], 1, valid), (C["SLV_AE_RNTI_LSB"], 16, rnti),
                                  (C["SLV_AE_LAYERS_LSB"], 3, layers)):
            raw &= ~(((1 << width) - 1) << lsb)
            raw |= value << lsb
        word |= raw << (a * AE_W)
        table.append((valid, rnti, layers))
    return word, table


class Schedule:
    def __init__(self):
        self.records = {}
        self.commits = {}
        self.acks = set()
        self.resets = {}

    def record(self, cycle, lane, word):
        lanes = self.records.setdefault(cycle, {})
        assert lane not in lanes
        lanes[lane] = word

    def commit(self, cycle, slot, table_word, table):
        self.commits[cycle] = (slot, table_word, table)

    def end(self):
        marks = list(self.records) + list(self.commits) + list(self.acks) + list(self.resets)
        return max(marks) + 1


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.lane_st_valid.value = 0
    dut.lane_st_rec.value = 0
    dut.tm_commit.value = 0
    dut.tm_act_slot.value = 0
    dut.host_act_table.value = 0
    dut.host_st_rd_word.value = 0
    dut.host_st_ack.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def run(dut, sched, rng, cycles, stats=None):
    """Drive the schedule and compare every output in every cycle with the model."""
    model = sm.StatsModel()
    stats = stats if stats is not None else {}
    stats.setdefault("publish", [])
    stats.setdefault("overrun", [])
    stats.setdefault("drops", [])
    stats.setdefault("drop_reports", [])
    reset_left = 0
    for t in range(cycles):
        await RisingEdge(dut.clk)
        if t in sched.resets:
            reset_left = sched.resets[t]
        in_reset = reset_left > 0
        dut.rst_n.value = 0 if in_reset else 1
        if in_reset:
            reset_left -= 1
            model.reset()

        lanes = sched.records.get(t, {})
        valid = 0
        rec_bus = 0
        records = []
        for lane in range(3):
            word = lanes.get(lane)
            if word is None:
                word = int(rng.integers(0, 1 << 62)) << (lane * 200)
            else:
                valid |= 1 << lane
                records.append((lane, sm.unpack_record(word)))
            rec_bus |= (word & ((1 << REC_W) - 1)) << (lane * REC_W)
        dut.lane_st_valid.value = valid
        dut.lane_st_rec.value = rec_bus

        commit = sched.commits.get(t)
        dut.tm_commit.value = int(commit is not None)
        if commit is not None:
            dut.tm_act_slot.value = commit[0]
            dut.host_act_table.value = commit[1]
        else:
            dut.tm_act_slot.value = int(rng.integers(0, 256))
            dut.host_act_table.value = int(rng.integers(0, 1 << 62))
        ack = t in sched.acks
        dut.host_st_ack.value = int(ack)
        word_index = (t * 37) % 256
        dut.host_st_rd_word.value = word_index

        await ReadOnly()
        if in_reset:
            continue
        want_word = model.read(word_index)
        want = model.step(records, None if commit is None else (commit[0], commit[2]), ack)
        got = {"ready": int(dut.st_ready.value), "waiting": int(dut.st_waiting.value),
               "seq": int(dut.st_seq.value), "slot": int(dut.st_front_slot.value),
               "publish": int(dut.st_ev_publish.value), "overrun": int(dut.st_ev_overrun.value),
               "drop": int(dut.st_ev_drop.value), "drop_log": int(dut.st_ev_drop_log.value)}
        if want["drop_log"]:
            got.update(drop_alloc=int(dut.st_ev_drop_alloc.value), drop_slot=int(dut.st_ev_drop_slot.value))
        for key, value in got.items():
            assert value == int(want[key]), f"cycle {t}: {key} {value} != {int(want[key])}"
        got_word = int(dut.st_rd_data.value)
        assert got_word == want_word, (f"cycle {t}: page word {word_index} (alloc {word_index // 16} word "
                                       f"{word_index % 16}) {got_word:#x} != {want_word:#x}")
        if want["publish"]:
            stats["publish"].append(t)
        if want["overrun"]:
            stats["overrun"].append(t)
        if want["drop"]:
            stats["drops"].append((t, want["drop"]))
        if want["drop_log"]:
            stats["drop_reports"].append((t, want["drop_alloc"], want["drop_slot"]))
    stats["pages"] = model.pages
    return model


def placements(commits):
    """Placement cycles of pages formed one after another, as the chapter gives them."""
    out = []
    for commit in commits:
        start_cycle = commit + sm.FORM_WAIT if not out else max(commit + sm.FORM_WAIT, out[-1] + 1)
        out.append(start_cycle + sm.FORM_CYCLES)
    return out


def spaced_records(sched, rng, first, last, slot, allocs, spacing=24, **kwargs):
    """One record every `spacing` cycles per lane, lanes a few cycles apart."""
    for cycle in range(first, last, spacing):
        for lane in range(3):
            alloc, layers, perm = allocs[int(rng.integers(0, len(allocs)))]
            sched.record(cycle + 3 * lane, lane, make_record(rng, alloc, slot, layers, perm, **kwargs))


def nonzero_figures(page, alloc, layers):
    words = page["words"][alloc * 16:(alloc + 1) * 16]
    return all(words[2 + layer] and words[6 + layer] for layer in range(layers))


@cocotb.test()
async def stats_forwarding_layers_erased(dut):
    """Back-to-back records of one allocation, reversed permutation, fewer layers, erased tiles, no tiles."""
    rng = np.random.default_rng(SEED_STATS_FORWARD)
    await start(dut)
    sched = Schedule()
    slot = 4
    nrec = nrec_code(0xB000, 3)
    # one allocation from all three lanes in one cycle and in consecutive cycles, full-scale values;
    # the permutations put one layer 1, 2 and 3 update slots apart, which the macro read cannot see
    bursts = [(IDENTITY, paired((3, 0, 1, 2)), paired((2, 3, 0, 1))), (IDENTITY, paired((1, 2, 3, 0)), REVERSED),
              (REVERSED, REVERSED, REVERSED), (paired((0, 2, 1, 3)), paired((3, 1, 0, 2)), paired((2, 0, 3, 1)))]
    for n, base in enumerate((20, 40, 60, 80)):
        for lane in range(3):
            cycle = base if n % 2 == 0 else base + lane
            sched.record(cycle, lane, make_record(rng, 0, slot, 4, bursts[n][lane], nrec=nrec, full_scale=True))
    # two layers (inactive positions keep their own index), erased tiles, an invalid entry with tiles
    spaced_records(sched, rng, 100, 400, slot,
                   [(1, 2, paired((1, 0, 2, 3))), (3, 4, paired((2, 0, 3, 1))), (5, 3, paired((0, 2, 1, 3)))])
    for cycle in range(410, 500, 30):
        sched.record(cycle, 1, make_record(rng, 3, slot, 4, IDENTITY, erase=1))
        sched.record(cycle, 2, make_record(rng, 4, slot, 1, IDENTITY, erase=1))
    table_word, table = make_table(rng, {0: (0x1234, 4), 1: (0x2222, 2), 2: (0x3333, 4), 3: (0x4444, 4),
                                         4: (0x5555, 1), 9: (0x9999, 3)})
    commit = 600
    sched.commit(commit, slot, table_word, table)
    # drain: own slot taken, the other parity taken, the same parity of another slot dropped
    sched.record(commit, 0, make_record(rng, 0, slot, 4, REVERSED, nrec=nrec))
    sched.record(commit + 256, 0, make_record(rng, 1, slot, 2, paired((1, 0, 2, 3))))
    sched.record(commit + 257, 1, make_record(rng, 1, slot, 2, paired((1, 0, 2, 3))))
    sched.record(commit + 100, 2, make_record(rng, 0, slot + 2, 4, IDENTITY))
    sched.record(commit + 120, 2, make_record(rng, 0, slot + 1, 4, IDENTITY))
    sched.acks.add(commit + PUBLISH_AFTER + 40)
    stats = {}
    await run(dut, sched, rng, commit + PUBLISH_AFTER + 60, stats)
    assert stats["publish"] == [commit + PUBLISH_AFTER], stats["publish"]
    page = stats["pages"][0]
    assert page["words"][0 * 16 + 1] & 0xFFFF == 13
    assert page["words"][2 * 16 + 1] == 0 and page["words"][2 * 16] != 0, "allocation without tiles"
    assert all(page["words"][5 * 16 + k] == 0 for k in range(16)), "invalid entry reads zero"
    assert page["words"][3 * 16 + 1] >> 16 == 3 and page["words"][4 * 16 + 1] == 3 << 16
    assert all(page["words"][1 * 16 + 4 + k] == 0 for k in range(2)) and all(
        page["words"][1 * 16 + 8 + k] == 0 for k in range(2)), "layers above the count read zero"
    assert nonzero_figures(page, 0, 4) and nonzero_figures(page, 1, 2)
    assert stats["drops"] == [(commit + 101, 1), (commit + 258, 1)]
    assert stats["drop_reports"] == [(commit + 101, 0, slot + 2), (commit + 258, 1, slot)]


@cocotb.test()
async def stats_two_slots_overrun(dut):
    """Two slots with different noise reciprocals, close commits, an unread page replaced, an ignored commit."""
    rng = np.random.default_rng(SEED_STATS_SLOTS)
    await start(dut)
    sched = Schedule()
    allocs = [(0, 4, REVERSED), (2, 3, paired((2, 0, 1, 3))), (7, 1, IDENTITY)]
    entries = {0: (0x0A0A, 4), 2: (0x0B0B, 3), 7: (0x0C0C, 1)}
    spaced_records(sched, rng, 20, 300, 10, allocs, nrec=nrec_code(0x9000, -2))
    spaced_records(sched, rng, 310, 900, 11, allocs, nrec=nrec_code(0xF000, 5))
    first = 320
    second = first + 1000
    table_word, table = make_table(rng, entries)
    sched.commit(first, 10, table_word, table)
    sched.commit(second, 11, table_word, table)
    # slot 12 on set 0 after it reopens, then a commit of slot 14 while set 0 is busy
    reopen = first + PUBLISH_AFTER + 1
    spaced_records(sched, rng, reopen, reopen + 400, 12, allocs, nrec=nrec_code(0xC000, 0))
    third = reopen + 500
    sched.commit(third, 12, table_word, table)
    pubs = placements([first, second, third])
    sched.commit(third + 400, 14, table_word, table)
    sched.record(third + 410, 0, make_record(rng, 0, 14, 4, REVERSED))
    sched.record(pubs[2] + 20, 1, make_record(rng, 0, 14, 4, REVERSED))
    sched.record(pubs[2] + 30, 2, make_record(rng, 0, 16, 4, REVERSED))
    empty_word, empty_table = make_table(rng, {})
    sched.commit(pubs[2] + 100, 16, empty_word, empty_table)
    last = pubs[2] + 200
    sched.acks.update({last, last + 10})
    stats = {}
    model = await run(dut, sched, rng, last + 20, stats)
    assert pubs[1] == pubs[0] + 1 + sm.FORM_CYCLES, "second page formed right after the first"
    assert stats["publish"] == [pubs[0], last], stats["publish"]
    assert stats["overrun"] == [pubs[2]], stats["overrun"]
    assert len(stats["pages"]) == 3
    assert model.sets[0].tiles[0] == 1, "the ignored slot's record is dropped, the next slot's taken"
    sinr_a = stats["pages"][0]["words"][2] & 0x3F0000
    sinr_b = stats["pages"][1]["words"][2] & 0x3F0000
    assert sinr_a != sinr_b, "the two noise reciprocals give different exponents"


@cocotb.test()
async def stats_release_at_formation(dut):
    """Release in the cycle a page is placed, with and without a waiting page."""
    rng = np.random.default_rng(SEED_STATS_RELEASE)
    await start(dut)
    sched = Schedule()
    allocs = [(1, 4, paired((1, 3, 0, 2))), (6, 2, paired((1, 0, 2, 3)))]
    table_word, table = make_table(rng, {1: (0x1111, 4), 6: (0x6666, 2)})
    commits = []
    cycle = 20
    for n, slot in enumerate((20, 21, 22, 23)):
        spaced_records(sched, rng, cycle, cycle + 200, slot, allocs)
        sched.commit(cycle + 210, slot, table_word, table)
        commits.append(cycle + 210)
        cycle += 210 + PUBLISH_AFTER + 400
    pubs = [c + PUBLISH_AFTER for c in commits]
    # page 1 front; page 2 placed with a release in the same cycle; page 3 waits; page 4 placed
    # in the cycle that releases the front, so page 3 moves up and page 4 waits
    sched.acks.update({pubs[1], pubs[3], pubs[3] + 50, pubs[3] + 60})
    stats = {}
    await run(dut, sched, rng, pubs[3] + 80, stats)
    assert stats["publish"] == [pubs[0], pubs[1], pubs[3], pubs[3] + 50], stats["publish"]
    assert stats["overrun"] == []


@cocotb.test()
async def stats_reset_partial(dut):
    """Reset with partial sums in both sets, an access in the first cycle after reset, then a clean slot."""
    rng = np.random.default_rng(SEED_STATS_RESET)
    await start(dut)
    sched = Schedule()
    allocs = [(0, 4, IDENTITY), (3, 2, paired((1, 0, 2, 3)))]
    table_word, table = make_table(rng, {0: (0xAAAA, 4), 3: (0xBBBB, 2)})
    spaced_records(sched, rng, 20, 300, 2, allocs, spacing=48)
    spaced_records(sched, rng, 44, 300, 3, allocs, spacing=48)
    sched.commit(310, 2, table_word, table)
    spaced_records(sched, rng, 320, 500, 3, allocs)
    sched.resets[700] = 3
    spaced_records(sched, rng, 720, 1000, 2, allocs)
    sched.commit(1010, 2, table_word, table)
    stats = {}
    await run(dut, sched, rng, 1010 + PUBLISH_AFTER + 30, stats)
    assert stats["publish"] == [1010 + PUBLISH_AFTER], stats["publish"]
    assert stats["pages"][-1]["seq"] == 1


@cocotb.test()
async def stats_dropped_records(dut):
    """Drops from several lanes in one cycle, a slot reported once, erased drops, the ignored slot, reset."""
    rng = np.random.default_rng(SEED_STATS_DROPPED)
    await start(dut)
    sched = Schedule()
    table_word, table = make_table(rng, {0: (0x0200, 4), 1: (0x0201, 2)})
    spaced_records(sched, rng, 20, 200, 2, [(0, 4, IDENTITY), (1, 2, IDENTITY)])
    commit = 300
    sched.commit(commit, 2, table_word, table)

    # set 0 drains slot 2, so slots 4 and 6 are dropped; lane 0's slot 3 goes to set 1
    for lane in range(3):
        sched.record(350, lane, make_record(rng, 1 + lane, 4))
    sched.record(380, 0, make_record(rng, 0, 3))
    sched.record(380, 1, make_record(rng, 5, 6, erase=1))
    sched.record(380, 2, make_record(rng, 6, 6))
    # closed: slot 6 again is counted but not reported, slot 4 is reported again
    sched.record(700, 2, make_record(rng, 7, 6))
    sched.record(720, 1, make_record(rng, 8, 4))
    # slot 4 commits while set 0 is closed, so after the page set 0 ignores it
    sched.commit(900, 4, table_word, table)
    reopen = commit + PUBLISH_AFTER + 1
    sched.record(reopen + 60, 0, make_record(rng, 9, 4))
    sched.record(reopen + 70, 0, make_record(rng, 0, 8))
    # after reset slot 4 is reported again
    sched.resets[reopen + 160] = 3
    sched.commit(reopen + 210, 10, table_word, table)
    sched.record(reopen + 260, 1, make_record(rng, 10, 4))
    stats = {}
    await run(dut, sched, rng, reopen + 300, stats)

    assert stats["drops"] == [(351, 3), (381, 2), (701, 1), (721, 1), (reopen + 61, 1), (reopen + 261, 1)]
    assert stats["drop_reports"] == [(351, 1, 4), (381, 5, 6), (721, 8, 4), (reopen + 261, 10, 4)]


def layer_r2(sched, alloc, columns_of_layer):
    """R2 sums of one allocation's scheduled records per layer, with the layer's rows chosen by columns_of_layer."""
    sums = [0] * sm.LAYERS
    for lanes in sched.records.values():
        for word in lanes.values():
            rec = sm.unpack_record(word)
            if rec["alloc"] != alloc or rec["erase"]:
                continue
            for j in range(sm.LEVELS):
                sums[columns_of_layer(rec["perm"], j)] += rec["rdiag"][j] ** 2
    return sums


@cocotb.test()
async def stats_real_permutations(dut):
    """Real-column permutations that split a layer's I and Q over any two levels, back to back at full scale."""
    rng = np.random.default_rng(SEED_STATS_REAL_PERM)
    await start(dut)
    sched = Schedule()
    slot = 6
    nrec = nrec_code(0xA000, 1)
    split = (3, 0, 6, 1, 2, 7, 4, 5)
    bursts = [(split, (7, 6, 5, 4, 3, 2, 1, 0), (1, 3, 5, 7, 0, 2, 4, 6)),
              ((0, 7, 1, 6, 2, 5, 3, 4), split, (6, 4, 2, 0, 7, 5, 3, 1)),
              (split, split, split)]
    for n, base in enumerate((20, 40, 60)):
        for lane in range(3):
            cycle = base if n % 2 == 0 else base + lane
            sched.record(cycle, lane, make_record(rng, 0, slot, 4, bursts[n][lane], nrec=nrec, full_scale=True))

    # fewer layers: the active columns are permuted among the active positions only
    spaced_records(sched, rng, 100, 300, slot,
                   [(1, 3, (5, 2, 0, 3, 1, 4, 6, 7)), (2, 1, (1, 0, 2, 3, 4, 5, 6, 7)),
                    (3, 2, (3, 0, 2, 1, 4, 5, 6, 7)), (1, 3, (1, 4, 3, 0, 5, 2, 6, 7))], nrec=nrec)
    table_word, table = make_table(rng, {0: (0x0600, 4), 1: (0x0601, 3), 2: (0x0602, 1), 3: (0x0603, 2)})
    commit = 400
    sched.commit(commit, slot, table_word, table)
    stats = {}
    await run(dut, sched, rng, commit + PUBLISH_AFTER + 20, stats)

    assert stats["publish"] == [commit + PUBLISH_AFTER], stats["publish"]
    page = stats["pages"][0]
    assert page["words"][1] & 0xFFFF == 9
    for alloc, layers in ((0, 4), (1, 3), (2, 1), (3, 2)):
        assert nonzero_figures(page, alloc, layers), f"allocation {alloc} lacks a figure"
    # a unit that took a layer's two rows from one position pair would publish other sums here
    by_column = layer_r2(sched, 0, lambda perm, j: perm[j] // 2)
    by_pair = layer_r2(sched, 0, lambda perm, j: perm[j - j % 2] // 2)
    assert by_column != by_pair, "the permutations do not tell real columns from layer pairs"


@cocotb.test()
async def stats_irc_weighting(dut):
    """IRC records with every exponent of the whitening range next to plain records, full scale."""
    rng = np.random.default_rng(SEED_STATS_IRC)
    await start(dut)
    sched = Schedule()
    slot = 9
    nrec = nrec_code(0xC000, -2)
    exponents = list(range(-6, 2)) + [-8, 3]
    cycle = 20
    for n in range(60):
        for lane in range(3):
            if (n + lane) % 3:
                wexp = exponents[(n + lane) % len(exponents)]
                record = make_record(rng, 0, slot, 2, IDENTITY, nrec=sm_irc_nrec(wexp), full_scale=True,
                                     irc=1, wexp=wexp)
            else:
                record = make_record(rng, 1, slot, 3, IDENTITY, nrec=nrec, full_scale=n % 2 == 0)
            sched.record(cycle + 3 * lane, lane, record)
        cycle += 24
    table_word, table = make_table(rng, {0: (0x0900, 2), 1: (0x0901, 3)})
    commit = cycle + 40
    sched.commit(commit, slot, table_word, table)
    stats = {}
    await run(dut, sched, rng, commit + PUBLISH_AFTER + 20, stats)

    assert stats["publish"] == [commit + PUBLISH_AFTER], stats["publish"]
    page = stats["pages"][0]
    for alloc, layers in ((0, 2), (1, 3)):
        assert nonzero_figures(page, alloc, layers), f"allocation {alloc} lacks a figure"


def sm_irc_nrec(wexp):
    """Noise reciprocal field of an IRC tile, 2^(-2e)."""
    return nrec_code(0x8000, -2 * wexp)


def test_stats():
    missing = [name for name in STATS_SOURCES if not (RTL_DIR / name).exists()]
    assert not missing, "statistics RTL not in the repository: " + ", ".join(missing)
    sources = [RTL_DIR / name for name in STATS_SOURCES]
    checkers = [RTL_DIR / name for name in STATS_CHECKERS]
    slv_runner.run("stats", "slv_stats", "test_stats", Path(__file__).parent, sources, SEED_STATS_UNIT,
                   extra_sources=checkers)
