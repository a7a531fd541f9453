"""Cycle model of the whitening store, written from the whitening store and retag sections of its chapter."""

from dataclasses import dataclass


@dataclass
class StoreCycle:
    """Inputs of one clock cycle. write is a (prb, entry) pair, clear and read are PRBs, None for none."""
    act_bank: int
    wr_bank: int
    swap: bool = False
    retag: bool = False
    write: tuple = None
    clear: int = None
    read: int = None


class IrcStoreModel:
    def __init__(self, num_prb, num_bank):
        self.num_prb = num_prb
        self.num_bank = num_bank
        # the macros keep their contents through a reset, only the valid bits are cleared
        self.entries = [{} for _ in range(num_bank)]
        self.reset()

    def reset(self):
        self.valid = [set() for _ in range(self.num_bank)]

    def read_bank(self, step):
        """The read in a swap cycle already sees the write bank, which becomes active."""
        return step.wr_bank if step.swap else step.act_bank

    def clock(self, step):
        """Apply one cycle. Returns (valid, entry) of its read, seen one cycle later, or None without a read."""
        result = None
        if step.read is not None:
            bank = self.read_bank(step)
            if step.read < self.num_prb and step.read in self.valid[bank]:
                result = (True, self.entries[bank][step.read])
            else:
                result = (False, None)

        cleared = set()
        if step.swap:
            cleared.add(step.act_bank)
        if step.retag:
            cleared.add(step.wr_bank)
        for bank in cleared:
            self.valid[bank].clear()

        if step.write is not None:
            prb, entry = step.write
            self.entries[step.wr_bank][prb] = entry
        if step.wr_bank not in cleared:
            if step.clear is not None:
                self.valid[step.wr_bank].discard(step.clear)
            # a write wins over a clear of the same prb
            if step.write is not None:
                self.valid[step.wr_bank].add(step.write[0])
        return result

    def valid_count(self, bank):
        return len(self.valid[bank])
