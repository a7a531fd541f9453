from dataclasses import dataclass, field

from model import spec_constants as spec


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

    def valid_after(self, previous_end):
        """Validity at commit; previous_end is the end PRB of the entry before, or None."""
        if not 1 <= self.layers <= 4:
            return False
        if self.prb_count == 0 or self.start_prb + self.prb_count > spec.SLV_NUM_PRB:
            return False
        if self.sym_count == 0 or self.start_sym + self.sym_count > spec.SYMBOLS_PER_SLOT:
            return False
        return previous_end is None or self.start_prb >= previous_end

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
