import numpy as np

from model import irc_float_ref
from model import spec_constants as spec
from tb.re_source import pack_re_beat

SAMPLE_SCALE = 1 << spec.SLV_SAMPLE_FRAC
NVAR_SCALE = 1 << spec.SLV_NVAR_FRAC
NORMALIZATION = {spec.SLV_MOD_QPSK: 2, spec.SLV_MOD_QAM16: 10, spec.SLV_MOD_QAM64: 42, spec.SLV_MOD_QAM256: 170}


def _codes(values):
    return np.clip(np.round(np.asarray(values) * SAMPLE_SCALE), -32768, 32767).astype(int)


def _pairs(vector):
    real, imag = _codes(vector.real), _codes(vector.imag)
    return [(int(i), int(q)) for i, q in zip(real, imag)]


class Scenario:
    """Random channels and received symbols for a set of allocations.

    Channels are drawn once per (slot, tile) from CN(0, gain^2), so a test can
    give two slots different channels. Data REs carry Gray-mapped NR
    constellation points of random bits plus noise of the slot's variance.
    Subcarriers outside the allocations carry noise only.
    """

    def __init__(self, seed, gain=0.5, nvar=0.01):
        self.rng = np.random.default_rng(seed)
        self.gain = gain
        self.nvar = {}
        self.default_nvar = nvar
        self._channels = {}
        self._covariance_rng = np.random.default_rng([seed, 1])
        self._covariances = {}

    def noise_variance(self, slot):
        return self.nvar.get(slot & 0xFF, self.default_nvar)

    def nvar_code(self, slot):
        return min(0xFFFF, max(1, int(round(self.noise_variance(slot) * NVAR_SCALE))))

    def channel_matrix(self, slot, tile):
        key = (slot & 0xFF, tile)
        if key not in self._channels:
            shape = (spec.SLV_NUM_ANT, spec.SLV_NUM_LAYER)
            draw = (self.rng.standard_normal(shape) + 1j * self.rng.standard_normal(shape)) * self.gain / np.sqrt(2)
            self._channels[key] = draw
        return self._channels[key]

    def channel_codes(self, slot, tile, layers=spec.SLV_NUM_LAYER):
        """4x4 (I, Q) codes [rx][layer]; unused layer columns are zero."""
        h = self.channel_matrix(slot, tile).copy()
        h[:, layers:] = 0
        return [_pairs(row) for row in h]

    def packet(self, alloc_index, alloc, slot):
        """Arguments of ChannelSource.send_packet for one allocation."""
        tiles = list(alloc.tiles())
        return dict(alloc=alloc_index, first_tile=tiles[0],
                    h_tiles=[self.channel_codes(slot, t, alloc.layers) for t in tiles],
                    nvar=self.nvar_code(slot), slot=slot)

    def covariance(self, slot, prb, inr_db=20.0):
        """Covariance of two interfering streams inr_db above the slot's noise plus that noise, per (slot, PRB)."""
        key = (slot & 0xFF, prb)
        if key not in self._covariances:
            nvar = self.noise_variance(slot)
            g = irc_float_ref.interference_channels(self._covariance_rng, 1, inr_db, nvar)
            self._covariances[key] = irc_float_ref.covariance(g, np.full(1, nvar))[0]
        return self._covariances[key]

    def irc_packet(self, alloc_index, alloc, slot, covariance=None):
        """Arguments of ChannelSource.send_irc_packet; covariance(prb) overrides the scenario's matrices."""
        fields = self.packet(alloc_index, alloc, slot)
        prbs = range(alloc.start_prb, alloc.start_prb + alloc.prb_count)
        matrices = [self.covariance(slot, prb) if covariance is None else covariance(prb) for prb in prbs]
        fields["covariances"] = [irc_float_ref.covariance_codes(r) for r in matrices]
        return fields

    def _points(self, mod, count):
        bits = spec.BITS_PER_SYMBOL[mod] // 2
        levels = np.arange(-(2 ** bits) + 1, 2 ** bits, 2)
        real = self.rng.choice(levels, count)
        imag = self.rng.choice(levels, count)
        return (real + 1j * imag) / np.sqrt(NORMALIZATION[mod])

    def symbol_words(self, allocs, slot, symbol):
        """The 3,276 RE words of one symbol as seen by the receiver."""
        sigma = np.sqrt(self.noise_variance(slot) / 2)
        noise = (self.rng.standard_normal((spec.SLV_NUM_SC, spec.SLV_NUM_ANT))
                 + 1j * self.rng.standard_normal((spec.SLV_NUM_SC, spec.SLV_NUM_ANT))) * sigma
        received = noise
        for alloc in allocs:
            if alloc is None or not alloc.vmask(symbol):
                continue
            for tile in alloc.tiles():
                h = self.channel_matrix(slot, tile)[:, :alloc.layers]
                for vector in range(spec.SLV_TILE_VEC):
                    if (alloc.vmask(symbol) >> vector) & 1:
                        x = self._points(alloc.mod, alloc.layers)
                        received[4 * tile + vector] = received[4 * tile + vector] + h @ x
        real, imag = _codes(received.real), _codes(received.imag)
        return [pack_re_beat(list(zip(real[s].tolist(), imag[s].tolist()))) for s in range(spec.SLV_NUM_SC)]
