from model import spec_constants as spec
from model.top_model import EVLOG_DATA, decode_record


class LastBeatHold:
    """LLR sink gate that places the handshakes of TLAST beats on chosen cycles.

    Every beat is left waiting on the port for a cycle and looked at before it
    is taken. A TLAST beat is then held until release() names the cycle of its
    handshake, or until the cycle given by hold_until() for its (rnti, symbol).
    With hold_all False, only the TLAST beats named by hold_until() are held.
    Beats without TLAST pass after their look. Set `passing` to let TLAST beats
    through as well.
    """

    def __init__(self, hold_all=True):
        self.until = {}
        self.release_cycle = None
        self.held = None
        self.passing = False
        self.hold_all = hold_all

    def hold_until(self, rnti, symbol, cycle):
        self.until[(rnti, symbol)] = cycle

    def release(self, cycle):
        """The TLAST beat now held is taken in `cycle`."""
        self.release_cycle = cycle

    def __call__(self, cycle, waiting):
        if waiting is None:
            return False
        _data, _keep, last, user = waiting
        if not last or self.passing:
            self.held = None
            return True
        key = ((user >> spec.SLV_LU_RNTI_LSB) & 0xFFFF, (user >> spec.SLV_LU_SYM_LSB) & 0xF)
        self.held = key
        if key in self.until:
            return cycle >= self.until[key]
        if not self.hold_all:
            self.held = None
            return True
        if self.release_cycle is not None and cycle >= self.release_cycle:
            self.release_cycle = None
            self.held = None
            return True
        return False


class EventLogReader:
    """Reads event records the way software does: word 0, and words 1 to 3 only when it shows a record."""

    def __init__(self, apb):
        self.apb = apb
        self.records = []

    async def status(self):
        word = (await self.apb.read(spec.SLV_REG_EVLOG_STATUS)).data
        level = (word >> spec.SLV_ELS_LEVEL_LSB) & ((1 << spec.SLV_ELS_LEVEL_W) - 1)
        return level, bool((word >> spec.SLV_ELS_LOST) & 1)

    async def read_record(self):
        first = await self.apb.read(EVLOG_DATA[0])
        record = decode_record([first.data, 0, 0, 0])
        if record is None:
            return None
        words = [first.data]
        for addr in EVLOG_DATA[1:]:
            words.append((await self.apb.read(addr)).data)
        record = decode_record(words)
        self.records.append(record)
        return record

    async def drain(self, limit=spec.SLV_LOG_DEPTH + 1):
        """Read records until word 0 shows an empty log; returns them oldest first."""
        records = []
        for _ in range(limit):
            record = await self.read_record()
            if record is None:
                return records
            records.append(record)
        raise AssertionError(f"the event log still shows a record after {limit} reads")

    async def clear_lost(self):
        return await self.apb.write(spec.SLV_REG_EVLOG_STATUS, 1 << spec.SLV_ELS_LOST)
