"""Cycle model of the host interface registers, written from the register map."""

import re
from pathlib import Path

INCLUDE_DIR = Path(__file__).resolve().parents[4] / "rtl" / "include"

_LOCALPARAM = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"\d+'([hdb])([0-9a-fA-F_]+)")


def _literal(match):
    base = {"h": 16, "d": 10, "b": 2}[match.group(1)]
    return str(int(match.group(2).replace("_", ""), base))


def read_include(*names):
    """Values of the localparams in the named include files, in order."""
    values = {}
    for name in names:
        for line in (INCLUDE_DIR / name).read_text().splitlines():
            match = _LOCALPARAM.search(line.split("//")[0])
            if not match:
                continue
            expr = _SIZED.sub(_literal, match.group(2))
            values[match.group(1)] = eval(expr, {"__builtins__": {}}, dict(values))
    return values


P = read_include("slv_params.vh", "slv_alloc.vh", "slv_events.vh", "slv_regs.vh")

MASK32 = (1 << 32) - 1
NUM_ALLOC = P["SLV_NUM_ALLOC"]
NUM_CNT = P["SLV_NUM_CNT"]
NUM_IRQ = P["SLV_NUM_IRQ"]
LOG_DEPTH = P["SLV_LOG_DEPTH"]
EVLOG_LAT = P["SLV_EVLOG_LAT"]
STATS_WORDS = NUM_ALLOC * P["SLV_ST_WORDS_PER_ALLOC"]

# descriptor fields: name, word, lsb in the word, width, lsb in a table entry
FIELDS = [
    ("rnti", 0, P["SLV_D0_RNTI_LSB"], 16, P["SLV_AE_RNTI_LSB"]),
    ("start_prb", 0, P["SLV_D0_START_PRB_LSB"], 9, P["SLV_AE_START_PRB_LSB"]),
    ("prb_count", 1, P["SLV_D1_PRB_COUNT_LSB"], 9, P["SLV_AE_PRB_COUNT_LSB"]),
    ("start_sym", 1, P["SLV_D1_START_SYM_LSB"], 4, P["SLV_AE_START_SYM_LSB"]),
    ("sym_count", 1, P["SLV_D1_SYM_COUNT_LSB"], 4, P["SLV_AE_SYM_COUNT_LSB"]),
    ("dmrs_mask", 2, P["SLV_D2_DMRS_MASK_LSB"], 14, P["SLV_AE_DMRS_MASK_LSB"]),
    ("dmrs_mode", 2, P["SLV_D2_DMRS_MODE_LSB"], 1, P["SLV_AE_DMRS_MODE_LSB"]),
    ("layers", 2, P["SLV_D2_LAYERS_LSB"], 3, P["SLV_AE_LAYERS_LSB"]),
    ("mod", 2, P["SLV_D2_MOD_LSB"], 2, P["SLV_AE_MOD_LSB"]),
    ("irc", 2, P["SLV_D2_IRC"], 1, P["SLV_AE_IRC_LSB"]),
    ("scale", 3, P["SLV_D3_SCALE_LSB"], 8, P["SLV_AE_SCALE_LSB"]),
    ("deadline", 3, P["SLV_D3_DEADLINE_LSB"], 16, P["SLV_AE_DEADLINE_LSB"]),
]
AE_W = P["SLV_AE_W"]

# counter index fed by each event pulse
EVENT_COUNTER = {
    P["SLV_EV_SLOT_SKIPPED"]: P["SLV_CNT_SLOT_SKIPPED"],
    P["SLV_EV_LATE_CHAN"]: P["SLV_CNT_LATE_CHAN"],
    P["SLV_EV_TLAST_MISSING"]: P["SLV_CNT_TLAST_MISSING"],
    P["SLV_EV_EARLY_END"]: P["SLV_CNT_EARLY_END"],
    P["SLV_EV_SYM_SEQ"]: P["SLV_CNT_SYM_SEQ"],
    P["SLV_EV_ERASED_TILE"]: P["SLV_CNT_ERASED_TILE"],
    P["SLV_EV_TILE_ISSUED"]: P["SLV_CNT_TILE_ISSUED"],
    P["SLV_EV_LATE_INPUT"]: P["SLV_CNT_LATE_INPUT"],
    P["SLV_EV_LATE_OUTPUT"]: P["SLV_CNT_LATE_OUTPUT"],
    P["SLV_EV_IRC_FLOOR"]: P["SLV_CNT_IRC_FLOOR"],
    P["SLV_EV_IRC_MISMATCH"]: P["SLV_CNT_IRC_MISMATCH"],
    P["SLV_EV_COV_MISPLACED"]: P["SLV_CNT_COV_MISPLACED"],
}
EVENT_IRQ = {
    P["SLV_EV_SLOT_SKIPPED"]: P["SLV_IRQ_SLOT_SKIPPED"],
    P["SLV_EV_LATE_CHAN"]: P["SLV_IRQ_LATE_CHAN"],
    P["SLV_EV_TLAST_MISSING"]: P["SLV_IRQ_FRAMING"],
    P["SLV_EV_EARLY_END"]: P["SLV_IRQ_FRAMING"],
    P["SLV_EV_SYM_SEQ"]: P["SLV_IRQ_FRAMING"],
    P["SLV_EV_ERASED_TILE"]: P["SLV_IRQ_ERASED_TILE"],
    P["SLV_EV_LATE_INPUT"]: P["SLV_IRQ_LATE_INPUT"],
    P["SLV_EV_LATE_OUTPUT"]: P["SLV_IRQ_LATE_OUTPUT"],
    P["SLV_EV_IRC_FLOOR"]: P["SLV_IRQ_IRC_FLOOR"],
    P["SLV_EV_IRC_MISMATCH"]: P["SLV_IRQ_IRC_MISMATCH"],
    P["SLV_EV_COV_MISPLACED"]: P["SLV_IRQ_COV_MISPLACED"],
}

# logged kinds: event pulse, kind, cycles from the condition to the pulse, fields taken from the inputs
LOGGED = [
    (P["SLV_EV_LATE_INPUT"], P["SLV_LOG_LATE_INPUT"], P["SLV_EV_LI_LAT"],
     dict(cause="ing_ev_li_cause", sym="ing_ev_li_sym", slot="ing_ev_li_slot")),
    (P["SLV_EV_LATE_OUTPUT"], P["SLV_LOG_LATE_OUTPUT"], P["SLV_EV_LAT"],
     dict(alloc="out_ev_alloc", rnti="out_ev_rnti", slot="out_ev_slot", sym="out_ev_sym")),
    (P["SLV_EV_SLOT_SKIPPED"], P["SLV_LOG_SLOT_SKIPPED"], P["SLV_EV_LAT"], dict(slot="tm_pend_slot")),
    (P["SLV_EV_LATE_CHAN"], P["SLV_LOG_LATE_CHAN"], P["SLV_EV_LAT"], dict(alloc="cs_ev_alloc", slot="cs_ev_slot")),
    (P["SLV_EV_TLAST_MISSING"], P["SLV_LOG_TLAST_MISSING"], P["SLV_EV_LAT"],
     dict(sym="ing_ev_sym", slot="ing_ev_slot")),
    (P["SLV_EV_EARLY_END"], P["SLV_LOG_EARLY_END"], P["SLV_EV_LAT"], dict(sym="ing_ev_sym", slot="ing_ev_slot")),
    (P["SLV_EV_SYM_SEQ"], P["SLV_LOG_SYM_SEQ"], P["SLV_EV_LAT"], dict(sym="ing_ev_sym", slot="ing_ev_slot")),
    (P["SLV_EV_IRC_MISMATCH"], P["SLV_LOG_IRC_MISMATCH"], P["SLV_EV_LAT"],
     dict(alloc="ing_ev_irc_alloc", rnti="ing_ev_irc_rnti", sym="ing_ev_sym", slot="ing_ev_slot")),
]

# the statistics unit's record comes on st_ev_drop_log rather than on an event pulse
DROP_LOGGED = (P["SLV_LOG_STATS_DROPPED"], P["SLV_EV_LAT"], dict(alloc="st_ev_drop_alloc", slot="st_ev_drop_slot"))

# record fields that the host takes from other units, with their widths
EVENT_FIELDS = dict(ing_ev_li_cause=1, ing_ev_li_sym=4, ing_ev_li_slot=8, out_ev_alloc=4, out_ev_rnti=16,
                    out_ev_slot=8, out_ev_sym=4, cs_ev_alloc=4, cs_ev_slot=8, ing_ev_sym=4, ing_ev_slot=8,
                    st_ev_drop_alloc=4, st_ev_drop_slot=8, ing_ev_irc_alloc=4, ing_ev_irc_rnti=16)
DROP_MAX = (1 << P["SLV_EV_DROP_W"]) - 1


def record_words(kind, time, cause=0, alloc=0, sym=0, slot=0, rnti=0):
    """The four words of an event record as software reads them."""
    word0 = (kind << P["SLV_EL0_KIND_LSB"] | cause << P["SLV_EL0_CAUSE"] | alloc << P["SLV_EL0_ALLOC_LSB"]
             | sym << P["SLV_EL0_SYM_LSB"] | slot << P["SLV_EL0_SLOT_LSB"] | 1 << P["SLV_EL0_VALID"])
    return (word0, rnti << P["SLV_EL1_RNTI_LSB"], time & MASK32, (time >> 32) & MASK32)


def byte_mask(strb):
    mask = 0
    for lane in range(4):
        if (strb >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def empty_entry():
    return {name: 0 for name, *_ in FIELDS}


def entry_word(entry, word):
    """Descriptor word `word` of an entry (a dict of fields, or None for an empty entry)."""
    value = 0
    if entry is None:
        return 0
    for name, field_word, lsb, width, _ in FIELDS:
        if field_word == word:
            value |= (entry[name] & ((1 << width) - 1)) << lsb
    return value


def entry_bits(entry):
    """A table entry as the host drives it on host_act_table."""
    if entry is None:
        return 0
    bits = 1 << P["SLV_AE_VALID_LSB"]
    for name, _, _, width, ae_lsb in FIELDS:
        bits |= (entry[name] & ((1 << width) - 1)) << ae_lsb
    return bits


def entry_ok(entry, earlier):
    """Validation of one listed entry against the entries listed before it, valid or not."""
    if not 1 <= entry["layers"] <= P["SLV_NUM_LAYER"]:
        return False
    if entry["prb_count"] == 0 or entry["start_prb"] + entry["prb_count"] > P["SLV_NUM_PRB"]:
        return False
    if entry["sym_count"] == 0 or entry["start_sym"] + entry["sym_count"] > P["SLV_NUM_SYM"]:
        return False
    if earlier and entry["start_prb"] < max(e["start_prb"] + e["prb_count"] for e in earlier):
        return False
    return True


class HostModel:
    def __init__(self):
        self.alloc_count = 0
        self.armed = 0
        self.irq_status = 0
        self.irq_mask = 0
        self.irq = 0
        self.counters = [0] * NUM_CNT
        self.shadow = [empty_entry() for _ in range(NUM_ALLOC)]
        self.pending = [None] * NUM_ALLOC
        self.pend_pass = [False] * NUM_ALLOC
        self.active = [None] * NUM_ALLOC
        self.slot_load = 0
        self.slot_value = 0
        self.in_deadline = P["SLV_IN_DEADLINE_RESET"]
        self.irc_ctrl = 0
        self.log = []
        self.log_lost = 0
        self.st_ack = 0
        self.cycle_count = 0
        self.times = {}
        self.arrivals = {}
        # inputs from the timing controller and the statistics unit, set by the testbench
        self.tm = dict(slot_next=0, pend_valid=0, act_valid=0, deferred=0, pend_slot=0, act_slot=0)
        self.st = dict(ready=0, waiting=0, front_slot=0, seq=0, page=[0] * STATS_WORDS)

    # address map
    def decode(self, addr):
        """(kind, index) of an address, or None when unmapped."""
        if addr & 3:
            return None
        singles = {
            P["SLV_REG_ID"]: "id",
            P["SLV_REG_SLOT_NEXT"]: "slot_next",
            P["SLV_REG_ALLOC_COUNT"]: "alloc_count",
            P["SLV_REG_ARM"]: "arm",
            P["SLV_REG_STATUS"]: "status",
            P["SLV_REG_IRQ_STATUS"]: "irq_status",
            P["SLV_REG_IRQ_MASK"]: "irq_mask",
            P["SLV_REG_CNT_CLEAR"]: "cnt_clear",
            P["SLV_REG_IN_DEADLINE"]: "in_deadline",
            P["SLV_REG_IRC_CTRL"]: "irc_ctrl",
            P["SLV_REG_EVLOG_STATUS"]: "evlog_status",
            P["SLV_REG_STATS_STATUS"]: "stats_status",
            P["SLV_REG_STATS_ACK"]: "stats_ack",
        }
        if addr in singles:
            return singles[addr], 0
        if P["SLV_REG_CNT_BASE"] <= addr < P["SLV_REG_CNT_BASE"] + 4 * NUM_CNT:
            return "counter", (addr - P["SLV_REG_CNT_BASE"]) // 4
        if P["SLV_REG_EVLOG_DATA0"] <= addr <= P["SLV_REG_EVLOG_DATA3"]:
            return "evlog_data", (addr - P["SLV_REG_EVLOG_DATA0"]) // 4
        if P["SLV_REG_STATS_BASE"] <= addr < P["SLV_REG_STATS_BASE"] + 4 * STATS_WORDS:
            return "stats", (addr - P["SLV_REG_STATS_BASE"]) // 4
        for kind, base in (("shadow", "SLV_REG_SHADOW_BASE"), ("active", "SLV_REG_ACTIVE_BASE"),
                           ("pending", "SLV_REG_PENDING_BASE")):
            offset = addr - P[base]
            if 0 <= offset < 16 * NUM_ALLOC:
                return kind, offset // 4
        return None

    READ_ONLY = ("id", "status", "counter", "active", "pending", "stats_status", "evlog_data", "stats")

    def pend_counts(self):
        listed = [e is not None for e in self.pending]
        good = sum(1 for e in range(NUM_ALLOC) if listed[e] and self.pend_pass[e])
        bad = sum(listed) - good
        return bad, good

    def status(self):
        act_count = sum(1 for e in self.active if e is not None)
        return (self.armed << P["SLV_ST_ARMED"] | self.tm["pend_valid"] << P["SLV_ST_PENDING"]
                | self.tm["act_valid"] << P["SLV_ST_ACTIVE"] | self.tm["deferred"] << P["SLV_ST_DEFERRED"]
                | self.tm["act_slot"] << P["SLV_ST_ACT_SLOT_LSB"]
                | self.tm["pend_slot"] << P["SLV_ST_PEND_SLOT_LSB"]
                | act_count << P["SLV_ST_ACT_COUNT_LSB"])

    def read_value(self, kind, index):
        if kind == "id":
            return P["SLV_ID_VALUE"]
        if kind == "slot_next":
            return self.tm["slot_next"]
        if kind == "alloc_count":
            return self.alloc_count
        if kind == "arm":
            return self.armed
        if kind == "status":
            return self.status()
        if kind == "irq_status":
            return self.irq_status
        if kind == "irq_mask":
            return self.irq_mask
        if kind in ("cnt_clear", "stats_ack"):
            return 0
        if kind == "in_deadline":
            return self.in_deadline
        if kind == "irc_ctrl":
            return self.irc_ctrl
        if kind == "evlog_status":
            return len(self.log) << P["SLV_ELS_LEVEL_LSB"] | self.log_lost << P["SLV_ELS_LOST"]
        if kind == "evlog_data":
            return self.log[0][index] if self.log else 0
        if kind == "stats_status":
            st = self.st
            return (st["ready"] << P["SLV_SS_READY"] | st["waiting"] << P["SLV_SS_WAITING"]
                    | st["front_slot"] << P["SLV_SS_SLOT_LSB"] | st["seq"] << P["SLV_SS_SEQ_LSB"])
        if kind == "stats":
            return self.st["page"][index]
        if kind == "counter":
            return self.counters[index]
        table = {"shadow": self.shadow, "active": self.active, "pending": self.pending}[kind]
        return entry_word(table[index // 4], index % 4)

    def response(self, write, addr, data, strb):
        """(error, read data) of an access completing now, before this cycle's updates."""
        where = self.decode(addr)
        if where is None:
            return True, 0
        kind, index = where
        if write:
            if kind in self.READ_ONLY:
                return True, 0
            if kind == "alloc_count" and self.merge(self.alloc_count, data, strb) > NUM_ALLOC:
                return True, 0
            return False, 0
        return False, self.read_value(kind, index)

    @staticmethod
    def merge(old, data, strb):
        """A word written with byte enables over its old value."""
        mask = byte_mask(strb)
        return (old & ~mask) | (data & mask)

    def log_events(self, events, fields, time_count, drop_log=0):
        """Queue the records of this cycle's event pulses for the cycle in which they enter the log."""
        now = self.cycle_count
        self.times[now] = time_count
        self.times.pop(now - 8, None)
        sources = [(kind, latency, taken) for event, kind, latency, taken in LOGGED if (events >> event) & 1]
        if drop_log:
            sources.append(DROP_LOGGED)
        for kind, latency, taken in sources:
            condition = now - latency
            values = {name: fields.get(port, 0) for name, port in taken.items()}
            words = record_words(kind, self.times.get(condition, 0), **values)
            self.arrivals.setdefault(condition + EVLOG_LAT, []).append((kind, words))

    def cycle(self, access=None, capture=0, commit=0, events=0, fields=None, time_count=0, publish=0,
              overrun=0, drop=0, drop_log=0):
        """Advance one clock edge. access is (write, addr, data, strb) for a completing access."""
        result = None
        write_ok = None
        popping = False
        if access is not None:
            write, addr, data, strb = access
            error, rdata = self.response(write, addr, data, strb)
            result = (error, rdata)
            if write and not error:
                write_ok = (self.decode(addr), data, strb)
            popping = not write and self.decode(addr) == ("evlog_data", 3) and bool(self.log)
        kind, index = write_ok[0] if write_ok else (None, 0)
        data, strb = (write_ok[1], write_ok[2]) if write_ok else (0, 0)
        byte0 = bool(strb & 1)
        written = data & byte_mask(strb)

        # event log: the read removes first, then this cycle's records enter in kind order
        self.log_events(events, fields or {}, time_count, drop_log)
        if popping:
            self.log.pop(0)
        entering = sorted(self.arrivals.pop(self.cycle_count, []), key=lambda item: item[0])
        room = LOG_DEPTH - len(self.log)
        self.log += [words for _, words in entering[:room]]
        lost = max(0, len(entering) - room)
        if kind == "evlog_status" and (written >> P["SLV_ELS_LOST"]) & 1:
            self.log_lost = 0
        if lost:
            self.log_lost = 1
        self.st_ack = int(kind == "stats_ack" and bool(written & 1))
        self.cycle_count += 1

        # counters: clear, then count
        bad, good = self.pend_counts()
        clear = written & ((1 << NUM_CNT) - 1) if kind == "cnt_clear" else 0
        increments = [0] * NUM_CNT
        if commit:
            increments[P["SLV_CNT_INVALID_DESC"]] = bad
        for event, counter in EVENT_COUNTER.items():
            increments[counter] += (events >> event) & 1
        increments[P["SLV_CNT_EVLOG_LOST"]] += lost
        increments[P["SLV_CNT_STATS_OVERRUN"]] += overrun
        increments[P["SLV_CNT_STATS_DROPPED"]] += drop
        for n in range(NUM_CNT):
            base = 0 if (clear >> n) & 1 else self.counters[n]
            if n == P["SLV_CNT_STATS_DROPPED"]:
                self.counters[n] = min(base + increments[n], MASK32)
            else:
                self.counters[n] = (base + increments[n]) & MASK32

        # interrupt status: clear, then set
        irq_set = 0
        for event, bit in EVENT_IRQ.items():
            if (events >> event) & 1:
                irq_set |= 1 << bit
        if commit:
            irq_set |= 1 << P["SLV_IRQ_COMMIT"]
            if bad:
                irq_set |= 1 << P["SLV_IRQ_INVALID_DESC"]
        if lost:
            irq_set |= 1 << P["SLV_IRQ_EVLOG_LOST"]
        if publish:
            irq_set |= 1 << P["SLV_IRQ_STATS_READY"]
        if drop:
            irq_set |= 1 << P["SLV_IRQ_STATS_DROPPED"]
        irq_clear = written & ((1 << NUM_IRQ) - 1) if kind == "irq_status" else 0
        self.irq_status = (self.irq_status & ~irq_clear) | irq_set
        if kind == "irq_mask":
            self.irq_mask = self.merge(self.irq_mask, data, strb) & ((1 << NUM_IRQ) - 1)
        self.irq = int(bool(self.irq_status & self.irq_mask))

        # tables, from the state before this cycle's writes
        if capture:
            new_pending = [None] * NUM_ALLOC
            new_pass = [False] * NUM_ALLOC
            if self.armed:
                for e in range(self.alloc_count):
                    new_pending[e] = dict(self.shadow[e])
                    new_pass[e] = entry_ok(self.shadow[e], self.shadow[:e])
            self.pending, self.pend_pass = new_pending, new_pass
        elif commit:
            self.active = [self.pending[e] if self.pend_pass[e] else None for e in range(NUM_ALLOC)]
            self.pending = [None] * NUM_ALLOC
            self.pend_pass = [False] * NUM_ALLOC

        # register writes
        if kind == "arm" and byte0:
            self.armed = data & 1
        elif capture:
            self.armed = 0
        if kind == "alloc_count":
            self.alloc_count = self.merge(self.alloc_count, data, strb)
        if kind == "in_deadline":
            self.in_deadline = self.merge(self.in_deadline, data, strb) & ((1 << P["SLV_IN_DEADLINE_W"]) - 1)
        if kind == "irc_ctrl":
            fields = ((1 << P["SLV_IRC_LOAD_SHIFT_W"]) - 1) << P["SLV_IC_LOAD_SHIFT_LSB"] | 1 << P["SLV_IC_LOAD_EN"]
            self.irc_ctrl = self.merge(self.irc_ctrl, data, strb) & fields
        self.slot_load = int(kind == "slot_next" and byte0)
        if self.slot_load:
            self.slot_value = data & 0xFF
        if kind == "shadow":
            entry, word = index // 4, index % 4
            mask = byte_mask(strb)
            merged = (entry_word(self.shadow[entry], word) & ~mask) | (data & mask)
            for name, field_word, lsb, width, _ in FIELDS:
                if field_word == word:
                    self.shadow[entry][name] = (merged >> lsb) & ((1 << width) - 1)
        return result

    def act_table(self):
        value = 0
        for e in range(NUM_ALLOC):
            value |= entry_bits(self.active[e]) << (e * AE_W)
        return value
