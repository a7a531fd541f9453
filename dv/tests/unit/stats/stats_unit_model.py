"""Cycle model of the quality statistics unit, written from its chapter in the unit documents."""

from model import spec_constants as spec

STATS = spec.read_includes(("slv_params.vh", "slv_alloc.vh", "slv_regs.vh", "slv_stats.vh"))

SETS = 2
ALLOCS = 16
LAYERS = 4
DRAIN = 256
FORM_WAIT = 288
FORM_CYCLES = 2048
VAL_SAT = (31 << 16) | 0xFFFF
WORDS = 16
LEVELS = 8
COLUMN_W = 3
WEXP_W = STATS["SLV_WEXP_W"]
IRC_NREC = (STATS["SLV_ST_IRC_BIAS"] << 16) | (1 << 15)


def q_norm(n, d):
    """Normalized quotient (m, x): x = floor(log2(n/d)), m = floor(n * 2^(15-x) / d)."""
    x = n.bit_length() - d.bit_length()
    if x >= 0:
        if n < (d << x):
            x -= 1
    elif (n << -x) < d:
        x -= 1
    if x <= 15:
        m = (n << (15 - x)) // d
    else:
        m = n // (d << (x - 15))
    assert 1 << 15 <= m < 1 << 16
    return m, x


def pack_value(m, x):
    if x > 31:
        return VAL_SAT
    if x < -32:
        return 0
    return ((x & 0x3F) << 16) | m


def sinr_value(r2, tiles, nrec):
    if r2 == 0:
        return 0
    mq, xq = q_norm(r2, tiles)
    mant = nrec & 0xFFFF
    exp = (nrec >> 16) & 0x3F
    exp = exp - 64 if exp >= 32 else exp
    prod = mq * mant
    if prod == 0:
        return 0
    n = prod.bit_length() - 1
    m = (prod << 15) >> n
    return pack_value(m, xq + exp + n - 45)


def evm_value(res, sig):
    if res == 0:
        return 0
    if sig == 0:
        return VAL_SAT
    m, x = q_norm(res, sig)
    return pack_value(m, x)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def signed_field(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def irc_weight(square, wexp):
    """An IRC tile's square times 2^(-2e - 12), rounded half up; the shift is held to [0, 15]."""
    shift = min(max(2 * wexp + STATS["SLV_ST_IRC_BIAS"], 0), (1 << STATS["SLV_ST_SHIFT_W"]) - 1)
    if shift == 0:
        return square
    return (square + (1 << (shift - 1))) >> shift


def pack_record(alloc, slot, perm, vmask, erase, nrec, rdiag, res, sig, irc=0, wexp=0):
    """Record word from its fields; perm lists the original real column of sorted real positions 0 to 7."""
    word = alloc << STATS["SLV_ST_ALLOC_LSB"]
    word |= irc << STATS["SLV_ST_IRC_LSB"]
    word |= (wexp & ((1 << WEXP_W) - 1)) << STATS["SLV_ST_WEXP_LSB"]
    word |= slot << STATS["SLV_ST_SLOT_LSB"]
    word |= sum(column << (COLUMN_W * j) for j, column in enumerate(perm)) << STATS["SLV_ST_PERM_LSB"]
    word |= vmask << STATS["SLV_ST_VMASK_LSB"]
    word |= erase << STATS["SLV_ST_ERASE_LSB"]
    word |= nrec << STATS["SLV_ST_NREC_LSB"]
    for i in range(8):
        word |= (rdiag[i] & 0xFFFF) << (STATS["SLV_ST_RDIAG_LSB"] + 16 * i)
        word |= res[i] << (STATS["SLV_ST_RES_LSB"] + STATS["SLV_ST_RES_W"] * i)
        word |= sig[i] << (STATS["SLV_ST_SIG_LSB"] + STATS["SLV_ST_SIG_W"] * i)
    return word


def unpack_record(word):
    def signed16(v):
        return v - (1 << 16) if v >> 15 else v

    perm_bits = field(word, STATS["SLV_ST_PERM_LSB"], STATS["SLV_PERM_W"])
    return {
        "alloc": field(word, STATS["SLV_ST_ALLOC_LSB"], 4),
        "slot": field(word, STATS["SLV_ST_SLOT_LSB"], 8),
        "perm": [(perm_bits >> (COLUMN_W * j)) & ((1 << COLUMN_W) - 1) for j in range(LEVELS)],
        "vmask": field(word, STATS["SLV_ST_VMASK_LSB"], 4),
        "erase": field(word, STATS["SLV_ST_ERASE_LSB"], 1),
        "nrec": field(word, STATS["SLV_ST_NREC_LSB"], 22),
        "irc": field(word, STATS["SLV_ST_IRC_LSB"], 1),
        "wexp": signed_field(field(word, STATS["SLV_ST_WEXP_LSB"], WEXP_W), WEXP_W),
        "rdiag": [signed16(field(word, STATS["SLV_ST_RDIAG_LSB"] + 16 * i, 16)) for i in range(8)],
        "res": [field(word, STATS["SLV_ST_RES_LSB"] + STATS["SLV_ST_RES_W"] * i, STATS["SLV_ST_RES_W"])
                for i in range(8)],
        "sig": [field(word, STATS["SLV_ST_SIG_LSB"] + STATS["SLV_ST_SIG_W"] * i, STATS["SLV_ST_SIG_W"])
                for i in range(8)],
    }


class SetState:
    def __init__(self):
        self.busy = False
        self.timer = 0
        self.end_slot = 0
        self.stale = False
        self.stale_slot = 0
        self.info = None
        self.clear()

    def clear(self):
        self.tiles = [0] * ALLOCS
        self.erased = [0] * ALLOCS
        self.nrec = [0] * ALLOCS
        self.acc = [[[0, 0, 0] for _ in range(LAYERS)] for _ in range(ALLOCS)]


class StatsModel:
    """State during a cycle; step() takes that cycle's inputs and returns its outputs."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.sets = [SetState(), SetState()]
        self.older = 0
        self.form_busy = False
        self.form_set = 0
        self.form_cnt = 0
        self.ready = False
        self.waiting = False
        self.loaded = False
        self.seq_count = 0
        self.front = {"words": [0] * (ALLOCS * WORDS), "seq": 0, "slot": 0}
        self.wait_page = None
        self.pages = []
        self.drop = {"drop": 0, "drop_log": False, "drop_alloc": 0, "drop_slot": 0}
        self.last_drop_slot = None

    def takes(self, rec):
        st = self.sets[rec["slot"] & 1]
        if not st.busy:
            return not (st.stale and rec["slot"] == st.stale_slot)
        return st.timer <= DRAIN and rec["slot"] == st.end_slot

    def page_words(self, s):
        st = self.sets[s]
        words = [0] * (ALLOCS * WORDS)
        for a in range(ALLOCS):
            valid, rnti, layers = st.info[a]
            if not valid:
                continue
            base = a * WORDS
            words[base] = rnti | (layers << 16) | (1 << 24)
            words[base + 1] = st.tiles[a] | (st.erased[a] << 16)
            for layer in range(LAYERS):
                if layer < layers and st.tiles[a]:
                    r2, res, sig = st.acc[a][layer]
                    words[base + 2 + layer] = sinr_value(r2, st.tiles[a], st.nrec[a])
                    words[base + 6 + layer] = evm_value(res, sig)
        return words

    def read(self, word_index):
        return self.front["words"][word_index] if self.loaded else 0

    def step(self, records, commit, ack):
        """records: list of (lane, record dict); commit: None or (slot, table); ack: bool."""
        out = {"ready": self.ready, "waiting": self.waiting, "seq": self.front["seq"], "slot": self.front["slot"]}
        out.update(self.drop)

        by_lane = sorted(records, key=lambda item: item[0])
        taken = [(lane, rec) for lane, rec in by_lane if self.takes(rec)]
        dropped = [rec for lane, rec in by_lane if not self.takes(rec)]

        # drops are reported in the next cycle, the lowest lane's slot logged when it is new
        self.drop = {"drop": len(dropped), "drop_log": False, "drop_alloc": 0, "drop_slot": 0}
        if dropped and dropped[0]["slot"] != self.last_drop_slot:
            self.last_drop_slot = dropped[0]["slot"]
            self.drop.update(drop_log=True, drop_alloc=dropped[0]["alloc"], drop_slot=dropped[0]["slot"])
        form_done = self.form_busy and self.form_cnt == FORM_CYCLES - 1

        # release first, then the new page
        release = ack and self.ready
        promote = release and self.waiting
        ready_rel = self.ready and not (release and not self.waiting)
        waiting_rel = self.waiting and not release
        publish = promote
        overrun = False
        if promote:
            self.front = self.wait_page
            self.wait_page = None
        self.ready, self.waiting = ready_rel, waiting_rel
        if form_done:
            self.seq_count = (self.seq_count + 1) & 0xFFFF
            page = {"words": self.page_words(self.form_set), "seq": self.seq_count,
                    "slot": self.sets[self.form_set].end_slot}
            self.pages.append(page)
            if not ready_rel:
                self.front = page
                self.ready = True
                self.waiting = False
                self.loaded = True
                publish = True
            else:
                overrun = waiting_rel
                self.wait_page = page
                self.waiting = True
        out["publish"] = publish
        out["overrun"] = overrun

        # formation start, decided on the state of this cycle
        ready_sets = [st.busy and st.timer == FORM_WAIT and not (self.form_busy and self.form_set == s)
                      for s, st in enumerate(self.sets)]
        go = not self.form_busy and any(ready_sets)
        go_set = self.older if all(ready_sets) else int(ready_sets[1])

        # accumulation of the records taken
        for _, rec in taken:
            st = self.sets[rec["slot"] & 1]
            a = rec["alloc"]
            if rec["erase"]:
                st.erased[a] += 1
                continue
            st.tiles[a] += 1
            st.nrec[a] = IRC_NREC if rec["irc"] else rec["nrec"]
            # a layer's two real columns may sit at any two levels
            for j in range(LEVELS):
                entry = st.acc[a][rec["perm"][j] // 2]
                square = rec["rdiag"][j] ** 2
                entry[0] += irc_weight(square, rec["wexp"]) if rec["irc"] else square
                entry[1] += rec["res"][j]
                entry[2] += rec["sig"][j]

        # commit
        cm_form = cm_skip = False
        if commit is not None:
            slot, table = commit
            if any(valid for valid, _, _ in table):
                s = slot & 1
                if self.sets[s].busy:
                    cm_skip = True
                else:
                    cm_form = True
        if cm_form:
            self.older = (1 - s) if self.sets[1 - s].busy else s

        for index, st in enumerate(self.sets):
            if cm_form and s == index:
                st.busy = True
                st.timer = 1
                st.end_slot = slot
                st.stale = False
                st.info = [tuple(entry) for entry in table]
            elif form_done and self.form_set == index:
                st.busy = False
                st.clear()
            elif st.busy and st.timer != FORM_WAIT:
                st.timer += 1
            if cm_skip and s == index:
                st.stale = True
                st.stale_slot = slot

        if self.form_busy:
            self.form_cnt += 1
            if self.form_cnt == FORM_CYCLES:
                self.form_busy = False
        elif go:
            self.form_busy = True
            self.form_set = go_set
            self.form_cnt = 0
        return out
