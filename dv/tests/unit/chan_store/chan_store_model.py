"""Transaction model of the channel store, fed with the beats the port accepted."""

from model import nrec_model

NUM_TILE = 819
ALLOC_LSB, ALLOC_W = 0, 4
TILE_LSB, TILE_W = 4, 10
NVAR_LSB, NVAR_W = 14, 16
SLOT_LSB, SLOT_W = 30, 8
SOP_LSB = 38
LATE_LIMIT = 128


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def make_user(alloc, tile, nvar, slot, sop):
    return (alloc << ALLOC_LSB) | (tile << TILE_LSB) | (nvar << NVAR_LSB) | ((slot & 0xFF) << SLOT_LSB) | (
        int(sop) << SOP_LSB)


def slot_diff(tag, wr_slot):
    return (tag - wr_slot) % 256


class ChanStoreModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.act = 0
        self.valid = [set(), set()]
        self.data = [{}, {}]
        self.nrec = [{}, {}]
        self.late_events = 0
        self.late_records = []
        self.retag_rows = []
        self.in_packet = False
        self.row = 0
        self.tile = 0
        self.over = False
        self.late_seen = False
        self.tile_ok = False
        self.rows = [0, 0, 0, 0]

    @property
    def wr(self):
        return 1 - self.act

    def commit(self):
        self.valid[self.act].clear()
        self.act = 1 - self.act
        self.tile_ok = False

    def retag(self):
        self.valid[self.wr].clear()
        self.tile_ok = False
        self.retag_rows.append(self.row if self.in_packet else 0)

    def beat(self, tdata, tlast, tuser, wr_slot):
        sop = field(tuser, SOP_LSB, 1)
        if not (sop or self.in_packet):
            return
        diff = slot_diff(field(tuser, SLOT_LSB, SLOT_W), wr_slot)
        assert diff == 0 or diff >= LATE_LIMIT, f"beat accepted while it should wait (diff {diff})"
        late = diff >= LATE_LIMIT
        if sop:
            self.row = 0
            self.tile = field(tuser, TILE_LSB, TILE_W)
            self.over = self.tile >= NUM_TILE
            self.late_seen = False
        eligible = not late and not self.over
        if late and not self.late_seen:
            self.late_events += 1
            self.late_records.append((field(tuser, ALLOC_LSB, ALLOC_W), field(tuser, SLOT_LSB, SLOT_W)))
            self.late_seen = True
        if sop and eligible:
            self.nrec[self.wr][field(tuser, ALLOC_LSB, ALLOC_W)] = nrec_model.nrec_word(field(tuser, NVAR_LSB, NVAR_W))
        self.tile_ok = eligible if self.row == 0 else (self.tile_ok and eligible)
        self.rows[self.row] = tdata
        if self.row == 1 and self.tile_ok:
            self.valid[self.wr].discard(self.tile)
        if self.row == 3 and self.tile_ok:
            self.valid[self.wr].add(self.tile)
            self.data[self.wr][self.tile] = list(self.rows)
        self.row += 1
        if self.row == 4:
            self.row = 0
            self.tile += 1
            if self.tile >= NUM_TILE:
                self.over = True
        self.in_packet = not tlast

    def expected_h(self, tile):
        rows = self.data[self.act][tile]
        return sum(row << (128 * index) for index, row in enumerate(rows))
