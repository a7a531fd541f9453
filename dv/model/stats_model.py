"""Bit-exact model of the quality statistics unit and its statistics page."""

import math
from dataclasses import dataclass, field

import numpy as np

from model import kbest_model, nrec_model, qr_real_model
from model import spec_constants as spec

LEVELS = 8
LAYERS = 4
ALLOCS = 16
WORDS_PER_ALLOC = 16
SINR_WORD = 2
EVM_WORD = 6

CLAMP = 32767
RES_W = 32
SIG_W = 40
R2_W = 45
RES_ACC_W = 47
SIG_ACC_W = 55
COUNT_W = 16
SEQ_W = 16

MANT_W = 16
MANT_FRAC = 15
EXP_W = 6
EXP_MIN = -32
EXP_MAX = 31
SATURATED = (1 << MANT_W) - 1 | (EXP_MAX << MANT_W)

# cycles from issue to the record, and the set and page timeline after a commit
_STATS_INC = spec.read_includes(("slv_params.vh", "slv_stats.vh"))
ST_Q_LAT = _STATS_INC["SLV_ST_Q_LAT"]
ST_REC_LAT = spec.SLV_QR_LAT + spec.SLV_KB_LAT + 3 * spec.SLV_VEC_PERIOD + ST_Q_LAT
RECORD_DELAY = spec.SLV_LANE_IN_LAT + ST_REC_LAT
DRAIN = 256
FORM_START = 288
FORM_CYCLES = 2048

# The top model logs a commit in the strobe cycle, in the cycle of the beat that
# ended symbol 13, or in the cycle the waiting first beat was taken. The capture
# follows the strobe by one cycle and the commit follows the capture, the commit
# may follow the ending beat at once, and a waiting beat is taken after it.
COMMIT_OFFSET = {"strobe": 2, "symbol end": 1, "waiting": -1}


# per-tile record

@dataclass
class Record:
    """One lane record: energies by real row, summed over the tile's valid vectors.

    perm holds the original real column at each sorted real position (0 to 7);
    column 2l is the in-phase and 2l+1 the quadrature part of layer l.
    """
    alloc: int
    slot: int
    perm: list
    vmask: int
    erase: bool
    nrec: int
    rdiag: list = field(default_factory=lambda: [0] * LEVELS)
    res: list = field(default_factory=lambda: [0] * LEVELS)
    sig: list = field(default_factory=lambda: [0] * LEVELS)
    cycle: int = None
    epoch: int = 0
    irc: bool = False
    wexp: int = 0


def best_path(slots):
    """Best full path of one candidate window: slot 0 of every cycle and slot 1 of cycles 0 to 6."""
    order = [2 * c for c in range(10)] + [2 * c + 1 for c in range(7)]
    best = None
    for index in sorted(order):
        candidate = slots[index]
        if candidate is None:
            continue
        if best is None or candidate[1] < best[1]:
            best = candidate
    return best[0]


def vector_energies(r, z, path, layers):
    """Residual and signal energy of each real row for one vector, 14 fractional bits."""
    residual = [0] * LEVELS
    signal = [0] * LEVELS
    for i in range(2 * layers):
        error = int(z[i]) - sum(int(r[i][j]) * int(path[j]) for j in range(i, LEVELS))
        clamped = max(-CLAMP, min(CLAMP, error))
        residual[i] = clamped * clamped
        signal[i] = (int(r[i][i]) * int(path[i])) ** 2
    return residual, signal


def tile_record(h, y, layers, mod, vmask, nrec, alloc=0, slot=0, erase=False):
    """Record of one tile from the bit-exact QR and K-best models.

    h and y are complex code arrays as the lane model takes them. An erased tile
    gives a record with its flag set and no energies, since none is used.
    """
    if erase:
        return Record(alloc, slot & 0xFF, list(range(LEVELS)), vmask, True, nrec)
    r, z, perm = qr_real_model.qr_tile(h, y, layers, mod)
    record = Record(alloc, slot & 0xFF, [int(p) for p in perm], vmask, False, nrec)
    record.rdiag = [int(r[i][i]) for i in range(LEVELS)]
    for vector in range(spec.SLV_TILE_VEC):
        if not (vmask >> vector) & 1:
            continue
        path = best_path(kbest_model.kbest_vector(r, z[vector], layers, mod))
        residual, signal = vector_energies(r, z[vector], path, layers)
        for i in range(LEVELS):
            record.res[i] += residual[i]
            record.sig[i] += signal[i]
    if max(record.res) >> RES_W or max(record.sig) >> SIG_W:
        raise OverflowError("a record energy leaves its field")
    return record


# arithmetic

def quotient(numerator, denominator):
    """q(N, D): exponent floor(log2(N/D)) and the truncated 16-bit mantissa."""
    exponent = numerator.bit_length() - denominator.bit_length()
    if _ratio_below(numerator, denominator, exponent):
        exponent -= 1
    shift = MANT_FRAC - exponent
    if shift >= 0:
        mantissa = (numerator << shift) // denominator
    else:
        mantissa = numerator // (denominator << -shift)
    return mantissa, exponent


def _ratio_below(numerator, denominator, exponent):
    """Whether N/D < 2^exponent."""
    if exponent >= 0:
        return numerator < denominator << exponent
    return numerator << -exponent < denominator


def encode(mantissa, exponent):
    """22-bit value word with the range rule of the page."""
    if mantissa == 0:
        return 0
    if exponent > EXP_MAX:
        return SATURATED
    if exponent < EXP_MIN:
        return 0
    return mantissa | ((exponent & ((1 << EXP_W) - 1)) << MANT_W)


def decode(word):
    """Value of a 22-bit word as a float."""
    mantissa = word & ((1 << MANT_W) - 1)
    exponent = (word >> MANT_W) & ((1 << EXP_W) - 1)
    if exponent >= 1 << (EXP_W - 1):
        exponent -= 1 << EXP_W
    return mantissa / (1 << MANT_FRAC) * 2.0 ** exponent


def nrec_fields(nrec):
    mantissa = nrec & ((1 << MANT_W) - 1)
    exponent = (nrec >> MANT_W) & ((1 << EXP_W) - 1)
    if exponent >= 1 << (EXP_W - 1):
        exponent -= 1 << EXP_W
    return mantissa, exponent


def sinr_word(r2, tiles, nrec):
    if r2 == 0 or tiles == 0:
        return 0
    mq, xq = quotient(r2, tiles)
    nrec_mant, nrec_exp = nrec_fields(nrec)
    product = mq * nrec_mant
    if product == 0:
        return 0
    lead = product.bit_length() - 1
    mantissa = (product << MANT_FRAC) >> lead
    return encode(mantissa, xq + nrec_exp + lead - 45)


# a whitened tile's squares are taken times 2^(-2e - bias), rounded half up, and
# the allocation's reciprocal at formation is 2^bias
IRC_BIAS = _STATS_INC["SLV_ST_IRC_BIAS"]
IRC_NREC = nrec_model.pack(1 << nrec_model.MANT_FRAC, IRC_BIAS)


def irc_weighted_r2(r2, wexp):
    shift = 2 * wexp + IRC_BIAS
    if shift == 0:
        return r2
    return (r2 >> shift) + ((r2 >> (shift - 1)) & 1)


def evm_word(res, sig):
    if res == 0:
        return 0
    if sig == 0:
        return SATURATED
    return encode(*quotient(res, sig))


# accumulation and publication

@dataclass
class _Entry:
    r2: int = 0
    res: int = 0
    sig: int = 0


@dataclass
class _Page:
    commit: int
    slot: int
    table: list
    place: int
    seq: int
    words: list = None


class _Set:
    def __init__(self):
        self.clear()
        self.ignored = None
        self.page = None

    def clear(self):
        self.entries = [[_Entry() for _ in range(LAYERS)] for _ in range(ALLOCS)]
        self.tiles = [0] * ALLOCS
        self.erased = [0] * ALLOCS
        self.nrec = [0] * ALLOCS

    def state(self, cycle):
        page = self.page
        if page is None or cycle <= page.commit:
            return "open"
        if cycle <= page.commit + DRAIN:
            return "drain"
        if cycle <= page.place:
            return "closed"
        return "open"


def table_snapshot(entries):
    """(rnti, layers, valid) of the 16 entries of an active table given as Allocation or None."""
    snapshot = [(0, 0, False)] * ALLOCS
    for index, entry in enumerate(entries or []):
        if entry is not None and index < ALLOCS:
            snapshot[index] = (entry.rnti, entry.layers, True)
    return snapshot


class StatsModel:
    """Accumulation sets, page formation, front and waiting pages, STATS_STATUS.

    Events are fed with their cycles in any order and replayed by run(). A cycle
    is the edge that ends it: a read in cycle c sees the state before the
    changes of c, a release in c acts before a page placed in c, and a record
    arriving in the commit cycle still finds its set open.
    """

    def __init__(self):
        self.records = []
        self.commits = []
        self.tiles = []
        self.releases = []
        self.resets = []
        self.reads = []

    # inputs
    def tile(self, tile):
        """A tile issued by the top model (model.top_model.Tile)."""
        self.tiles.append(tile)

    def commit(self, cycle, active, epoch=0, why="", strobe_log=()):
        """A commit seen by the top model; active is the ending table (or None).

        The top model records an eager commit in the cycle of the strobe or of the
        beat that ended the symbol, and a commit for a waiting symbol in the cycle
        its first beat was taken. The kind keeps which, for COMMIT_OFFSET.
        """
        if why.endswith("waiting"):
            kind = "waiting"
        elif strobe_log and strobe_log[-1][0] == cycle:
            kind = "strobe"
        else:
            kind = "symbol end"
        slot = None if active is None else active.slot
        entries = None if active is None else active.entries
        self.commits.append(dict(cycle=cycle, kind=kind, slot=slot, table=table_snapshot(entries), epoch=epoch))

    def add_record(self, record):
        self.records.append(record)

    def release(self, cycle):
        self.releases.append(cycle)

    def reset(self, cycle):
        self.resets.append(cycle)

    def read(self, cycle, addr):
        self.reads.append((cycle, addr))

    # records of the top model's tiles
    def tile_records(self, lane_values=True):
        records = []
        for tile in self.tiles:
            if tile.issue_cycle is None:
                raise ValueError(f"tile {tile.tile} of slot {tile.slot} has no issue cycle, so its record "
                                 "cannot be placed in time")
            nrec = 0 if tile.nvar is None else nrec_model.nrec_word(tile.nvar)
            irc = getattr(tile, "irc", False)
            if irc:
                nrec = IRC_NREC
            if tile.erase or not lane_values:
                record = Record(tile.alloc, tile.slot & 0xFF, list(range(LEVELS)), tile.vmask, tile.erase, nrec)
            else:
                h = np.array([[complex(i, q) for i, q in row] for row in tile.h])
                y = np.array([[complex(i, q) for i, q in vector] for vector in tile.y])
                record = tile_record(h, y, tile.entry.layers, tile.entry.mod, tile.vmask, nrec, tile.alloc,
                                     tile.slot, False)
            record.cycle = tile.issue_cycle + RECORD_DELAY
            record.epoch = tile.epoch
            record.irc = irc
            record.wexp = tile.wexp if irc else 0
            records.append(record)
        return records

    # replay
    def run(self, commit_cycles=None, lane_values=True):
        """Replay every event; commit_cycles, when given, replaces the top model's commit cycles in order."""
        records = self.records + self.tile_records(lane_values)
        commits = list(self.commits)
        if commit_cycles is not None:
            if len(commit_cycles) != len(commits):
                raise ValueError(f"{len(commit_cycles)} commit cycles given for {len(commits)} commits")
            for commit, cycle in zip(commits, commit_cycles):
                commit["exact"] = cycle
        else:
            # a held commit comes later than its due cycle, so the top model passes the observed one on
            for commit in commits:
                commit["exact"] = commit.get("observed", commit["cycle"] + COMMIT_OFFSET[commit["kind"]])

        self._reset_state()
        self.published = []
        self.ready_events = []
        self.overruns = []
        self.formed = []
        self.dropped = []
        self.drop_reports = []
        self.read_results = {}
        resets = sorted(self.resets)
        events = []
        for cycle, addr in self.reads:
            events.append((cycle, 0, "read", addr))
        for cycle in self.releases:
            events.append((cycle, 1, "release", None))
        for record in records:
            events.append((record.cycle, 2, "record", record))
        for commit in commits:
            events.append((commit["exact"], 3, "commit", commit))
        for cycle in resets:
            events.append((cycle, 5, "reset", None))
        events.sort(key=lambda event: (event[0], event[1]))
        epoch = 0
        position = 0
        while position < len(events) or self._next_place() is not None:
            place = self._next_place()
            if position < len(events):
                cycle, order, kind, payload = events[position]
                if place is not None and (place, 4) < (cycle, order):
                    self._place(place)
                    continue
            else:
                self._place(place)
                continue
            position += 1
            if kind == "reset":
                self._reset_state()
                epoch += 1
            elif kind == "read":
                self.read_results.setdefault((cycle, payload), self.word(payload))
            elif kind == "release":
                self._release(cycle)
            elif kind == "record":
                if payload.epoch == epoch:
                    self._record(payload, cycle)
            elif kind == "commit":
                if payload["epoch"] == epoch:
                    self._commit(cycle, payload)
        return self.published

    def _reset_state(self):
        self.sets = [_Set(), _Set()]
        self.outstanding = []
        self.seq = 0
        self.front = None
        self.waiting = None
        self.ready = False
        self.overrun_count = 0
        self.last_place = None
        self.last_drop_slot = None
        self.last_drop_cycle = None

    def _next_place(self):
        if not self.outstanding:
            return None
        return self.outstanding[0].place

    def _drop(self, record, cycle):
        """Count a dropped record; the first one of a cycle is reported when its slot differs from the last report.

        Records of one cycle come in the order given, which stands for lane order.
        """
        self.dropped.append((cycle, record))
        if cycle == self.last_drop_cycle:
            return
        self.last_drop_cycle = cycle
        if record.slot != self.last_drop_slot:
            self.last_drop_slot = record.slot
            self.drop_reports.append((cycle, record.alloc, record.slot))

    def _record(self, record, cycle):
        target = self.sets[record.slot & 1]
        state = target.state(cycle)
        ignored = state == "open" and record.slot == target.ignored
        other_slot = state == "drain" and record.slot != target.page.slot
        if ignored or other_slot or state == "closed":
            self._drop(record, cycle)
            return
        alloc = record.alloc
        if record.erase:
            target.erased[alloc] += 1
            return
        target.tiles[alloc] += 1
        target.nrec[alloc] = record.nrec
        # a layer's two real columns may sit at any two levels
        for level in range(LEVELS):
            entry = target.entries[alloc][record.perm[level] // 2]
            square = record.rdiag[level] ** 2
            entry.r2 += irc_weighted_r2(square, record.wexp) if record.irc else square
            entry.res += record.res[level]
            entry.sig += record.sig[level]
            if entry.r2 >> R2_W or entry.res >> RES_ACC_W or entry.sig >> SIG_ACC_W:
                raise OverflowError(f"an accumulator of allocation {alloc} leaves its width")
        if target.tiles[alloc] >> COUNT_W:
            raise OverflowError(f"the tile count of allocation {alloc} leaves its width")

    def _commit(self, cycle, commit):
        if commit["slot"] is None or not any(valid for _, _, valid in commit["table"]):
            return
        slot = commit["slot"]
        target = self.sets[slot & 1]
        if target.state(cycle) != "open":
            target.ignored = slot
            return
        start = cycle + FORM_START
        if self.last_place is not None:
            start = max(start, self.last_place + 1)
        self.seq = (self.seq + 1) % (1 << SEQ_W)
        page = _Page(cycle, slot, commit["table"], start + FORM_CYCLES, self.seq)
        target.page = page
        target.ignored = None
        self.last_place = page.place
        self.outstanding.append(page)
        self.formed.append(page)

    def _page_words(self, page, target):
        words = [0] * (ALLOCS * WORDS_PER_ALLOC)
        for alloc, (rnti, layers, valid) in enumerate(page.table):
            if not valid:
                continue
            base = alloc * WORDS_PER_ALLOC
            tiles = target.tiles[alloc]
            words[base] = ((rnti << spec.SLV_SP0_RNTI_LSB) | ((layers & 7) << spec.SLV_SP0_LAYERS_LSB)
                           | (1 << spec.SLV_SP0_VALID))
            words[base + 1] = ((tiles & 0xFFFF) << spec.SLV_SP1_TILES_LSB
                               | (target.erased[alloc] & 0xFFFF) << spec.SLV_SP1_ERASED_LSB)
            if tiles == 0:
                continue
            for layer in range(min(layers, LAYERS)):
                entry = target.entries[alloc][layer]
                words[base + SINR_WORD + layer] = sinr_word(entry.r2, tiles, target.nrec[alloc])
                words[base + EVM_WORD + layer] = evm_word(entry.res, entry.sig)
        return words

    def _place(self, cycle):
        page = self.outstanding.pop(0)
        target = self.sets[page.slot & 1]
        page.words = self._page_words(page, target)
        page.sums = dict(tiles=list(target.tiles), erased=list(target.erased), nrec=list(target.nrec),
                         entries=[[(e.r2, e.res, e.sig) for e in row] for row in target.entries])
        self.published.append(page)
        if not self.ready:
            self.front = page
            self.ready = True
            self.ready_events.append(cycle)
        elif self.waiting is None:
            self.waiting = page
        else:
            self.waiting = page
            self.overrun_count += 1
            self.overruns.append(cycle)
        target.clear()
        target.page = None

    def _release(self, cycle):
        if self.waiting is not None:
            self.front = self.waiting
            self.waiting = None
            self.ready_events.append(cycle)
        elif self.ready:
            self.ready = False

    # register view, state as it stands between events
    def status_word(self):
        word = int(self.ready) << spec.SLV_SS_READY | int(self.waiting is not None) << spec.SLV_SS_WAITING
        if self.front is not None:
            word |= (self.front.slot & 0xFF) << spec.SLV_SS_SLOT_LSB | self.front.seq << spec.SLV_SS_SEQ_LSB
        return word

    def word(self, addr):
        if addr == spec.SLV_REG_STATS_STATUS:
            return self.status_word()
        index = (addr - spec.SLV_REG_STATS_BASE) // 4
        if self.front is None:
            return 0
        return self.front.words[index]


def page_fields(words, alloc):
    """The fields of one allocation's 16 words as a dictionary, for logs and messages."""
    base = alloc * WORDS_PER_ALLOC
    word0, word1 = words[base], words[base + 1]
    return dict(rnti=word0 & 0xFFFF, layers=(word0 >> spec.SLV_SP0_LAYERS_LSB) & 7,
                valid=(word0 >> spec.SLV_SP0_VALID) & 1, tiles=word1 & 0xFFFF, erased=word1 >> 16,
                sinr=[decode(w) for w in words[base + SINR_WORD:base + SINR_WORD + LAYERS]],
                evm=[decode(w) for w in words[base + EVM_WORD:base + EVM_WORD + LAYERS]])


# floating-point figures, from the channel and samples alone

NORMALIZATION = (2, 10, 42, 170)


# real columns whose residual norms differ by less than this fraction of the largest count as equal
ORDER_TIE = 1e-9


def real_channel(h):
    """Real 8x8 channel in sample units: row 2i/2i+1 in-phase/quadrature of antenna i, column 2l/2l+1 of layer l."""
    h = np.asarray(h, dtype=complex) / (1 << spec.SLV_SAMPLE_FRAC)
    hr = np.zeros((8, 8))
    hr[0::2, 0::2] = h.real
    hr[0::2, 1::2] = -h.imag
    hr[1::2, 0::2] = h.imag
    hr[1::2, 1::2] = h.real
    return hr


def real_points(symbols, perm):
    """Real symbol value of each sorted real column: in-phase part for an even column, quadrature for odd."""
    return np.array([symbols[column // 2].imag if column % 2 else symbols[column // 2].real for column in perm])


def float_real_order(h, layers):
    """Real SQRD order of the 2 x layers active real columns: smallest residual norm first, ties to the lower index."""
    hr = real_channel(h)[:, :2 * layers]
    largest = (hr ** 2).sum(axis=0).max(initial=0.0)
    remaining = list(range(2 * layers))
    perm = []
    while remaining:
        norms = (hr[:, remaining] ** 2).sum(axis=0)
        pick = remaining[int(np.flatnonzero(norms <= norms.min() + ORDER_TIE * largest)[0])]
        perm.append(pick)
        remaining.remove(pick)
        column = hr[:, pick].copy()
        norm = np.linalg.norm(column)
        if norm > 0:
            hr -= np.outer(column / norm, column / norm @ hr)
    return perm


def real_order_agrees(h, layers, perm, tolerance=2.0 ** -10):
    """True when every pivot of perm has a float residual norm squared within tolerance x the largest column norm
    squared of the smallest open one, which allows the engine's integer order to break near-ties either way."""
    hr = real_channel(h)[:, :2 * layers]
    largest = (hr ** 2).sum(axis=0).max(initial=0.0)
    for position in range(2 * layers):
        norms = (hr[:, perm[position:2 * layers]] ** 2).sum(axis=0)
        if norms[0] > norms.min() + tolerance * largest:
            return False
        column = hr[:, perm[position]].copy()
        norm = np.linalg.norm(column)
        if norm > 0:
            hr -= np.outer(column / norm, column / norm @ hr)
    return True


def float_order(h, layers):
    """Active layers in the order of their first real column in float_real_order, position 0 first."""
    order = []
    for column in float_real_order(h, layers):
        if column // 2 not in order:
            order.append(column // 2)
    return order


def float_qr(h, layers, perm=None):
    """Q (8 x 2 layers) and R (positive diagonal) of the real channel in sample units, and the real order.

    The order is perm when given, else float_real_order.
    """
    perm = float_real_order(h, layers) if perm is None else list(perm[:2 * layers])
    q, r = np.linalg.qr(real_channel(h)[:, perm])
    sign = np.where(np.diag(r) < 0, -1.0, 1.0)
    return q * sign[None, :], r * sign[:, None], perm


def float_sinr(channels, nvar, layers, perms=None):
    """Mean r^2 over the two real levels of each original layer / noise variance, over the given channels."""
    total = np.zeros(layers)
    for index, h in enumerate(channels):
        _, r, perm = float_qr(h, layers, None if perms is None else perms[index])
        for level, column in enumerate(perm):
            total[column // 2] += r[level, level] ** 2 / 2
    return total / len(channels) / (nvar / (1 << spec.SLV_NVAR_FRAC))


def float_energies(h, y, symbols, layers, mod, perm=None):
    """Residual and signal energy of each original layer for one vector, in PAM units.

    y holds the four antenna sample codes and symbols the detected complex PAM
    point of each original layer (odd integer parts). A layer's energies are
    summed over its two real levels, so they depend on which real column of a
    layer takes which level, and perm should be the engine's order.
    """
    q, r, perm = float_qr(h, layers, perm)
    y = np.asarray(y, dtype=complex) / (1 << spec.SLV_SAMPLE_FRAC)
    yr = np.zeros(8)
    yr[0::2] = y.real
    yr[1::2] = y.imag
    z = q.T @ yr * np.sqrt(NORMALIZATION[mod])
    points = real_points(symbols, perm)
    error = z - r @ points
    residual = np.zeros(layers)
    signal = np.zeros(layers)
    for level, column in enumerate(perm):
        residual[column // 2] += error[level] ** 2
        signal[column // 2] += (r[level, level] * points[level]) ** 2
    return residual, signal


# tolerances of the published figures against the floating-point ones, in LSBs of R and Z
R_CODE_ERROR = 4
CODE_RMS_ERROR = 2
MANTISSA_ERROR = 2.0 ** -12


def sinr_bounds(channels, nvar, layers, perms=None):
    """Lowest and highest SINR of each layer that the formats allow around the floating-point figure.

    Every R diagonal code may be off by R_CODE_ERROR LSBs, so r^2 by 2 E r + E^2.
    The noise reciprocal and the two truncated mantissas add MANTISSA_ERROR.
    """
    low = np.zeros(layers)
    high = np.zeros(layers)
    lsb = 1.0 / (1 << spec.SLV_R_FRAC)
    for index, h in enumerate(channels):
        _, r, perm = float_qr(h, layers, None if perms is None else perms[index])
        for level, column in enumerate(perm):
            value = abs(r[level, level])
            spread = 2 * R_CODE_ERROR * lsb * value + (R_CODE_ERROR * lsb) ** 2
            low[column // 2] += max(value * value - spread, 0.0) / 2
            high[column // 2] += (value * value + spread) / 2
    scale = (1 << spec.SLV_NVAR_FRAC) / nvar / len(channels)
    return low * scale * (1 - MANTISSA_ERROR), high * scale * (1 + MANTISSA_ERROR)


def quantization_budget(symbols, perm):
    """Mean square code error of the residual and of the signal of each layer, one vector, PAM units.

    Each real row of z - R a carries the error of its z code and of every r code
    times its symbol, CODE_RMS_ERROR LSBs each, and r_ii a_i the error of one r
    code. perm is the real order of the figures.
    """
    lsb2 = (CODE_RMS_ERROR / (1 << spec.SLV_R_FRAC)) ** 2
    perm = list(perm)
    points = real_points(symbols, perm)
    residual = {}
    signal = {}
    for level, column in enumerate(perm):
        layer = column // 2
        residual[layer] = residual.get(layer, 0.0) + (1 + (points[level:] ** 2).sum()) * lsb2
        signal[layer] = signal.get(layer, 0.0) + points[level] ** 2 * lsb2
    return residual, signal


def evm_bounds(residual, signal, residual_budget, signal_budget):
    """EVM interval from floating-point sums and their budgets: |sum(e+q)^2 - sum e^2| <= 2 sqrt(E Q) + Q."""
    def spread(value, budget):
        return 2 * math.sqrt(value * budget) + budget

    res_low = max(residual - spread(residual, residual_budget), 0.0)
    res_high = residual + spread(residual, residual_budget)
    sig_low = max(signal - spread(signal, signal_budget), 1e-30)
    sig_high = signal + spread(signal, signal_budget)
    return res_low / sig_high * (1 - MANTISSA_ERROR), res_high / sig_low * (1 + MANTISSA_ERROR)
