import copy
from dataclasses import dataclass, field

import numpy as np

from model import spec_constants as spec
from model.stats_model import StatsModel


@dataclass
class Allocation:
    """One allocation descriptor as software writes it."""
    rnti: int
    start_prb: int
    prb_count: int
    start_sym: int = 0
    sym_count: int = 14
    dmrs_mask: int = 0
    dmrs_mode: int = 0
    layers: int = 4
    mod: int = spec.SLV_MOD_QPSK
    scale: int = 16
    deadline: int = 0xFFFF
    irc: bool = False

    def valid_after(self, highest_end):
        """Validity at commit; highest_end is the highest end PRB as written of the entries before, or None.

        Invalid entries count as well, so none of them can hide an overlap with an entry ahead of it.
        """
        if not 1 <= self.layers <= 4:
            return False
        if self.prb_count == 0 or self.start_prb + self.prb_count > spec.SLV_NUM_PRB:
            return False
        if self.sym_count == 0 or self.start_sym + self.sym_count > spec.SYMBOLS_PER_SLOT:
            return False
        return highest_end is None or self.start_prb >= highest_end

    def tiles(self):
        first = self.start_prb * spec.SLV_TILES_PER_PRB
        return range(first, first + self.prb_count * spec.SLV_TILES_PER_PRB)

    def vmask(self, symbol):
        """Valid mask of this allocation's tiles in a symbol, 0 when it has no data there."""
        if not self.start_sym <= symbol < self.start_sym + self.sym_count:
            return 0
        if (self.dmrs_mask >> symbol) & 1:
            return 0b1010 if self.dmrs_mode else 0
        return 0b1111


@dataclass
class Tile:
    """One tile as the model expects it to be issued."""
    alloc: int
    entry: Allocation
    slot: int
    symbol: int
    time: int
    tile: int
    vmask: int
    first: bool
    last: bool
    erase: bool = False
    issue_cycle: int = None
    h: list = None
    y: list = None
    nvar: int = None
    epoch: int = 0
    reason: str = ""
    strobe_cycle: int = None
    irc: bool = False
    wexp: int = None

    def valid_vectors(self):
        return [i for i in range(spec.SLV_TILE_VEC) if (self.vmask >> i) & 1]

    def llr_count(self):
        return len(self.valid_vectors()) * self.entry.layers * spec.BITS_PER_SYMBOL[self.entry.mod]

    def beats(self):
        return -(-self.llr_count() // spec.SLV_LLR_PER_BEAT)

    def user_word(self):
        return ((self.entry.rnti << spec.SLV_LU_RNTI_LSB) | ((self.slot & 0xFF) << spec.SLV_LU_SLOT_LSB)
                | (self.symbol << spec.SLV_LU_SYM_LSB) | (self.time << spec.SLV_LU_TIME_LSB)
                | (int(self.erase) << spec.SLV_LU_ERASE_LSB))


@dataclass
class ExpectedBeat:
    """One predicted LLR beat; llrs is None where the values are not predicted."""
    tile: Tile
    index: int
    keep: int
    last: bool
    user: int
    llrs: list = None
    cycle: int = None


@dataclass
class WhiteningEntry:
    """A whitening store entry; one is present only while its valid bit is set."""
    wm: list
    wexp: int
    alloc: int


@dataclass
class _Bank:
    slot: int
    tiles: dict = field(default_factory=dict)
    nvar: dict = field(default_factory=dict)
    whitening: dict = field(default_factory=dict)

    def retag(self, slot):
        """Valid bits cleared; the noise reciprocals are not valid bits and stay."""
        self.slot = slot & 0xFF
        self.tiles = {}
        self.whitening = {}

    def contents(self):
        return self.slot, self.tiles, self.nvar, self.whitening

    def restore(self, contents):
        self.slot, self.tiles, self.nvar, self.whitening = contents


@dataclass
class _Table:
    slot: int
    entries: list
    strobe_index: int


@dataclass
class BankSwap:
    """A bank swap at a commit; cycle is the cycle in which the commit became due.

    abandoned is the PRB of a covariance packet that was partly taken then, or None,
    and written the PRBs whose whitening entries the new active bank holds. commit is
    the cycle of the commit itself when the run was given the observed commits, else None.
    The replay applies the swap in the due cycle, which gives the banks of the commit
    cycle, since no channel beat may be taken in between.
    """
    cycle: int
    slot: int
    kind: str
    abandoned: int = None
    written: tuple = ()
    epoch: int = 0
    commit: int = None


COUNTER_INDEX = {"INVALID_DESC": spec.SLV_CNT_INVALID_DESC, "SLOT_SKIPPED": spec.SLV_CNT_SLOT_SKIPPED,
                 "LATE_CHAN": spec.SLV_CNT_LATE_CHAN, "TLAST_MISSING": spec.SLV_CNT_TLAST_MISSING,
                 "EARLY_END": spec.SLV_CNT_EARLY_END, "SYM_SEQ": spec.SLV_CNT_SYM_SEQ,
                 "ERASED_TILE": spec.SLV_CNT_ERASED_TILE, "TILE_ISSUED": spec.SLV_CNT_TILE_ISSUED}
IRC_COUNTER_INDEX = {"IRC_FLOOR": spec.SLV_CNT_IRC_FLOOR, "IRC_MISMATCH": spec.SLV_CNT_IRC_MISMATCH,
                     "COV_MISPLACED": spec.SLV_CNT_COV_MISPLACED}

IRC_INC = spec.read_includes(spec.INCLUDE_FILES + ("slv_irc.vh",))
BEAT_VALUES = IRC_INC["SLV_COV_BEAT_VALUES"]
PRB_BEATS = spec.SLV_TILES_PER_PRB * spec.SLV_NUM_ANT
IRC_PRB_BEATS = spec.SLV_COV_BEATS + PRB_BEATS

# cycle in which a commit is due, counted from the cycle in which the model takes it: the
# cycle that samples the slot strobe, the handshake of the beat that ends the old slot, or
# the handshake of the waiting first beat of symbol 0
COMMIT_DUE = {"strobe": 2, "symbol end": 1, "waiting": -1}


def commit_hold_max():
    """SLV_IRC_COMMIT_HOLD_MAX of slv_irc.vh, None while the include does not define it."""
    return IRC_INC.get("SLV_IRC_COMMIT_HOLD_MAX")


def _signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def unpack_complex_words(word):
    """Four 32-bit complex words of a 128-bit beat as (I, Q) code pairs."""
    pairs = []
    for k in range(4):
        part = (word >> (32 * k)) & 0xFFFFFFFF
        pairs.append((_signed16(part), _signed16(part >> 16)))
    return pairs


def _load_lane_model():
    try:
        from model import lane_model
    except ImportError:
        return None
    return getattr(lane_model, "lane_tile", None)


def _load_nrec_word():
    try:
        from model import nrec_model
    except ImportError:
        return None
    return getattr(nrec_model, "nrec_word", None)


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def covariance_codes(words):
    """The sixteen signed covariance codes of a PRB's two beat words."""
    values = []
    for word in words:
        for position in range(BEAT_VALUES):
            values.append(_signed(word >> (spec.SLV_COV_W * position), spec.SLV_COV_W))
    return values


class IrcArithmetic:
    """The whitening arithmetic of model.irc_model, None-valued while that model is missing."""

    def __init__(self):
        try:
            from model import irc_model
        except ImportError:
            irc_model = None
        self.module = irc_model
        self.ready = irc_model is not None and all(
            hasattr(irc_model, name) for name in ("prb_whitening", "whiten_channel", "whiten_re", "nrec_word"))

    def prb(self, cov, cexp, nvar, load_shift, load_enable):
        """(wm, e, floored pivots) of one PRB, or (None, None, 0) without the model."""
        if not self.ready:
            return None, None, 0
        result = self.module.prb_whitening(cov, cexp, nvar, load_shift, load_enable)
        return result.wm, result.e, result.floored

    def channel(self, wm, wexp, rows):
        return None if wm is None else self.module.whiten_channel(wm, wexp, rows)

    def re(self, wm, wexp, samples):
        return None if wm is None else self.module.whiten_re(wm, wexp, samples)

    def nrec_word(self, wexp):
        return None if wexp is None or not self.ready else self.module.nrec_word(wexp)


# deadline checks and event log, condition side

CYCLE_MASK = (1 << spec.SLV_CYCLE_W) - 1
STROBED_SYMBOLS = spec.SYMBOLS_PER_SLOT


def _offered_cycle(beat):
    """First cycle in which a beat was on the port; the handshake cycle when the log does not say."""
    offered = getattr(beat, "offered", None)
    return beat.cycle if offered is None else offered


@dataclass
class EventRecord:
    """One event log record; fields that its kind does not name stay 0."""
    cycle: int
    kind: int
    cause: int = 0
    alloc: int = 0
    symbol: int = 0
    slot: int = 0
    rnti: int = 0
    epoch: int = 0
    time: int = None

    def words(self):
        word0 = ((self.kind << spec.SLV_EL0_KIND_LSB) | (self.cause << spec.SLV_EL0_CAUSE)
                 | (self.alloc << spec.SLV_EL0_ALLOC_LSB) | ((self.symbol & 0xF) << spec.SLV_EL0_SYM_LSB)
                 | ((self.slot & 0xFF) << spec.SLV_EL0_SLOT_LSB) | (1 << spec.SLV_EL0_VALID))
        time = self.time or 0
        return [word0, self.rnti << spec.SLV_EL1_RNTI_LSB, time & 0xFFFFFFFF, (time >> 32) & 0xFFFFFFFF]

    def fields(self):
        return (self.kind, self.cause, self.alloc, self.symbol, self.slot & 0xFF, self.rnti, self.time)

    def __str__(self):
        name = LOG_KIND_NAMES.get(self.kind, str(self.kind))
        return (f"{name} cause {self.cause} alloc {self.alloc} symbol {self.symbol} slot {self.slot} "
                f"rnti 0x{self.rnti:04x} cycle {self.cycle} time 0x{(self.time or 0):016x}")


def decode_record(words):
    """Four EVLOG_DATA words as a record with cycle unknown, or None for an empty log."""
    if not (words[0] >> spec.SLV_EL0_VALID) & 1:
        return None
    word0 = words[0]
    return EventRecord(cycle=None, kind=(word0 >> spec.SLV_EL0_KIND_LSB) & 0xF,
                       cause=(word0 >> spec.SLV_EL0_CAUSE) & 1, alloc=(word0 >> spec.SLV_EL0_ALLOC_LSB) & 0xF,
                       symbol=(word0 >> spec.SLV_EL0_SYM_LSB) & 0xF, slot=(word0 >> spec.SLV_EL0_SLOT_LSB) & 0xFF,
                       rnti=(words[1] >> spec.SLV_EL1_RNTI_LSB) & 0xFFFF, time=words[2] | (words[3] << 32))


LOG_KIND_NAMES = {spec.SLV_LOG_LATE_INPUT: "LATE_INPUT", spec.SLV_LOG_LATE_OUTPUT: "LATE_OUTPUT",
                  spec.SLV_LOG_SLOT_SKIPPED: "SLOT_SKIPPED", spec.SLV_LOG_LATE_CHAN: "LATE_CHAN",
                  spec.SLV_LOG_TLAST_MISSING: "TLAST_MISSING", spec.SLV_LOG_EARLY_END: "EARLY_END",
                  spec.SLV_LOG_SYM_SEQ: "SYM_SEQ", spec.SLV_LOG_STATS_DROPPED: "STATS_DROPPED",
                  spec.SLV_LOG_IRC_MISMATCH: "IRC_MISMATCH"}


@dataclass
class SymbolSpan:
    """Cycles in which a symbol is in progress, for the late-input check at strobes.

    In progress from start + 1 up to and including end. After an early end with
    erased tiles to issue, end is the early end and the span reaches on to the
    issue of the last erased tile, which the port shows only with the sink
    always ready. bound is the last cycle it can reach (the next first beat's
    handshake minus one).
    """
    epoch: int
    slot: int
    symbol: int
    start: int
    end: int = None
    erased: list = field(default_factory=list)
    bound: int = None

    def erased_end(self, issue_of):
        """Issue cycle of the last erased tile, None while not known."""
        if not self.erased:
            return self.end
        cycles = [issue_of(tile) for tile in self.erased]
        return None if None in cycles else max(cycles)


class EventConditions:
    """Conditions that the detector logs, collected by TopModel during its replay.

    Late output and the late input of cause 1 need the LLR handshakes and the
    symbol spans of the whole run, so EventLogModel adds them afterwards.
    """

    def _ev_reset_state(self):
        self.in_deadline = spec.SLV_IN_DEADLINE_RESET
        self.sym_strobe_cycle = {}

    def _ev_condition(self, cycle, kind, **fields):
        self.conditions.append(EventRecord(cycle, kind, epoch=self.epoch, **fields))

    def _ev_symbol_start(self, cycle):
        index = self.symbol["index"]
        if self.spans and self.spans[-1].epoch == self.epoch and self.spans[-1].bound is None:
            self.spans[-1].bound = cycle - 1
        self.spans.append(SymbolSpan(self.epoch, self.symbol["slot"], index, cycle))
        strobe = self.symbol["strobe"]
        if index < STROBED_SYMBOLS and strobe is not None and ((cycle - strobe) & CYCLE_MASK) > self.in_deadline:
            self._ev_condition(cycle, spec.SLV_LOG_LATE_INPUT, cause=0, slot=self.symbol["slot"], symbol=index)

    def _ev_symbol_end(self, cycle, early, erased):
        span = self.spans[-1]
        span.end = cycle
        if early:
            self._ev_condition(cycle, spec.SLV_LOG_EARLY_END, slot=self.symbol["slot"], symbol=self.symbol["index"])
            span.erased = list(erased)
            if not span.erased:
                span.bound = cycle
        else:
            span.bound = cycle

    def _ev_cut(self, cycle):
        """A reset falls after edge `cycle`: an open symbol stops being in progress there."""
        if self.spans and self.spans[-1].epoch == self.epoch:
            span = self.spans[-1]
            if span.end is None:
                span.end = cycle
            if span.bound is None or span.bound > cycle:
                span.bound = cycle


class TopModel(EventConditions):
    """Transaction-level model of the whole block.

    run() replays what the monitors saw (APB transfers, strobes, accepted RE and
    channel beats, resets) in cycle order and predicts every tile and LLR beat.
    LLR values come from model.lane_model.lane_tile; without it the model is
    LLR-agnostic and predicts only erased tiles' values (zero).

    Within one cycle the stream beats are taken first, then APB writes, then
    the strobes, so a shadow, ALLOC_COUNT or ARM write completing in the
    slot-strobe cycle is part of the capture. A SLOT_NEXT write acts one cycle
    after it completes.
    """

    def __init__(self, llr_values=True):
        self.lane_tile = _load_lane_model() if llr_values else None
        self.nrec_word = _load_nrec_word()
        self.irc = IrcArithmetic()
        self.llr_agnostic = self.lane_tile is None
        self.tiles = []
        self.violations = []
        self.commits = []
        self.swaps = []
        self.stats = StatsModel()
        self.conditions = []
        self.spans = []
        self.observed_commits = None
        self.claimed_commits = set()
        self.commit_windows = []
        self.retag_cycles = []
        self.resets = ()
        self._reset_state(epoch=0)

    # state
    def _reset_state(self, epoch):
        self.epoch = epoch
        self.counters = {name: 0 for name in COUNTER_INDEX}
        self.irc_counters = {name: 0 for name in IRC_COUNTER_INDEX}
        self.irc_control = 0
        self.ch_irc = None
        self.shadow = [[0, 0, 0, 0] for _ in range(spec.SLV_NUM_ALLOC)]
        self.alloc_count = 0
        self.armed = False
        self.slot_next = 0
        self.pending = None
        self.active = None
        self.last_started = -1
        self.active_sym13_done = False
        self.symbol_strobes = 0
        self.slot_strobes = 0
        self.sym_time = [0] * spec.SYMBOLS_PER_SLOT
        self.strobe_log = []
        self.write_bank = _Bank(0)
        self.read_bank = _Bank(0xFF)
        self.swap_due = None
        self.swap_kind = None
        self.undo = None
        self.replaced_due = None
        self.hold_prb = None
        self.ch_drop_until_sop = True
        self.ch_cov_packet = False
        self.ch_count = 0
        self.ch_sop = None
        self.ch_late_packet = None
        self.ingest = "drop_reset"
        self.symbol = None
        self._ev_reset_state()

    def _write_slot(self):
        if self.swap_due is not None:
            return self.write_bank.slot
        return self.pending.slot if self.pending is not None else self.slot_next & 0xFF

    # descriptors
    @staticmethod
    def _decode(words):
        def bits(word, lsb, width):
            return (word >> lsb) & ((1 << width) - 1)
        return Allocation(
            rnti=bits(words[0], spec.SLV_D0_RNTI_LSB, 16),
            start_prb=bits(words[0], spec.SLV_D0_START_PRB_LSB, spec.SLV_PRB_W),
            prb_count=bits(words[1], spec.SLV_D1_PRB_COUNT_LSB, spec.SLV_PRB_W),
            start_sym=bits(words[1], spec.SLV_D1_START_SYM_LSB, spec.SLV_SYM_W),
            sym_count=bits(words[1], spec.SLV_D1_SYM_COUNT_LSB, spec.SLV_SYM_W),
            dmrs_mask=bits(words[2], spec.SLV_D2_DMRS_MASK_LSB, spec.SLV_NUM_SYM),
            dmrs_mode=bits(words[2], spec.SLV_D2_DMRS_MODE_LSB, 1),
            layers=bits(words[2], spec.SLV_D2_LAYERS_LSB, spec.SLV_LAYERS_W),
            mod=bits(words[2], spec.SLV_D2_MOD_LSB, spec.SLV_MOD_W),
            scale=bits(words[3], spec.SLV_D3_SCALE_LSB, spec.SLV_SCALE_W),
            deadline=bits(words[3], spec.SLV_D3_DEADLINE_LSB, spec.SLV_DEADLINE_W),
            irc=bool(bits(words[2], spec.SLV_D2_IRC, 1)))

    def _apb_write(self, addr, data, strb):
        def merge(old):
            mask = sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)
            return (old & ~mask) | (data & mask)
        shadow_end = spec.SLV_REG_SHADOW_BASE + 4 * spec.SLV_DW_PER_ENTRY * spec.SLV_NUM_ALLOC
        if spec.SLV_REG_SHADOW_BASE <= addr < shadow_end:
            word = (addr - spec.SLV_REG_SHADOW_BASE) // 4
            entry, index = divmod(word, spec.SLV_DW_PER_ENTRY)
            self.shadow[entry][index] = merge(self.shadow[entry][index])
        elif addr == spec.SLV_REG_ALLOC_COUNT:
            self.alloc_count = merge(self.alloc_count) & ((1 << spec.SLV_ALLOC_CNT_W) - 1)
        elif addr == spec.SLV_REG_ARM and (strb & 1):
            self.armed = bool(data & 1)
        elif addr == spec.SLV_REG_CNT_CLEAR and (strb & 1):
            for name, index in COUNTER_INDEX.items():
                if (data >> index) & 1:
                    self.counters[name] = 0
            for name, index in IRC_COUNTER_INDEX.items():
                if (data >> index) & 1 and (strb >> (index // 8)) & 1:
                    self.irc_counters[name] = 0
        elif addr == spec.SLV_REG_IRC_CTRL:
            self.irc_control = merge(self.irc_control)
        elif addr == spec.SLV_REG_IN_DEADLINE:
            self.in_deadline = merge(self.in_deadline) & ((1 << spec.SLV_IN_DEADLINE_W) - 1)

    def _retag_write_bank(self, slot):
        """A retag clears the write bank and ends every claim of the covariance unit on it, whatever the number.

        The PRB being taken is spoiled as by a commit, and a whole PRB, which the model wrote
        early, is cleared with the bank and holds no commit.
        """
        self.write_bank.retag(slot)
        self.hold_prb = None
        self._irc_abandon()

    def _slot_next_write(self, data, cycle):
        self.slot_next = data & 0xFF
        if self.pending is None and self.swap_due is None and self.write_bank.slot != self.slot_next:
            self._retag_write_bank(self.slot_next)
            self.retag_cycles.append((cycle, self.epoch))

    # timing controller
    def _strobe(self, strobe):
        if self.swap_due is not None:
            self._swap()
        if strobe.slot and self._held_past(strobe.cycle):
            self._undo_commit()
        self.symbol_strobes += 1
        if strobe.slot:
            self.slot_strobes += 1
            entries = []
            if self.armed:
                entries = [self._decode(w) for w in self.shadow[:min(self.alloc_count, spec.SLV_NUM_ALLOC)]]
            if self.pending is not None:
                self.counters["SLOT_SKIPPED"] += 1
                self._ev_condition(strobe.cycle, spec.SLV_LOG_SLOT_SKIPPED, slot=self.pending.slot)
                self._retag_write_bank(self.slot_next)
                self.retag_cycles.append((strobe.cycle + 1, self.epoch))
            self.pending = _Table(self.slot_next & 0xFF, entries, len(self.strobe_log))
            self.slot_next = (self.slot_next + 1) & 0xFF
            self.armed = False
            self.symbol_in_slot = 0
        else:
            self.symbol_in_slot = getattr(self, "symbol_in_slot", 0) + 1
        index = min(self.symbol_in_slot, spec.SYMBOLS_PER_SLOT - 1)
        self.sym_time[index] = strobe.time
        self.sym_strobe_cycle[index] = strobe.cycle
        self.strobe_log.append((strobe.cycle, strobe.slot, index))
        if self.ingest == "drop_reset":
            self.ingest = "idle"
        self._eager_commit(strobe.cycle, "strobe")

    def _eager_commit(self, cycle, kind="symbol end"):
        if self.pending is None or self.ingest != "idle":
            return
        if self.active is None or self.active_sym13_done:
            self._commit(cycle, "between symbols", kind)

    def _commit(self, cycle, why, kind, due=None):
        self.undo = dict(pending=self.pending, active=self.active, last_started=self.last_started,
                         sym13_done=self.active_sym13_done, invalid=self.counters["INVALID_DESC"],
                         stats=len(self.stats.commits))
        self.stats.commit(cycle, self.active, self.epoch, why, self.strobe_log)
        table = self.pending
        entries = []
        highest_end = None
        for entry in table.entries:
            if entry.valid_after(highest_end):
                entries.append(entry)
            else:
                entries.append(None)
                self.counters["INVALID_DESC"] += 1
            end = entry.start_prb + entry.prb_count
            highest_end = end if highest_end is None else max(highest_end, end)
        self.active = _Table(table.slot, entries, table.strobe_index)
        self.pending = None
        self.last_started = -1
        self.active_sym13_done = False
        self.commits.append((cycle, table.slot, why))
        self.swap_due = cycle + COMMIT_DUE[kind] if due is None else due
        self.swap_kind = kind
        if self.swap_due <= cycle:
            self._swap()

    def _waiting_due(self, beat):
        """Due cycle of a commit for a waiting first beat: the latest of the beat's first offer, the cycle
        after the capture and the cycle after the last symbol ended.

        Without the observed commits or the offer in the log, or after an early end whose erased tiles
        still issue, it is the cycle before the handshake, which is exact when the commit is not held.
        """
        latest = beat.cycle + COMMIT_DUE["waiting"]
        offered = getattr(beat, "offered", None)
        span = self.spans[-1] if self.spans and self.spans[-1].epoch == self.epoch else None
        unknown_end = span is not None and (span.end is None or span.erased)
        if self.observed_commits is None or offered is None or unknown_end:
            return latest
        due = max(offered, self.strobe_log[self.pending.strobe_index][0] + COMMIT_DUE["strobe"])
        if span is not None:
            due = max(due, span.end + 1)
        return min(due, latest)

    # observed commits
    def _claim_commit(self, due):
        """The first observed commit at or after `due` in this epoch that no earlier swap took."""
        for cycle in self.observed_commits:
            if cycle >= due and cycle not in self.claimed_commits and _epoch_of(cycle, self.resets) == self.epoch:
                self.claimed_commits.add(cycle)
                return cycle
        return None

    def _held_past(self, cycle):
        """Whether the latest commit was still held at the slot strobe of `cycle`, so the strobe replaces its table.

        The capture follows the strobe by one cycle, and no commit falls in a capture cycle.
        """
        if self.observed_commits is None or self.undo is None or "banks" not in self.undo:
            return False
        swap = self.swaps[-1] if self.swaps else None
        return swap is not None and swap.epoch == self.epoch and swap.commit is not None and swap.commit > cycle

    def _undo_commit(self):
        """Take back a commit that the design still held when the next slot strobe came.

        The replacing table's commit is bounded from the cycle in which the replaced one became due.
        """
        undo = self.undo
        self.undo = None
        swap = self.swaps.pop()
        self.claimed_commits.discard(swap.commit)
        for text in undo.get("violations", ()):
            self.violations.remove(text)
        self.replaced_due = swap.cycle if self.replaced_due is None else self.replaced_due
        self.read_bank, self.write_bank = undo["banks"]
        self.read_bank.restore(undo["read_contents"])
        self.ch_irc, self.hold_prb = undo["irc"]
        self.pending = undo["pending"]
        self.active = undo["active"]
        self.last_started = undo["last_started"]
        self.active_sym13_done = undo["sym13_done"]
        self.counters["INVALID_DESC"] = undo["invalid"]
        del self.stats.commits[undo["stats"]:]
        self.commits.pop()

    def _swap(self):
        """The banks swap where the commit became due.

        No channel beat is taken from then until the commit, so every beat taken before
        it was judged against the old write bank. A covariance PRB taken whole by then is
        written before the commit, and one taken in part is abandoned.
        """
        cycle = self.swap_due
        self.swap_due = None
        if self.undo is not None:
            self.undo.update(banks=(self.read_bank, self.write_bank), read_contents=self.read_bank.contents(),
                             irc=(copy.deepcopy(self.ch_irc), self.hold_prb))
        holder = self.hold_prb
        replaced_due, self.replaced_due = self.replaced_due, None
        abandoned = self._irc_abandon()
        self.read_bank, self.write_bank = self.write_bank, self.read_bank
        self._retag_write_bank(self.slot_next)
        swap = BankSwap(cycle, self.read_bank.slot, self.swap_kind, abandoned, tuple(sorted(self.read_bank.whitening)),
                        self.epoch)
        self.swaps.append(swap)
        if self.observed_commits is None:
            self.commit_windows.append((cycle, None, swap.slot, self.epoch))
            return
        swap.commit = self._claim_commit(cycle)
        self.commit_windows.append((cycle, swap.commit, swap.slot, self.epoch))
        bound = commit_hold_max()
        first_due = cycle if replaced_due is None else replaced_due
        found = len(self.violations)
        if swap.commit is None:
            self.violations.append(f"no commit observed for the commit of slot {swap.slot} due in cycle {cycle}")
        elif bound is None:
            self.violations.append("SLV_IRC_COMMIT_HOLD_MAX is not defined in slv_irc.vh, so the hold is not bounded")
        elif swap.commit - first_due > bound:
            since = "it" if replaced_due is None else "the replaced table's commit"
            self.violations.append(f"commit of slot {swap.slot} in cycle {swap.commit}, {swap.commit - first_due} "
                                   f"cycles after {since} became due in cycle {first_due}, more than "
                                   f"SLV_IRC_COMMIT_HOLD_MAX = {bound}")
        if swap.commit is not None and swap.commit > cycle and holder is None and self._due_is_exact():
            self.violations.append(f"commit of slot {swap.slot} held from cycle {cycle} to {swap.commit}, while the "
                                   "covariance unit held no whole PRB for the write bank")
        if self.undo is not None:
            self.undo["violations"] = self.violations[found:]
        if swap.commit is not None and self.undo is not None and self.undo["stats"] < len(self.stats.commits):
            self.stats.commits[self.undo["stats"]]["observed"] = swap.commit

    def _due_is_exact(self):
        """Whether the due cycle is the design's own: not so while erased tiles of an early end may still issue."""
        span = self.spans[-1] if self.spans and self.spans[-1].epoch == self.epoch else None
        return span is None or not span.erased

    # channel store
    def _channel_beat(self, beat):
        if self.ch_drop_until_sop and not beat.sop:
            return
        self.ch_drop_until_sop = False
        if beat.sop:
            self.ch_count = 0
            self.ch_sop = beat
            self.ch_rows = []
            self.ch_cov_packet = getattr(beat, "cov", False)
        elif self.ch_sop is None:
            return
        else:
            self.ch_count += 1
        difference = (beat.slot - self._write_slot()) & 0xFF
        # the admission drops a late beat of a covariance packet, so the covariance unit never sees it
        reaches_unit = not (self.ch_cov_packet and difference >= 128)
        if beat.sop and reaches_unit:
            if self.ch_irc is not None and (self.ch_irc["taken"] or self.ch_irc["beats"]):
                self._irc_emit(good=False)
            self.ch_irc = None
            if self.ch_cov_packet:
                self.ch_irc = {"first": beat.first_tile, "ordinal": 0, "taken": 0, "named_ok": True, "words": [],
                               "cexp": 0, "control": 0, "beats": 0, "fields_ok": True, "rows": [], "tiles": [],
                               "entry": None, "discard": False, "spoiled": False}
        if difference == 0:
            if beat.sop:
                self.write_bank.nvar[beat.alloc] = beat.nvar
            if self.ch_irc is not None:
                self._irc_beat(beat)
            else:
                tile = self.ch_sop.first_tile + self.ch_count // spec.SLV_NUM_ANT
                first_row = self.ch_count % spec.SLV_NUM_ANT == 0
                if first_row and tile < spec.SLV_NUM_TILE and (beat.sop or tile % spec.SLV_TILES_PER_PRB == 0):
                    self.write_bank.whitening.pop(tile // spec.SLV_TILES_PER_PRB, None)
                self.ch_rows.append(unpack_complex_words(beat.data))
                if len(self.ch_rows) == spec.SLV_NUM_ANT:
                    if tile < spec.SLV_NUM_TILE:
                        self.write_bank.tiles[tile] = self.ch_rows
                    self.ch_rows = []
        elif difference >= 128:
            self.ch_rows = []
            if self.ch_late_packet is not self.ch_sop:
                self.ch_late_packet = self.ch_sop
                self.counters["LATE_CHAN"] += 1
                self._ev_condition(beat.cycle, spec.SLV_LOG_LATE_CHAN, alloc=self.ch_sop.alloc, slot=beat.slot)
        else:
            self.violations.append(
                f"channel beat tagged slot {beat.slot} accepted in cycle {beat.cycle} while the write bank "
                f"holds slot {self._write_slot()}, it must wait")
        if beat.last:
            self.ch_sop = None
            if reaches_unit:
                self.ch_irc = None

    # covariance unit, after the admission
    def _irc_beat(self, beat):
        state = self.ch_irc
        first_tile = state["first"] + spec.SLV_TILES_PER_PRB * state["ordinal"]
        named = beat.first_tile
        if getattr(beat, "cov", False):
            state["discard"] = False
            if state["beats"]:
                self._irc_emit(good=False)
                first_tile += spec.SLV_TILES_PER_PRB
            if named < first_tile:
                state["discard"] = True
            else:
                while named >= first_tile + spec.SLV_TILES_PER_PRB:
                    self._irc_emit(good=False)
                    first_tile += spec.SLV_TILES_PER_PRB
                state["taken"] += 1
                state["named_ok"] = state["named_ok"] and named == first_tile
                if state["taken"] == 1:
                    state["cexp"] = beat.cexp
                if state["taken"] <= spec.SLV_COV_BEATS:
                    state["words"].append(beat.data)
                if state["taken"] == spec.SLV_COV_BEATS:
                    state["control"] = self.irc_control
        elif not state["discard"]:
            ready = state["taken"] == spec.SLV_COV_BEATS and state["named_ok"] and not state["spoiled"]
            if state["beats"] == 0 and ready and first_tile % spec.SLV_TILES_PER_PRB == 0:
                self._irc_factor()
            state["fields_ok"] = state["fields_ok"] and named == first_tile + state["beats"] // spec.SLV_NUM_ANT
            state["beats"] += 1
            state["rows"].append(unpack_complex_words(beat.data))
            if len(state["rows"]) == spec.SLV_NUM_ANT:
                state["tiles"].append(state["rows"])
                state["rows"] = []
            if state["beats"] == PRB_BEATS:
                good = (ready and state["fields_ok"] and first_tile % spec.SLV_TILES_PER_PRB == 0
                        and first_tile + spec.SLV_TILES_PER_PRB <= 1 << spec.SLV_TILE_W)
                self._irc_emit(good=good, cycle=beat.cycle)
                return
        if beat.last:
            self._irc_emit(good=False)

    def _irc_abandon(self):
        """A commit or a retag spoils the current PRB of a covariance packet when part of it was taken.

        The PRB stays current and leaves as dropped by the framing steps: after its twelfth tile
        beat when the rest of its packet is written, or when a later covariance beat, its TLAST or
        the next packet reaches the unit. A late covariance packet does not, since the admission
        drops its beats.
        """
        state = self.ch_irc
        if state is None or not (state["taken"] or state["beats"]):
            return None
        state["spoiled"] = True
        return (state["first"] + spec.SLV_TILES_PER_PRB * state["ordinal"]) // spec.SLV_TILES_PER_PRB

    def _irc_factor(self):
        """Factorization at the first tile beat of a PRB with its two covariance beats."""
        state = self.ch_irc
        control = state["control"]
        shift = (control >> spec.SLV_IC_LOAD_SHIFT_LSB) & ((1 << spec.SLV_IRC_LOAD_SHIFT_W) - 1)
        enable = bool((control >> spec.SLV_IC_LOAD_EN) & 1)
        wm, wexp, floored = self.irc.prb(covariance_codes(state["words"]), state["cexp"], self.ch_sop.nvar, shift,
                                         enable)
        self.irc_counters["IRC_FLOOR"] += floored
        state["entry"] = WhiteningEntry(wm, wexp, self.ch_sop.alloc)

    def _irc_emit(self, good, cycle=None):
        """The current PRB leaves; a good one is written with its W, a dropped one not at all.

        A good PRB below 273 holds a commit that becomes due after `cycle`, the handshake of its
        last tile beat, until a retag or a swap ends its claim on the write bank.
        """
        state = self.ch_irc
        first_tile = state["first"] + spec.SLV_TILES_PER_PRB * state["ordinal"]
        prb = first_tile // spec.SLV_TILES_PER_PRB
        if good:
            entry = state["entry"]
            for offset, rows in enumerate(state["tiles"]):
                tile = first_tile + offset
                if tile < spec.SLV_NUM_TILE:
                    if entry.wm is not None:
                        rows = self.irc.channel(entry.wm, entry.wexp, rows)
                    self.write_bank.tiles[tile] = rows
            if prb < spec.SLV_NUM_PRB:
                self.write_bank.whitening[prb] = entry
                self.hold_prb = (prb, cycle)
        else:
            self.irc_counters["COV_MISPLACED"] += 1
        state.update(ordinal=state["ordinal"] + 1, taken=0, named_ok=True, words=[], beats=0, fields_ok=True,
                     rows=[], tiles=[], entry=None, spoiled=False)

    # ingest
    def _belongs_active(self, index):
        if self.active is None:
            return False
        if index == 0 and self.pending is not None:
            return False
        return index > self.last_started

    def _strobe_seen(self, index, cycle):
        """Whether symbol `index`'s strobe of the active slot, or a later slot strobe, came before cycle."""
        start = self.active.strobe_index
        for position, (strobe_cycle, slot, _) in enumerate(self.strobe_log[start:]):
            if strobe_cycle >= cycle:
                return False
            if position > 0 and slot:
                return True
            if position == index:
                return True
        return False

    def _start_symbol(self, beat):
        if self.swap_due is not None:
            self._swap()
        index = beat.symbol
        if not self._belongs_active(index):
            if self.pending is None:
                self.violations.append(f"symbol {index} started in cycle {beat.cycle} with no table to commit")
                return False
            self._commit(beat.cycle, f"symbol {index} waiting", "waiting", self._waiting_due(beat))
        elif not self._strobe_seen(index, beat.cycle):
            self.violations.append(f"symbol {index} of slot {self.active.slot} started in cycle {beat.cycle} "
                                   "before its strobe")
        swap = self.swaps[-1] if self.swaps and self.swaps[-1].epoch == self.epoch else None
        if self.last_started < 0 and swap is not None and swap.commit is not None and beat.cycle <= swap.commit:
            self.violations.append(f"symbol {index} of slot {self.active.slot} started in cycle {beat.cycle}, "
                                   f"not after its commit in cycle {swap.commit}")
        if index != self.last_started + 1:
            self.counters["SYM_SEQ"] += 1
            self._ev_condition(beat.cycle, spec.SLV_LOG_SYM_SEQ, slot=self.active.slot, symbol=index)
        self.last_started = index
        self.ingest = "symbol"
        self.symbol = {"index": index, "count": 0, "slot": self.active.slot, "time": self.sym_time[index],
                       "table": self.active.entries, "bank": self.read_bank, "tiles": {}, "issued": set(),
                       "strobe": self.sym_strobe_cycle.get(index)}
        self._ev_symbol_start(beat.cycle)
        return True

    def _allocation_of(self, tile_index):
        for alloc, entry in enumerate(self.symbol["table"]):
            if entry is not None and tile_index in entry.tiles():
                return alloc, entry
        return None, None

    def _make_tile(self, tile_index, erase_reason=None, cycle=None):
        alloc, entry = self._allocation_of(tile_index)
        if entry is None:
            return None
        vmask = entry.vmask(self.symbol["index"])
        if not vmask:
            return None
        tiles = entry.tiles()
        bank = self.symbol["bank"]
        h = bank.tiles.get(tile_index)
        tile = Tile(alloc, entry, self.symbol["slot"], self.symbol["index"], self.symbol["time"], tile_index,
                    vmask, tile_index == tiles[0], tile_index == tiles[-1], epoch=self.epoch,
                    strobe_cycle=self.symbol["strobe"])
        whitening = None
        if erase_reason is None:
            whitening, mismatch = self._irc_check(alloc, entry, bank, tile_index)
            if mismatch:
                self.irc_counters["IRC_MISMATCH"] += 1
                self._ev_condition(cycle, spec.SLV_LOG_IRC_MISMATCH, alloc=alloc, slot=self.symbol["slot"],
                                   symbol=self.symbol["index"], rnti=entry.rnti)
                erase_reason = "irc mismatch" if h is not None else "no channel, irc mismatch"
        if erase_reason is not None:
            tile.erase, tile.reason = True, erase_reason
        elif h is None:
            tile.erase, tile.reason = True, "no channel"
        else:
            tile.h = h
            tile.nvar = bank.nvar.get(alloc)
            samples = self.symbol["tiles"].get(tile_index, {})
            tile.y = [samples.get(i, [(0, 0)] * 4) if (vmask >> i) & 1 else [(0, 0)] * 4
                      for i in range(spec.SLV_TILE_VEC)]
            if whitening is not None:
                tile.irc, tile.wexp = True, whitening.wexp
                if whitening.wm is not None:
                    tile.y = [self.irc.re(whitening.wm, whitening.wexp, vector) if (vmask >> i) & 1 else vector
                              for i, vector in enumerate(tile.y)]
        return tile

    @staticmethod
    def _irc_check(alloc, entry, bank, tile_index):
        """The PRB's whitening entry when the tile is whitened, and whether it disagrees with the descriptor."""
        stored = bank.whitening.get(tile_index // spec.SLV_TILES_PER_PRB)
        if entry.irc:
            if stored is None or stored.alloc != alloc:
                return None, True
            return stored, False
        return None, stored is not None

    def _issue(self, tile, cycle):
        tile.issue_cycle = cycle
        self.tiles.append(tile)
        self.stats.tile(tile)
        self.counters["TILE_ISSUED"] += 1
        if tile.erase:
            self.counters["ERASED_TILE"] += 1
        self.symbol["issued"].add(tile.tile)

    def _end_symbol(self, early, cycle=None):
        issued_before = len(self.tiles)
        if early:
            self.counters["EARLY_END"] += 1
            for tile_index in range(spec.SLV_NUM_TILE):
                if tile_index not in self.symbol["issued"]:
                    tile = self._make_tile(tile_index, "early end")
                    if tile is not None:
                        self._issue(tile, None)
        self._ev_symbol_end(cycle, early, self.tiles[issued_before:])
        if self.symbol["index"] == spec.SYMBOLS_PER_SLOT - 1:
            self.active_sym13_done = True
        self.symbol = None

    def _re_beat(self, beat):
        if self.ingest == "drop_reset":
            if beat.last:
                self.ingest = "idle"
            return
        if self.ingest == "drop_index":
            if beat.symbol == self.drop_index:
                if beat.last:
                    self.ingest = "idle"
                    self._eager_commit(beat.cycle)
                return
            self.ingest = "idle"
        if self.ingest == "symbol" and beat.symbol != self.symbol["index"]:
            self._end_symbol(early=True, cycle=_offered_cycle(beat))
            self.ingest = "idle"
        if self.ingest == "idle":
            if not self._start_symbol(beat):
                return
        symbol = self.symbol
        subcarrier = symbol["count"]
        symbol["count"] += 1
        tile_index, vector = divmod(subcarrier, spec.SLV_TILE_VEC)
        symbol["tiles"].setdefault(tile_index, {})[vector] = unpack_complex_words(beat.data)
        if vector == spec.SLV_TILE_VEC - 1:
            tile = self._make_tile(tile_index, cycle=beat.cycle)
            if tile is not None:
                self._issue(tile, beat.cycle)
            symbol["tiles"].pop(tile_index, None)
        if symbol["count"] == spec.SLV_NUM_SC:
            self._end_symbol(early=False, cycle=beat.cycle)
            if beat.last:
                self.ingest = "idle"
            else:
                self.counters["TLAST_MISSING"] += 1
                self._ev_condition(beat.cycle, spec.SLV_LOG_TLAST_MISSING, slot=symbol["slot"],
                                   symbol=symbol["index"])
                self.ingest = "drop_index"
                self.drop_index = beat.symbol
            self._eager_commit(beat.cycle)
        elif beat.last:
            self._end_symbol(early=True, cycle=beat.cycle)
            self.ingest = "idle"
            self._eager_commit(beat.cycle)

    # replay
    def run(self, apb_log=(), strobes=(), re_beats=(), ch_beats=(), resets=(), commits=None):
        """Replay the logs and return the predicted beats in order.

        commits, when given, lists every commit cycle the test observed. Each swap then takes the
        first one at or after its due cycle, no channel beat may be taken from the due cycle up to
        and including the commit, the commit must come within SLV_IRC_COMMIT_HOLD_MAX cycles, a slot
        strobe before a held commit replaces its table, and the statistics follow the commit.
        """
        self.resets = resets
        if commits is not None:
            self.observed_commits = sorted(commits)
            self.claimed_commits = set()
        events = []
        for low, _release, ready in resets[1:]:
            events.append((low, 9, "reset", ready))
        for beat in re_beats:
            events.append((beat.cycle, 1, "re", beat))
        for beat in ch_beats:
            events.append((beat.cycle, 2, "ch", beat))
        for transfer in apb_log:
            if transfer.write and not transfer.slverr:
                if transfer.addr == spec.SLV_REG_SLOT_NEXT and transfer.strb & 1:
                    events.append((transfer.cycle + 1, 3, "slot_next", transfer))
                else:
                    events.append((transfer.cycle, 3, "apb", transfer))
        for strobe in strobes:
            events.append((strobe.cycle, 4, "strobe", strobe))
        events.sort(key=lambda event: (event[0], event[1]))
        ready_cycle = resets[0][2] if resets else 0
        for cycle, _order, kind, payload in events:
            if self.swap_due is not None and cycle >= self.swap_due:
                self._swap()
            if kind == "reset":
                self._ev_cut(cycle)
                self._reset_state(self.epoch + 1)
                ready_cycle = payload
                continue
            if kind in ("re", "ch", "apb", "slot_next") and cycle < ready_cycle:
                self.violations.append(f"{kind} transfer completed in cycle {cycle}, ports ready from {ready_cycle}")
            if kind == "re":
                self._re_beat(payload)
            elif kind == "ch":
                self._channel_beat(payload)
            elif kind == "strobe":
                self._strobe(payload)
            elif kind == "slot_next":
                self._slot_next_write(payload.data, cycle)
            else:
                self._apb_write(payload.addr, payload.data, payload.strb)
        if self.swap_due is not None:
            self._swap()
        if self.observed_commits is not None:
            for cycle in self.observed_commits:
                if cycle not in self.claimed_commits:
                    self.violations.append(f"commit observed in cycle {cycle} where none was due")
        self._check_commit_windows(ch_beats, resets)
        return self.expected_beats()

    def _check_commit_windows(self, ch_beats, resets):
        """No channel beat from the cycle in which a commit became due up to and including the commit,
        nor in the cycle of a retag, the capture cycle of a replacing strobe or the cycle of a SLOT_NEXT load.

        A commit for a waiting symbol is known only at that symbol's first beat, so the beats are
        checked after the replay. Without the observed commits only the due cycle is checked.
        """
        for cycle, epoch in self.retag_cycles:
            for beat in ch_beats:
                if beat.cycle == cycle and _epoch_of(beat.cycle, resets) == epoch:
                    self.violations.append(f"channel beat taken in cycle {cycle}, the cycle of a retag")
        for due, commit, slot, epoch in self.commit_windows:
            for beat in ch_beats:
                if _epoch_of(beat.cycle, resets) != epoch:
                    continue
                if commit is None and beat.cycle == due:
                    self.violations.append(f"channel beat taken in cycle {beat.cycle}, in which the commit is due")
                elif commit is not None and due <= beat.cycle <= commit:
                    self.violations.append(f"channel beat taken in cycle {beat.cycle}, while the commit of slot {slot} "
                                           f"was due (cycles {due} to {commit})")

    # output
    def tile_llrs(self, tile):
        """The tile's 8-bit LLRs in codeword order, or None when not predicted."""
        count = tile.llr_count()
        if tile.erase:
            return [0] * count
        if self.lane_tile is None or self.nrec_word is None or tile.nvar is None:
            return None
        nrec = self.tile_nrec(tile)
        if nrec is None:
            return None
        h = np.array([[complex(i, q) for i, q in row] for row in tile.h])
        y = np.array([[complex(i, q) for i, q in vector] for vector in tile.y])
        vectors = self.lane_tile(h, y, tile.entry.layers, tile.entry.mod, tile.entry.scale, nrec, False)
        bits = spec.BITS_PER_SYMBOL[tile.entry.mod]
        values = []
        for vector in tile.valid_vectors():
            for layer in range(tile.entry.layers):
                for bit in range(bits):
                    values.append(spec.llr_to_8bit(vectors[vector][layer * spec.SLV_BITS_MAX + bit]))
        return values

    def tile_nrec(self, tile):
        """The noise reciprocal word of a tile's descriptor, 2^(-2e) for a whitened tile."""
        if tile.irc:
            return self.irc.nrec_word(tile.wexp)
        return None if tile.nvar is None or self.nrec_word is None else self.nrec_word(tile.nvar)

    def expected_beats(self):
        beats = []
        for tile in self.tiles:
            llrs = self.tile_llrs(tile)
            count = tile.llr_count()
            total = tile.beats()
            for index in range(total):
                used = min(spec.SLV_LLR_PER_BEAT, count - index * spec.SLV_LLR_PER_BEAT)
                chunk = None if llrs is None else llrs[index * 16:index * 16 + used]
                cycle = None
                if tile.issue_cycle is not None:
                    cycle = tile.issue_cycle + spec.TILE_LATENCY - (total - 1 - index)
                beats.append(ExpectedBeat(tile, index, (1 << used) - 1, tile.last and index == total - 1,
                                          tile.user_word(), chunk, cycle))
        return beats


@dataclass
class Comparison:
    """Outcome of comparing observed LLR beats with the prediction."""
    errors: list = field(default_factory=list)
    beats_checked: int = 0
    values_checked: int = 0
    latencies: list = field(default_factory=list)
    packets: int = 0

    def error(self, text):
        self.errors.append(text)

    def summary(self):
        latency = "none measured"
        if self.latencies:
            latency = f"{min(self.latencies)} to {max(self.latencies)} cycles over {len(self.latencies)} tiles"
        return (f"{self.beats_checked} beats and {self.packets} packets compared, {self.values_checked} LLR "
                f"values compared, latency {latency}, {len(self.errors)} errors")


def _epoch_of(cycle, resets):
    epoch = 0
    for low, _release, _ready in resets[1:]:
        if cycle > low:
            epoch += 1
    return epoch


def _user_fields(user):
    return {"rnti": (user >> spec.SLV_LU_RNTI_LSB) & 0xFFFF, "slot": (user >> spec.SLV_LU_SLOT_LSB) & 0xFF,
            "symbol": (user >> spec.SLV_LU_SYM_LSB) & 0xF,
            "time": (user >> spec.SLV_LU_TIME_LSB) & ((1 << 64) - 1),
            "erase": (user >> spec.SLV_LU_ERASE_LSB) & 1}


def compare(expected, observed, resets=(), check_timing=False, max_errors=12):
    """Compare predicted and observed beats epoch by epoch (an epoch ends at a reset).

    In an epoch cut by a reset the observed beats must be a prefix of the
    prediction, since a reset drops what is in flight. check_timing asks for the
    exact cycle of every beat whose tile has a known issue cycle.
    """
    result = Comparison()
    epochs = max([_epoch_of(b.cycle, resets) for b in observed] + [e.tile.epoch for e in expected] + [0]) + 1
    for epoch in range(epochs):
        want = [e for e in expected if e.tile.epoch == epoch]
        got = [b for b in observed if _epoch_of(b.cycle, resets) == epoch]
        cut = epoch < len(resets) - 1
        if len(got) > len(want) or (not cut and len(got) != len(want)):
            result.error(f"epoch {epoch}: {len(got)} beats observed, {len(want)} predicted")
        for position, (prediction, beat) in enumerate(zip(want, got)):
            result.beats_checked += 1
            where = (f"epoch {epoch} beat {position} (tile {prediction.tile.tile} beat {prediction.index}, "
                     f"slot {prediction.tile.slot} symbol {prediction.tile.symbol} rnti {prediction.tile.entry.rnti})")
            if beat.keep != prediction.keep:
                result.error(f"{where}: TKEEP 0x{beat.keep:04x}, expected 0x{prediction.keep:04x}")
            if beat.last != prediction.last:
                result.error(f"{where}: TLAST {int(beat.last)}, expected {int(prediction.last)}")
            if beat.user != prediction.user:
                result.error(f"{where}: TUSER {_user_fields(beat.user)}, expected {_user_fields(prediction.user)}")
            if prediction.llrs is not None:
                got_llrs = beat.llrs()
                result.values_checked += len(prediction.llrs)
                if got_llrs[:len(prediction.llrs)] != prediction.llrs:
                    result.error(f"{where}: LLRs {got_llrs}, expected {prediction.llrs}")
            if prediction.last:
                result.packets += 1
            if check_timing and prediction.cycle is not None:
                if beat.cycle != prediction.cycle:
                    result.error(f"{where}: handshake in cycle {beat.cycle}, expected {prediction.cycle} "
                                 f"(issue {prediction.tile.issue_cycle} + {spec.TILE_LATENCY})")
            if prediction.index == prediction.tile.beats() - 1 and prediction.tile.issue_cycle is not None:
                result.latencies.append(beat.cycle - prediction.tile.issue_cycle)
            if len(result.errors) >= max_errors:
                result.error("further comparison stopped")
                return result
    return result


def check_stream_invariants(observed, resets=()):
    """Rules that hold for any LLR stream: TKEEP shape and TUSER constant within a packet."""
    errors = []
    packet_user = None
    previous_epoch = 0
    for position, beat in enumerate(observed):
        epoch = _epoch_of(beat.cycle, resets)
        if epoch != previous_epoch:
            packet_user = None
            previous_epoch = epoch
        keep = beat.keep
        if keep == 0 or keep & (keep + 1):
            errors.append(f"beat {position}: TKEEP 0x{keep:04x} is not a run of low bytes")
        fields = _user_fields(beat.user)
        fields.pop("erase")
        if packet_user is not None and fields != packet_user:
            errors.append(f"beat {position}: TUSER {fields} changed inside a packet that began with {packet_user}")
        packet_user = None if beat.last else fields
    return errors


# deadline checks and event log, log side

EVENT_COUNTERS = {"LATE_INPUT": spec.SLV_CNT_LATE_INPUT, "LATE_OUTPUT": spec.SLV_CNT_LATE_OUTPUT,
                  "EVLOG_LOST": spec.SLV_CNT_EVLOG_LOST, "STATS_DROPPED": spec.SLV_CNT_STATS_DROPPED}
KIND_COUNTER = {spec.SLV_LOG_LATE_INPUT: "LATE_INPUT", spec.SLV_LOG_LATE_OUTPUT: "LATE_OUTPUT"}
KIND_IRQ = {spec.SLV_LOG_LATE_INPUT: spec.SLV_IRQ_LATE_INPUT, spec.SLV_LOG_LATE_OUTPUT: spec.SLV_IRQ_LATE_OUTPUT,
            spec.SLV_LOG_SLOT_SKIPPED: spec.SLV_IRQ_SLOT_SKIPPED, spec.SLV_LOG_LATE_CHAN: spec.SLV_IRQ_LATE_CHAN,
            spec.SLV_LOG_TLAST_MISSING: spec.SLV_IRQ_FRAMING, spec.SLV_LOG_EARLY_END: spec.SLV_IRQ_FRAMING,
            spec.SLV_LOG_SYM_SEQ: spec.SLV_IRQ_FRAMING, spec.SLV_LOG_IRC_MISMATCH: spec.SLV_IRQ_IRC_MISMATCH}
MODELLED_IRQ = sorted(set(KIND_IRQ.values()) | {spec.SLV_IRQ_EVLOG_LOST, spec.SLV_IRQ_STATS_DROPPED})
EVLOG_DATA = [spec.SLV_REG_EVLOG_DATA0, spec.SLV_REG_EVLOG_DATA1, spec.SLV_REG_EVLOG_DATA2, spec.SLV_REG_EVLOG_DATA3]

# a counter or interrupt bit may follow its condition by a few cycles, so reads
# and clears this close behind one are undecided
EVENT_SETTLE = 16


def evlog_latency():
    """SLV_EVLOG_LAT from the include files, None while no include defines it."""
    if "SLV_EVLOG_LAT" in spec.INC:
        return spec.INC["SLV_EVLOG_LAT"]
    names = sorted(path.name for path in spec.INCLUDE_DIR.glob("*.vh"))
    return spec.read_includes(names).get("SLV_EVLOG_LAT")


def matched_beats(expected, observed, resets=()):
    """(prediction, observed beat) pairs, epoch by epoch, paired in order as compare() pairs them."""
    pairs = []
    epochs = max([_epoch_of(b.cycle, resets) for b in observed] + [e.tile.epoch for e in expected] + [0]) + 1
    for epoch in range(epochs):
        want = [e for e in expected if e.tile.epoch == epoch]
        got = [b for b in observed if _epoch_of(b.cycle, resets) == epoch]
        pairs += list(zip(want, got))
    return pairs


def _merge(old, data, strb):
    mask = sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)
    return (old & ~mask) | (data & mask)


class _Settling:
    """A counter or status bit whose update follows its condition by an unknown few cycles."""

    def __init__(self):
        self.value = 0
        self.until = None

    def bump(self, cycle, amount=1, settle=EVENT_SETTLE, width=32, saturate=False):
        if self.value is not None:
            total = self.value + amount
            if not amount:
                self.value = 1
            elif saturate:
                self.value = min(total, (1 << width) - 1)
            else:
                self.value = total & ((1 << width) - 1)
        self.until = cycle + settle if self.until is None else max(self.until, cycle + settle)

    def clear(self, cycle):
        self.value = None if self.until is not None and cycle <= self.until else 0

    def read(self, cycle):
        if self.until is not None and cycle <= self.until:
            return None
        return self.value


class EventLogModel:
    """Event records, log contents, counters 8 to 10 and 12 and interrupt bits as the documents define them.

    build() takes the conditions TopModel collected, adds the late outputs from
    the observed LLR handshakes and the late inputs of cause 1 from the strobes
    and symbol spans, and stamps each record with time_count of its cycle.
    replay() runs the log against the APB log: a record enters the log at the
    edge SLV_EVLOG_LAT cycles after its condition, after the removal by an
    EVLOG_DATA3 read completing at that edge, and every read of an event
    register gets its expected value. A read is undecided (expected None) when
    the documents leave its value open, and check_apb() reports it as an error.
    """

    def __init__(self, model, time_at, latency=None, settle=EVENT_SETTLE):
        self.model = model
        self.time_at = time_at
        self.latency = evlog_latency() if latency is None else latency
        self.settle = settle
        self.records = []
        self.drops = []
        self.undecided = []
        self.erased_issue = {}
        self.reads = []
        self.meetings = []
        self.log = []
        self.lost = False
        self.counters = {}
        self.irq = {}

    # records
    def build(self, expected, observed, strobes, resets=(), sink_always_ready=False):
        pairs = matched_beats(expected, observed, resets)
        if sink_always_ready:
            for prediction, beat in pairs:
                tile = prediction.tile
                if tile.issue_cycle is None and prediction.index == tile.beats() - 1:
                    self.erased_issue[id(tile)] = beat.cycle - spec.TILE_LATENCY
        records = list(self.model.conditions)
        records += self._late_outputs(pairs)
        records += self._late_inputs_at_strobes(strobes, resets)
        for record in records:
            record.time = self.time_at(record.cycle)
        records.sort(key=lambda record: (record.cycle, record.kind))
        self.records = records
        return records

    def add_drops(self, dropped, reports, resets=()):
        """Quality records dropped by the statistics unit, as StatsModel lists them in dropped and drop_reports.

        Every dropped record counts in STATS_DROPPED and sets its interrupt bit,
        and every report adds a STATS_DROPPED record stamped at its arrival cycle.
        Without this call the model expects no drop at all.
        """
        self.drops += [(cycle, _epoch_of(cycle, resets)) for cycle, _record in dropped]
        for cycle, alloc, slot in reports:
            record = EventRecord(cycle, spec.SLV_LOG_STATS_DROPPED, alloc=alloc, slot=slot,
                                 epoch=_epoch_of(cycle, resets), time=self.time_at(cycle))
            self.records.append(record)
        self.records.sort(key=lambda record: (record.cycle, record.kind))
        return self.records

    def _issue_of(self, tile):
        if tile.issue_cycle is not None:
            return tile.issue_cycle
        return self.erased_issue.get(id(tile))

    def _late_outputs(self, pairs):
        records = []
        for prediction, beat in pairs:
            tile = prediction.tile
            if not prediction.last or tile.symbol >= STROBED_SYMBOLS or tile.strobe_cycle is None:
                continue
            if ((beat.cycle - tile.strobe_cycle) & CYCLE_MASK) > tile.entry.deadline:
                records.append(EventRecord(beat.cycle, spec.SLV_LOG_LATE_OUTPUT, alloc=tile.alloc, symbol=tile.symbol,
                                           slot=tile.slot, rnti=tile.entry.rnti, epoch=tile.epoch))
        return records

    def _late_inputs_at_strobes(self, strobes, resets):
        records = []
        for strobe in strobes:
            cycle = strobe.cycle
            epoch = _epoch_of(cycle, resets)
            if epoch and cycle < resets[epoch][2]:
                continue
            for span in self.model.spans:
                if span.epoch != epoch or span.symbol >= STROBED_SYMBOLS or cycle <= span.start:
                    continue
                if span.end is None or cycle <= span.end:
                    late = True
                else:
                    last = span.erased_end(self._issue_of)
                    if last is not None:
                        late = cycle <= last
                    elif span.bound is None or cycle <= span.bound:
                        self.undecided.append(f"strobe in cycle {cycle} while the erased tiles of symbol "
                                              f"{span.symbol} (early end in cycle {span.end}) may still be issued")
                        continue
                    else:
                        late = False
                if late:
                    records.append(EventRecord(cycle, spec.SLV_LOG_LATE_INPUT, cause=1, symbol=span.symbol,
                                               slot=span.slot, epoch=epoch))
        return records

    # log, counters and interrupt status over the APB log
    def _reset_registers(self):
        self.log = []
        self.lost = False
        self.counters = {name: _Settling() for name in EVENT_COUNTERS}
        self.irq = {bit: _Settling() for bit in MODELLED_IRQ}
        self.irq_mask = 0
        self.in_deadline = spec.SLV_IN_DEADLINE_RESET

    def replay(self, apb_log, resets=()):
        if self.latency is None:
            raise RuntimeError("SLV_EVLOG_LAT is not defined in the include files, the event log cannot be checked")
        timeline = {}

        def at(cycle, order, kind, payload):
            timeline.setdefault(cycle, []).append((order, kind, payload))

        for transfer in apb_log:
            at(transfer.cycle, 0, "apb", transfer)
        for record in self.records:
            at(record.cycle, 1, "condition", record)
            at(record.cycle + self.latency, 2, "add", record)
        for cycle, epoch in self.drops:
            at(cycle, 1, "drop", epoch)
        for low, _release, _ready in resets[1:]:
            at(low, 3, "reset", None)
        self._reset_registers()
        epoch = 0
        for cycle in sorted(timeline):
            items = sorted(timeline[cycle], key=lambda item: item[0])
            arriving = []
            for _order, kind, payload in items:
                if kind == "apb":
                    self._access(payload)
                elif kind == "condition" and payload.epoch == epoch:
                    if payload.kind in KIND_COUNTER:
                        self.counters[KIND_COUNTER[payload.kind]].bump(cycle, settle=self.settle)
                    if payload.kind in KIND_IRQ:
                        self.irq[KIND_IRQ[payload.kind]].bump(cycle, amount=0, settle=self.settle)
                elif kind == "drop" and payload == epoch:
                    self.counters["STATS_DROPPED"].bump(cycle, settle=self.settle, saturate=True)
                    self.irq[spec.SLV_IRQ_STATS_DROPPED].bump(cycle, amount=0, settle=self.settle)
                elif kind == "add" and payload.epoch == epoch:
                    arriving.append(payload)
                elif kind == "reset":
                    epoch += 1
                    self._reset_registers()
            if arriving:
                self._arrive(cycle, arriving)
        return self.reads

    def _arrive(self, cycle, arriving):
        level_before = len(self.log)
        removed = getattr(self, "_removed_at", None) == cycle
        for record in sorted(arriving, key=lambda record: record.kind):
            if len(self.log) < spec.SLV_LOG_DEPTH:
                self.log.append(record)
                record.logged = True
            else:
                record.logged = False
                self.lost = True
                self.counters["EVLOG_LOST"].bump(cycle, settle=self.settle)
                self.irq[spec.SLV_IRQ_EVLOG_LOST].bump(cycle, amount=0, settle=self.settle)
        if removed:
            self.meetings.append((cycle, level_before + 1, len(arriving), len(self.log)))

    def _access(self, transfer):
        addr, cycle = transfer.addr, transfer.cycle
        expected, mask, note = None, 0xFFFFFFFF, None
        if transfer.write:
            if transfer.slverr:
                return
            if addr == spec.SLV_REG_EVLOG_STATUS and (transfer.strb >> 1) & 1 and (transfer.data >> spec.SLV_ELS_LOST) & 1:
                self.lost = False
            elif addr == spec.SLV_REG_IN_DEADLINE:
                self.in_deadline = _merge(self.in_deadline, transfer.data, transfer.strb) & 0xFFFF
            elif addr == spec.SLV_REG_IRQ_MASK:
                self.irq_mask = _merge(self.irq_mask, transfer.data, transfer.strb) & ((1 << spec.SLV_NUM_IRQ) - 1)
            elif addr == spec.SLV_REG_IRQ_STATUS:
                for bit, state in self.irq.items():
                    if (transfer.data >> bit) & 1 and (transfer.strb >> (bit // 8)) & 1:
                        state.clear(cycle)
            elif addr == spec.SLV_REG_CNT_CLEAR:
                for name, index in EVENT_COUNTERS.items():
                    if (transfer.data >> index) & 1 and (transfer.strb >> (index // 8)) & 1:
                        self.counters[name].clear(cycle)
            return
        if addr == spec.SLV_REG_EVLOG_STATUS:
            expected = len(self.log) << spec.SLV_ELS_LEVEL_LSB | int(self.lost) << spec.SLV_ELS_LOST
            note = "EVLOG_STATUS"
        elif addr in EVLOG_DATA:
            word = EVLOG_DATA.index(addr)
            expected = self.log[0].words()[word] if self.log else 0
            note = f"EVLOG_DATA{word}" + (f" of {self.log[0]}" if self.log else " of an empty log")
            if word == 3 and self.log:
                self.log.pop(0)
                self._removed_at = cycle
        elif addr == spec.SLV_REG_IN_DEADLINE:
            expected, note = self.in_deadline, "IN_DEADLINE"
        elif addr == spec.SLV_REG_IRQ_STATUS:
            expected, mask, note = 0, 0, "IRQ_STATUS, bits of the logged kinds"
            for bit, state in self.irq.items():
                value = state.read(cycle)
                if value is None:
                    expected, note = None, f"IRQ_STATUS bit {bit} undecided"
                    break
                expected |= value << bit
                mask |= 1 << bit
        else:
            for name, index in EVENT_COUNTERS.items():
                if addr == spec.SLV_REG_CNT_BASE + 4 * index:
                    expected, note = self.counters[name].read(cycle), f"counter {name}"
                    if expected is None:
                        note += " undecided"
            if note is None:
                return
        self.reads.append((transfer, expected, mask, note))

    def check_apb(self):
        """Every event register read against its expected value; undecided reads are errors too."""
        errors = []
        for transfer, expected, mask, note in self.reads:
            where = f"read of 0x{transfer.addr:03x} in cycle {transfer.cycle} ({note})"
            if transfer.slverr:
                errors.append(f"{where}: PSLVERR")
            elif expected is None:
                errors.append(f"{where}: the documents leave this value open, the test must read later")
            elif (transfer.data ^ expected) & mask:
                errors.append(f"{where}: 0x{transfer.data:08x}, expected 0x{expected:08x} under mask 0x{mask:08x}")
        errors += [f"undecided: {text}" for text in self.undecided]
        return errors

    def final_counters(self):
        return {name: state.value for name, state in self.counters.items()}

    def irq_line(self):
        """Expected irq after the last replayed edge, None where it depends on a bit not modelled or undecided."""
        if self.irq_mask & ~sum(1 << bit for bit in MODELLED_IRQ):
            return None
        status = 0
        for bit, state in self.irq.items():
            if state.value is None:
                return None
            status |= state.value << bit
        return int(bool(status & self.irq_mask))
