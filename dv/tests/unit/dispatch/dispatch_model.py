"""Tile descriptor packing and the dispatcher's issue and credit rules, written from the specification."""

import random

# descriptor fields in include-file order: name, width
DESC_FIELDS = [
    ("alloc", 4), ("rnti", 16), ("layers", 3), ("mod", 2), ("scale", 8), ("nrec", 22),
    ("vmask", 4), ("first", 1), ("last", 1), ("slot", 8), ("sym", 4), ("time", 64),
    ("erase", 1), ("deadline", 16), ("tile", 10),
]

NUM_LANE = 3
LANE_PERIOD = 40
ISSUE_SPACING = 8
FIFO_BEATS = 128
SIDE_DEPTH = 16
LANE_IN_LAT = 3
LLR_PER_BEAT = 16


def pack_desc(desc):
    value, lsb = 0, 0
    for name, width in DESC_FIELDS:
        value |= (desc[name] & ((1 << width) - 1)) << lsb
        lsb += width
    return value


def unpack_desc(value):
    desc, lsb = {}, 0
    for name, width in DESC_FIELDS:
        desc[name] = (value >> lsb) & ((1 << width) - 1)
        lsb += width
    return desc


def bits_per_symbol(mod):
    return 2 * mod + 2


def tile_llrs(desc):
    return bin(desc["vmask"]).count("1") * desc["layers"] * bits_per_symbol(desc["mod"])


def tile_beats(desc):
    return -(-tile_llrs(desc) // LLR_PER_BEAT)


def random_desc(rng, beats=None):
    """A descriptor with 1 to 8 beats, or exactly `beats` beats when given (7 beats cannot occur)."""
    assert beats in (None, 1, 2, 3, 4, 5, 6, 8)
    while True:
        desc = {name: rng.getrandbits(width) for name, width in DESC_FIELDS}
        desc["layers"] = rng.randint(1, 4)
        desc["mod"] = rng.randint(0, 3)
        desc["vmask"] = rng.choice([0xF, 0xF, 0xA, 0x5, 0x7, 0x1, 0x8, 0xE]) if rng.random() < 0.5 \
            else rng.randint(1, 15)
        desc["tile"] = rng.randint(0, 818)
        if beats is None or tile_beats(desc) == beats:
            return desc


class DispatchModel:
    """Issue rule of the dispatcher: round robin, 40-cycle lane cadence, 8-cycle spacing, credit."""

    def __init__(self, fifo_beats=FIFO_BEATS, side_depth=SIDE_DEPTH):
        self.fifo_beats = fifo_beats
        self.side_depth = side_depth
        self.reset()

    def reset(self):
        self.next_lane = 0
        self.last_issue = None
        self.lane_issue = [None] * NUM_LANE
        self.beat_credit = self.fifo_beats
        self.side_credit = self.side_depth
        self.issued = 0

    def can_issue(self, cycle, desc):
        lane_last = self.lane_issue[self.next_lane]
        if lane_last is not None and cycle - lane_last < LANE_PERIOD:
            return False
        if self.last_issue is not None and cycle - self.last_issue < ISSUE_SPACING:
            return False
        return self.beat_credit >= tile_beats(desc) and self.side_credit >= 1

    def issue(self, cycle, desc):
        """Record an issue in `cycle`; returns the lane."""
        assert self.can_issue(cycle, desc)
        lane = self.next_lane
        self.lane_issue[lane] = cycle
        self.last_issue = cycle
        self.next_lane = (lane + 1) % NUM_LANE
        self.beat_credit -= tile_beats(desc)
        if tile_beats(desc):
            self.side_credit -= 1
        self.issued += 1
        return lane

    def give_back(self, beat_ret, tile_ret):
        """Credit returned in a cycle counts from the next cycle on."""
        self.beat_credit += beat_ret
        self.side_credit += tile_ret
        assert self.beat_credit <= self.fifo_beats
        assert self.side_credit <= self.side_depth


class DrainModel:
    """Beats leave the LLR port a fixed delay after issue, one per cycle when the sink takes them."""

    def __init__(self, rng, delay):
        self.rng = rng
        self.delay = delay
        self.tiles = []
        self.beat_index = 0
        self.stall_left = 0
        self.ready_prob = 1.0

    def add(self, cycle, beats):
        if beats:
            self.tiles.append((cycle + self.delay, beats))

    def clear(self):
        self.tiles = []
        self.beat_index = 0

    def step(self, cycle):
        """Returns (beat_ret, tile_ret) for this cycle."""
        if self.stall_left:
            self.stall_left -= 1
            return 0, 0
        if not self.tiles or self.tiles[0][0] > cycle or self.rng.random() >= self.ready_prob:
            return 0, 0
        self.beat_index += 1
        if self.beat_index == self.tiles[0][1]:
            self.tiles.pop(0)
            self.beat_index = 0
            return 1, 1
        return 1, 0
