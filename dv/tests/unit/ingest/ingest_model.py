"""Transaction model of the RE ingest: the tiles it issues for a stream of RE beats."""

import re
from pathlib import Path

NUM_SC = 3276
NUM_SYM = 14
NUM_ALLOC = 16
VMASK_FULL = 0b1111
VMASK_ODD = 0b1010


def read_localparams(*names):
    """Evaluate the localparams of shared include files, in order."""
    include = Path(__file__).resolve().parents[4] / "rtl" / "include"
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for name in names:
        for line in (include / name).read_text().splitlines():
            match = pattern.match(line.split("//")[0])
            if not match:
                continue
            expr = match.group(2).replace("'d", "").replace("2'", "").strip()
            try:
                values[match.group(1)] = eval(expr, {}, dict(values))
            except (NameError, SyntaxError):
                pass
    return values


P = read_localparams("slv_params.vh", "slv_alloc.vh", "slv_tile_desc.vh")

ENTRY_FIELDS = {
    "valid": ("SLV_AE_VALID_LSB", 1),
    "rnti": ("SLV_AE_RNTI_LSB", P["SLV_RNTI_W"]),
    "start_prb": ("SLV_AE_START_PRB_LSB", P["SLV_PRB_W"]),
    "prb_count": ("SLV_AE_PRB_COUNT_LSB", P["SLV_PRB_W"]),
    "start_sym": ("SLV_AE_START_SYM_LSB", P["SLV_SYM_W"]),
    "sym_count": ("SLV_AE_SYM_COUNT_LSB", P["SLV_SYM_W"]),
    "dmrs_mask": ("SLV_AE_DMRS_MASK_LSB", P["SLV_NUM_SYM"]),
    "dmrs_mode": ("SLV_AE_DMRS_MODE_LSB", 1),
    "layers": ("SLV_AE_LAYERS_LSB", P["SLV_LAYERS_W"]),
    "mod": ("SLV_AE_MOD_LSB", P["SLV_MOD_W"]),
    "scale": ("SLV_AE_SCALE_LSB", P["SLV_SCALE_W"]),
    "deadline": ("SLV_AE_DEADLINE_LSB", P["SLV_DEADLINE_W"]),
    "irc": ("SLV_AE_IRC_LSB", 1),
}

DESC_FIELDS = {
    "alloc": ("SLV_TD_ALLOC_LSB", P["SLV_ALLOC_W"]),
    "rnti": ("SLV_TD_RNTI_LSB", P["SLV_RNTI_W"]),
    "layers": ("SLV_TD_LAYERS_LSB", P["SLV_LAYERS_W"]),
    "mod": ("SLV_TD_MOD_LSB", P["SLV_MOD_W"]),
    "scale": ("SLV_TD_SCALE_LSB", P["SLV_SCALE_W"]),
    "nrec": ("SLV_TD_NREC_LSB", P["SLV_NREC_W"]),
    "vmask": ("SLV_TD_VMASK_LSB", 4),
    "first": ("SLV_TD_FIRST_LSB", 1),
    "last": ("SLV_TD_LAST_LSB", 1),
    "slot": ("SLV_TD_SLOT_LSB", P["SLV_SLOT_W"]),
    "sym": ("SLV_TD_SYM_LSB", P["SLV_SYM_W"]),
    "time": ("SLV_TD_TIME_LSB", P["SLV_TIME_W"]),
    "erase": ("SLV_TD_ERASE_LSB", 1),
    "deadline": ("SLV_TD_DEADLINE_LSB", P["SLV_DEADLINE_W"]),
    "cycle": ("SLV_TD_CYCLE_LSB", P["SLV_TD_CYCLE_W"]),
    "tile": ("SLV_TD_TILE_LSB", P["SLV_TILE_W"]),
    "irc": ("SLV_TD_IRC_LSB", 1),
    "wexp": ("SLV_TD_WEXP_LSB", P["SLV_WEXP_W"]),
}


def pack_entry(entry):
    word = 0
    if entry is None:
        return 0
    for name, (lsb, width) in ENTRY_FIELDS.items():
        word |= (entry.get(name, 0) & ((1 << width) - 1)) << P[lsb]
    return word


def pack_table(entries):
    word = 0
    for index, entry in enumerate(entries):
        word |= pack_entry(entry) << (index * P["SLV_AE_W"])
    return word


def unpack_desc(word):
    return {name: (word >> P[lsb]) & ((1 << width) - 1) for name, (lsb, width) in DESC_FIELDS.items()}


def make_entry(rnti, start_prb, prb_count, start_sym=0, sym_count=14, dmrs_mask=0, dmrs_mode=0, layers=4, mod=0,
               scale=16, deadline=5000, valid=1, irc=0):
    return dict(valid=valid, rnti=rnti, start_prb=start_prb, prb_count=prb_count, start_sym=start_sym,
                sym_count=sym_count, dmrs_mask=dmrs_mask, dmrs_mode=dmrs_mode, layers=layers, mod=mod, scale=scale,
                deadline=deadline, irc=irc)


class SlotContext:
    """Table and channel state of one slot, as the testbench set them up."""

    def __init__(self, entries, invalid_tiles=(), store=None):
        self.entries = list(entries) + [None] * (NUM_ALLOC - len(entries))
        self.invalid_tiles = set(invalid_tiles)
        # whitening store entries of the slot's bank, prb -> (alloc, e, wm) for the valid ones
        self.store = dict(store or {})
        self.slot = None
        self.times = {}
        self.cycles = {}

    def tiles(self, sym):
        """Tile index -> (allocation, first, last, vmask) of the data tiles of a symbol."""
        result = {}
        for index, entry in enumerate(self.entries):
            if not entry or not entry["valid"]:
                continue
            if not entry["start_sym"] <= sym < entry["start_sym"] + entry["sym_count"]:
                continue
            dmrs = (entry["dmrs_mask"] >> sym) & 1
            if dmrs and not entry["dmrs_mode"]:
                continue
            first = 3 * entry["start_prb"]
            last = 3 * (entry["start_prb"] + entry["prb_count"]) - 1
            for tile in range(first, last + 1):
                result[tile] = (index, tile == first, tile == last, VMASK_ODD if dmrs else VMASK_FULL)
        return result


class Beat:
    def __init__(self, data, sym, tlast, ctx):
        self.data = data
        self.sym = sym
        self.tlast = tlast
        self.ctx = ctx


class IngestModel:
    """Feeds on the beat stream in order. Kinds say where TREADY may be low."""

    def __init__(self, nrec_for):
        self.nrec_for = nrec_for
        self.issues = []
        self.kinds = []
        self.events = dict(tlast_missing=0, early_end=0, sym_seq=0, erased=0)
        self.reset()

    def reset(self):
        self.mode = "resync"
        self.flush = None
        self.ctx = None
        self.last_started = None

    def strobe(self):
        if self.mode == "resync":
            self.mode = "idle"

    def run(self, items):
        for item in items:
            if item == "reset":
                self.reset()
            elif item == "strobe":
                self.strobe()
            else:
                self.beat(item)
        return self

    def beat(self, beat):
        if self.mode == "resync":
            self.kinds.append("other")
            if beat.tlast:
                self.mode = "idle"
            return
        if self.mode == "sym" and beat.sym != self.sym:
            self.early_end()
        if self.mode == "idle":
            if self.flush is not None and beat.sym == self.flush:
                self.kinds.append("other")
                if beat.tlast:
                    self.flush = None
                return
            self.start(beat)
        self.consume(beat)

    def start(self, beat):
        if beat.ctx is not self.ctx:
            self.ctx = beat.ctx
            self.last_started = None
        expected = 0 if self.last_started is None else self.last_started + 1
        if beat.sym != expected:
            self.events["sym_seq"] += 1
        self.last_started = beat.sym
        self.flush = None
        self.mode = "sym"
        self.sym = beat.sym
        self.sc = 0
        self.vectors = []
        self.tile_map = self.ctx.tiles(beat.sym)

    def consume(self, beat):
        tile = self.sc // 4
        if self.sc == 0:
            self.kinds.append("first")
        elif self.sc % 4 == 3 and tile in self.tile_map:
            self.kinds.append("complete")
        else:
            self.kinds.append("other")
        self.vectors.append(beat.data)
        if self.sc % 4 == 3:
            if tile in self.tile_map:
                self.issue(tile, erased=False)
            self.vectors = []
        self.sc += 1
        if self.sc == NUM_SC:
            self.mode = "idle"
            if not beat.tlast:
                self.events["tlast_missing"] += 1
                self.flush = self.sym
        elif beat.tlast:
            self.early_end()

    def early_end(self):
        self.events["early_end"] += 1
        for tile in sorted(self.tile_map):
            if tile >= self.sc // 4:
                self.issue(tile, erased=True)
        self.mode = "idle"

    def issue(self, tile, erased):
        alloc, first, last, vmask = self.tile_map[tile]
        entry = self.ctx.entries[alloc]
        erase = erased or tile in self.ctx.invalid_tiles
        y = 0
        if not erased:
            for index, vector in enumerate(self.vectors):
                if (vmask >> index) & 1:
                    y |= vector << (128 * index)
        self.issues.append(dict(
            desc=dict(alloc=alloc, rnti=entry["rnti"], layers=entry["layers"], mod=entry["mod"],
                      scale=entry["scale"], nrec=self.nrec_for(alloc), vmask=vmask, first=int(first),
                      last=int(last), slot=self.ctx.slot, sym=self.sym, time=self.ctx.times.get(self.sym),
                      erase=int(erase), deadline=entry["deadline"], cycle=self.ctx.cycles.get(self.sym),
                      tile=tile),
            y=y, early=erased))
        if erase:
            self.events["erased"] += 1
