"""Transaction model of slv_irc: the packet framing of the covariance unit chapter and the model's arithmetic."""

from dataclasses import dataclass, field

from model import irc_model
from model import spec_constants as spec
from model.top_model import IRC_INC

ROWS = 4
TILES_PER_PRB = spec.SLV_TILES_PER_PRB
PRB_BEATS = TILES_PER_PRB * ROWS
NUM_PRB = spec.SLV_NUM_PRB
LAST_TILE = NUM_PRB * TILES_PER_PRB - 1
COV_BEAT_VALUES = IRC_INC["SLV_COV_BEAT_VALUES"]
SAMPLE_MASK = (1 << spec.SLV_SAMPLE_W) - 1


def user_field(user, lsb, width):
    return (user >> lsb) & ((1 << width) - 1)


def user_fields(user):
    return {
        "alloc": user_field(user, spec.SLV_CU_ALLOC_LSB, spec.SLV_ALLOC_W),
        "tile": user_field(user, spec.SLV_CU_TILE_LSB, spec.SLV_TILE_W),
        "nvar": user_field(user, spec.SLV_CU_NVAR_LSB, spec.SLV_NVAR_W),
        "slot": user_field(user, spec.SLV_CU_SLOT_LSB, spec.SLV_SLOT_W),
        "sop": user_field(user, spec.SLV_CU_SOP_LSB, 1),
        "cov": user_field(user, spec.SLV_CU_COV_LSB, 1),
        "cexp": user_field(user, spec.SLV_CU_CEXP_LSB, spec.SLV_CEXP_W),
    }


def output_user(user, sop):
    """The packet's TUSER on an output beat of an IRC packet: sop as given, cov and cexp zero."""
    keep_mask = (1 << spec.SLV_CH_USER_W) - 1
    for lsb, width in ((spec.SLV_CU_SOP_LSB, 1), (spec.SLV_CU_COV_LSB, 1), (spec.SLV_CU_CEXP_LSB, spec.SLV_CEXP_W)):
        keep_mask &= ~(((1 << width) - 1) << lsb)
    return (user & keep_mask) | (int(sop) << spec.SLV_CU_SOP_LSB)


def unpack_row(word):
    """Four (I, Q) codes of a channel beat, layer l at bits [32l+31:32l]."""
    row = []
    for layer in range(4):
        i = irc_model.signed(word >> (32 * layer), spec.SLV_SAMPLE_W)
        q = irc_model.signed(word >> (32 * layer + 16), spec.SLV_SAMPLE_W)
        row.append((i, q))
    return row


def pack_row(row):
    word = 0
    for layer, (i, q) in enumerate(row):
        word |= ((i & SAMPLE_MASK) | ((q & SAMPLE_MASK) << 16)) << (32 * layer)
    return word


def unpack_cov(words):
    values = []
    for word in words:
        for position in range(COV_BEAT_VALUES):
            values.append(irc_model.signed(word >> (spec.SLV_COV_W * position), spec.SLV_COV_W))
    return values


def unpack_entry(entry):
    """(wm codes, e, alloc) of a whitening store entry."""
    wm = [irc_model.signed(entry >> (IRC_INC["SLV_WS_WM_LSB"] + spec.SLV_WM_W * k), spec.SLV_WM_W)
          for k in range(IRC_INC["SLV_MAT_VALUES"])]
    e = irc_model.signed(entry >> IRC_INC["SLV_WS_EXP_LSB"], spec.SLV_WEXP_W)
    alloc = user_field(entry, IRC_INC["SLV_WS_ALLOC_LSB"], spec.SLV_ALLOC_W)
    return wm, e, alloc


def pack_entry(wm, e, alloc):
    entry = 0
    for k, code in enumerate(wm):
        entry |= (code & ((1 << spec.SLV_WM_W) - 1)) << (IRC_INC["SLV_WS_WM_LSB"] + spec.SLV_WM_W * k)
    entry |= (e & ((1 << spec.SLV_WEXP_W) - 1)) << IRC_INC["SLV_WS_EXP_LSB"]
    entry |= alloc << IRC_INC["SLV_WS_ALLOC_LSB"]
    return entry


@dataclass
class InBeat:
    data: int
    user: int
    last: bool = False
    note: str = ""


@dataclass
class OutBeat:
    data: int
    user: int
    last: bool
    keep: bool

    def matches(self, other):
        """Data is compared on kept beats only, a dropped beat's data is not written."""
        if (self.user, self.last, self.keep) != (other.user, other.last, other.keep):
            return False
        return not self.keep or self.data == other.data


@dataclass
class Expected:
    out: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    clears: list = field(default_factory=list)
    write_beats: list = field(default_factory=list)
    clear_beats: list = field(default_factory=list)
    floored: int = 0
    misplaced: int = 0
    whitened: list = field(default_factory=list)


class IrcFrameModel:
    """Feed the accepted input beats in order; read the expected outputs, store writes, clears and events."""

    def __init__(self):
        self.expected = Expected()
        self.reset()

    def reset(self):
        self.in_packet = False
        self.irc = False
        self.plain_beat = 0
        self.first_out = True
        self._new_prb()

    def _new_prb(self):
        self.cov = []
        self.tiles = []
        self.spoiled = False
        self.discard = False
        self.whitening = None

    @property
    def expected_tile(self):
        return self.first + TILES_PER_PRB * self.ordinal

    def beat(self, beat, load_shift, load_enable):
        fields = user_fields(beat.user)
        if fields["sop"]:
            # an open irc packet ends without tlast, its started prb leaves as dropped
            if self.in_packet and self.irc and (self.cov or self.tiles):
                self._emit(False)
            self.in_packet = True
            self.irc = bool(fields["cov"])
            self.packet_user = beat.user
            self.first = fields["tile"]
            self.alloc = fields["alloc"]
            self.nvar = fields["nvar"]
            self.ordinal = 0
            self.plain_beat = 0
            self.first_out = True
            self._new_prb()
        if not self.in_packet:
            self.expected.out.append(OutBeat(beat.data, beat.user, beat.last, True))
            return
        if not self.irc:
            self._plain(beat)
        elif fields["cov"]:
            self._covariance(beat, fields["tile"], (load_shift, load_enable))
        else:
            self._tile(beat, fields["tile"])
        if beat.last:
            self.in_packet = False

    def abandon(self):
        """A commit drops the PRB of which part is taken, whatever of it is taken afterwards."""
        if self.in_packet and self.irc and (self.cov or self.tiles):
            self.spoiled = True

    def _plain(self, beat):
        tile = self.first + self.plain_beat // ROWS
        if self.plain_beat % ROWS == 0 and (self.plain_beat == 0 or tile % TILES_PER_PRB == 0) and tile <= LAST_TILE:
            self.expected.clears.append(tile // TILES_PER_PRB)
            self.expected.clear_beats.append(len(self.expected.out))
        self.plain_beat += 1
        self.expected.out.append(OutBeat(beat.data, beat.user, beat.last, True))

    def _covariance(self, beat, tile, loading):
        if self.tiles:
            self._emit(False)
        self.discard = False
        if tile < self.expected_tile:
            self.discard = True
        else:
            while tile >= self.expected_tile + TILES_PER_PRB:
                self._emit(False)
            if tile != self.expected_tile or tile % TILES_PER_PRB:
                self.spoiled = True
            self.cov.append(beat)
            if len(self.cov) == 2:
                self.loading = loading
        if beat.last:
            self._emit(False, last=True)

    def _candidate(self):
        return len(self.cov) == 2 and not self.spoiled

    def _tile(self, beat, tile):
        if self.discard:
            if beat.last:
                self._emit(False, last=True)
            return
        # the factorization starts with the first tile beat, so its floored pivots count even if the prb drops later
        start = not self.tiles and self._candidate()
        if tile != self.expected_tile + len(self.tiles) // ROWS:
            self.spoiled = True
        self.tiles.append(beat)
        if start:
            cov = unpack_cov([b.data for b in self.cov])
            cexp = user_fields(self.cov[0].user)["cexp"]
            self.whitening = irc_model.prb_whitening(cov, cexp, self.nvar, *self.loading)
            self.expected.floored += self.whitening.floored
        if len(self.tiles) == PRB_BEATS:
            self._emit(self._candidate(), last=beat.last)
        elif beat.last:
            self._emit(False, last=True)

    def _emit(self, good, last=False):
        prb = self.expected_tile // TILES_PER_PRB
        if good:
            w = self.whitening
            out = []
            for tile in range(TILES_PER_PRB):
                rows = [unpack_row(b.data) for b in self.tiles[ROWS * tile:ROWS * tile + ROWS]]
                out += [pack_row(row) for row in irc_model.whiten_channel(w.wm, w.e, rows)]
            if prb < NUM_PRB:
                self.expected.writes.append((prb, pack_entry(w.wm, w.e, self.alloc)))
                self.expected.write_beats.append(len(self.expected.out) + PRB_BEATS - 1)
                self.expected.whitened.append((prb, self.cov[0].user, [b.data for b in self.cov], self.nvar, w))
        else:
            self.expected.misplaced += 1
            out = [b.data for b in self.tiles] + [0] * (PRB_BEATS - len(self.tiles))
        for index, data in enumerate(out):
            self.expected.out.append(OutBeat(data, output_user(self.packet_user, self.first_out),
                                             last and index == PRB_BEATS - 1, good))
            self.first_out = False
        self.ordinal += 1
        self._new_prb()
