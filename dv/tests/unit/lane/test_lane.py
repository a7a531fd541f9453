from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from common import slv_runner
from lane_bench import start_lane
from model import spec_constants as spec

SEED_LANE_UNIT = 5200
SEED_LANE_RANDOM = 5201
SEED_LANE_CORNER = 5202
SEED_LANE_B6_ALTERNATIVE = 5203
SEED_LANE_COLUMN1 = {0: 5204, 1: 5205, 2: 5206, 3: 5207}
SEED_LANE_COLUMN1_IDLE = 5208
SEED_LANE_THIRD_LANE = {0: 5209, 1: 5210, 2: 5211, 3: 5212}
SEED_LANE_THIRD_LANE_IDLE = 5213
B6_TILES = 12
B6_TRIES = 200
B6_BIT = 3
COLUMN1_TILES = 4
COLUMN1_TRIES = 300
# QPSK keeps both column-1 values among the survivors unless the noise is high
COLUMN1_SNR_DB = {0: (0.0, 8.0), 1: (10.0, 22.0), 2: (16.0, 28.0), 3: (22.0, 34.0)}
THIRD_LANE_TILES = 3
THIRD_LANE_TRIES = 100
# lane 2 holds paths only with three or four layers, and with QPSK only with four, at a low SNR
THIRD_LANE_SNR_DB = {0: (0.0, 8.0), 1: (8.0, 20.0), 2: (14.0, 26.0), 3: (20.0, 32.0)}

RTL_DIR = slv_runner.RTL
LANE_SOURCES_NEEDED = ("slv_qr.v", "slv_kbest.v", "slv_ped_sort.v", "slv_soft.v", "slv_lane_ctx.v", "slv_lane.v")
LANE_CHECKERS = ("slv_qr_chk.sv", "slv_qr_cols_chk.sv", "slv_qr_front_chk.sv", "slv_kbest_chk.sv", "slv_ped_sort_chk.sv",
                 "slv_soft_chk.sv", "slv_lane_chk.sv")
MOD_ORDER = (4, 16, 64, 256)
SAMPLE_SCALE = 1 << spec.SLV_SAMPLE_FRAC
LLR_W = spec.SLV_LLR_INT_W
LLR_MAX = (1 << (LLR_W - 1)) - 1


def to_code(x):
    return int(np.clip(np.round(x * SAMPLE_SCALE), -(1 << 15), (1 << 15) - 1))


def random_tile(rng, layers, mod, snr_db, channel=None):
    """Complex integer codes of H (antenna x layer) and of four received vectors (vector x antenna)."""
    h = channel if channel is not None else (rng.normal(size=(4, 4)) + 1j * rng.normal(size=(4, 4))) * 0.5
    h[:, layers:] = 0
    side = int(np.sqrt(MOD_ORDER[mod]))
    norm = np.sqrt(2 * (MOD_ORDER[mod] - 1) / 3)
    a = (2 * rng.integers(0, side, size=(4, 4)) - side + 1) + 1j * (2 * rng.integers(0, side, size=(4, 4)) - side + 1)
    x = a / norm
    x[:, layers:] = 0
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    y = x @ h.T + sigma * (rng.normal(size=(4, 4)) + 1j * rng.normal(size=(4, 4)))
    h_codes = np.vectorize(lambda c: complex(to_code(c.real), to_code(c.imag)))(h)
    y_codes = np.vectorize(lambda c: complex(to_code(c.real), to_code(c.imag)))(y)
    return h_codes, y_codes


def pack_complex(values):
    word = 0
    for k, c in enumerate(values):
        word |= ((int(c.real) & 0xFFFF) | ((int(c.imag) & 0xFFFF) << 16)) << (32 * k)
    return word


def pack_desc(rng, layers, mod, scale, nrec, erase):
    desc = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | (int(rng.integers(0, 1 << 40)) << 124)
    desc &= (1 << spec.SLV_TD_W) - 1
    for lsb, width, value in ((spec.SLV_TD_LAYERS_LSB, spec.SLV_LAYERS_W, layers),
                              (spec.SLV_TD_MOD_LSB, spec.SLV_MOD_W, mod),
                              (spec.SLV_TD_SCALE_LSB, spec.SLV_SCALE_W, scale),
                              (spec.SLV_TD_NREC_LSB, spec.SLV_NREC_W, nrec),
                              (spec.SLV_TD_ERASE_LSB, 1, erase)):
        desc &= ~(((1 << width) - 1) << lsb)
        desc |= value << lsb
    return desc


def unpack_llr(word):
    out = []
    for i in range(32):
        x = (word >> (i * LLR_W)) & ((1 << LLR_W) - 1)
        out.append(x - (1 << LLR_W) if x >> (LLR_W - 1) else x)
    return out


def nrec_for(rng, snr_db):
    from model import soft_model
    value = 10 ** (snr_db / 10) * float(rng.uniform(0.7, 1.4))
    exp = int(np.floor(np.log2(value)))
    return soft_model.nrec_code(int(value / 2.0**exp * 32768), exp)


async def run_tiles(dut, tiles, starts, rng):
    await start_lane(dut)

    by_cycle = dict(zip(starts, tiles))
    last = max(starts) + spec.SLV_LANE_LLR_LAT + 3 * spec.SLV_VEC_PERIOD + 5
    seen = []
    for cycle in range(last):
        await RisingEdge(dut.clk)
        tile = by_cycle.get(cycle)
        if tile is None:
            dut.lane_start.value = 0
            dut.lane_h.value = int(rng.integers(0, 1 << 62))
            dut.lane_y.value = int(rng.integers(0, 1 << 62))
            dut.lane_desc.value = int(rng.integers(0, 1 << 62))
        else:
            dut.lane_start.value = 1
            dut.lane_h.value = pack_complex(tile["h"].reshape(-1))
            dut.lane_y.value = pack_complex(tile["y"].reshape(-1))
            dut.lane_desc.value = pack_desc(rng, tile["layers"], tile["mod"], tile["scale"], tile["nrec"], tile["erase"])
        await ReadOnly()
        if int(dut.lane_llr_valid.value):
            seen.append((cycle, unpack_llr(dut.lane_llr.value.to_unsigned())))
    return seen


def check(dut, tiles, starts, seen):
    from model import lane_model

    want_cycles = [s + spec.SLV_LANE_LLR_LAT + v * spec.SLV_VEC_PERIOD for s in starts for v in range(4)]
    assert [c for c, _ in seen] == want_cycles, "llr cycles differ from lane_start + SLV_LANE_LLR_LAT + 10v"
    for n, tile in enumerate(tiles):
        want = lane_model.lane_tile(tile["h"], tile["y"], tile["layers"], tile["mod"], tile["scale"], tile["nrec"],
                                    tile["erase"])
        for v in range(4):
            got = seen[4 * n + v][1]
            assert got == want[v], f"tile {n} vector {v} layers {tile['layers']} mod {tile['mod']}: {got} != {want[v]}"
    dut._log.info("%d tiles bit-exact, llr latency %d cycles", len(tiles), spec.SLV_LANE_LLR_LAT)


@cocotb.test()
async def lane_random_tiles(dut):
    """Every layer count and modulation, tiles every 40 cycles and then with gaps."""
    rng = np.random.default_rng(SEED_LANE_RANDOM)
    tiles = []
    for n in range(48):
        layers = 1 + n % 4
        mod = (n // 4) % 4
        snr = float(rng.uniform(5, 30))
        h, y = random_tile(rng, layers, mod, snr)
        tiles.append({"h": h, "y": y, "layers": layers, "mod": mod, "scale": int(rng.integers(8, 64)),
                      "nrec": nrec_for(rng, snr), "erase": int(n % 11 == 5)})
    starts = []
    cycle = 5
    for n in range(len(tiles)):
        starts.append(cycle)
        cycle += spec.SLV_LANE_PERIOD + (0 if n < 24 else int(rng.integers(0, 30)))
    seen = await run_tiles(dut, tiles, starts, rng)
    check(dut, tiles, starts, seen)


@cocotb.test()
async def lane_corner_channels(dut):
    """Zero and repeated columns and fully reversed column norms, back to back."""
    rng = np.random.default_rng(SEED_LANE_CORNER)
    tiles = []
    base = (rng.normal(size=(4, 4)) + 1j * rng.normal(size=(4, 4))) * 0.5
    zero = base.copy()
    zero[:, 1] = 0
    repeated = base.copy()
    repeated[:, 2] = repeated[:, 0]
    # orthogonal columns of decreasing norm, so the detection order is fully reversed
    reversed_norms = np.linalg.qr(base)[0] * np.array([1.6, 0.8, 0.4, 0.2])
    for channel in (zero, repeated, reversed_norms, base):
        for mod in range(4):
            h, y = random_tile(rng, 4, mod, 20.0, channel.copy())
            tiles.append({"h": h, "y": y, "layers": 4, "mod": mod, "scale": 16, "nrec": nrec_for(rng, 20.0),
                          "erase": 0})
    from model import qr_real_model
    for tile in tiles[8:12]:
        _, _, perm = qr_real_model.qr_tile(tile["h"], tile["y"], 4, tile["mod"])
        assert [column // 2 for column in perm] == [3, 3, 2, 2, 1, 1, 0, 0], "reversal case not reversed"
    starts = [5 + spec.SLV_LANE_PERIOD * n for n in range(len(tiles))]
    seen = await run_tiles(dut, tiles, starts, rng)
    check(dut, tiles, starts, seen)


def b6_alternative_cases(h, y, layers, scale, nrec):
    """Vectors whose b6 takes its smallest counter-hypothesis distance from the column-0 alternative only.

    Returns (vector, index of b6 in the LLR list, llr without that alternative) for each such vector
    of a 256-QAM tile.
    """
    from model import kbest_model, qr_real_model, soft_model

    mod = 3
    r, z, perm = qr_real_model.qr_tile(h, y, layers, mod)
    cases = []
    index, position = kbest_model.ALT_PLACES[0][B6_BIT]
    for v in range(4):
        slots = kbest_model.kbest_vector(r, z[v], layers, mod)
        entries = slots[index]
        if entries is None or entries[position] is None:
            continue
        rest = tuple(None if k == position else alt for k, alt in enumerate(entries))
        reduced = list(slots)
        reduced[index] = None if rest == (None,) * len(rest) else rest
        best_bit = soft_model.column_bits(slots[0][0], mod)[B6_BIT]
        with_alternative = soft_model.min_distances(slots, mod)[1 - best_bit][B6_BIT]
        without = soft_model.min_distances(reduced, mod)[1 - best_bit][B6_BIT]
        if without is not None and with_alternative < without:
            llr_index = soft_model.output_index(perm[0], B6_BIT)
            # skip a b6 llr that clips even with the alternative, because the port cannot show the alternative there
            if abs(soft_model.soft_vector(slots, layers, mod, scale, nrec, 0, perm)[llr_index]) == LLR_MAX:
                continue
            llr = soft_model.soft_vector(reduced, layers, mod, scale, nrec, 0, perm)
            cases.append((v, llr_index, llr[llr_index]))
    return cases


@cocotb.test()
async def lane_qam256_b6_alternative(dut):
    """256-QAM vectors whose b6 llr is set by the last-level alternative that flips b6."""
    rng = np.random.default_rng(SEED_LANE_B6_ALTERNATIVE)
    tiles = []
    marked = []
    # with one layer the nearest b6 flip is nearly always a survivor already
    for _ in range(B6_TRIES):
        if len(tiles) == B6_TILES:
            break
        layers = 2 + len(tiles) % 3
        snr = float(rng.uniform(15, 30))
        h, y = random_tile(rng, layers, 3, snr)
        scale = int(rng.integers(8, 32))
        nrec = nrec_for(rng, snr)
        cases = b6_alternative_cases(h, y, layers, scale, nrec)
        if cases:
            marked += [(len(tiles), *case) for case in cases]
            tiles.append({"h": h, "y": y, "layers": layers, "mod": 3, "scale": scale, "nrec": nrec, "erase": 0})
    assert len(tiles) == B6_TILES, f"{len(tiles)} tiles with the case in {B6_TRIES} drawn"
    starts = [5 + spec.SLV_LANE_PERIOD * n for n in range(len(tiles))]
    seen = await run_tiles(dut, tiles, starts, rng)
    check(dut, tiles, starts, seen)

    inside = 0
    for n, v, index, llr_without in marked:
        got = seen[4 * n + v][1][index]
        assert abs(got) < LLR_MAX, f"tile {n} vector {v}: b6 at the clip value {got}"
        assert abs(got) <= abs(llr_without), f"tile {n} vector {v}: b6 {got}, {llr_without} without the alternative"
        inside += abs(got) < abs(llr_without)
    dut._log.info("%d vectors with b6 set by the column-0 alternative, %d of them with a smaller llr", len(marked),
                  inside)
    assert inside > len(marked) // 2


def draw_marked_tiles(seeds, snr_db, count, tries, layers_of, marks):
    """Per modulation, the first `count` drawn tiles for which marks(tile) is not empty.

    Returns the tiles and the marks, each mark prefixed with its tile's index.
    """
    tiles = []
    marked = []
    for mod in range(4):
        draw = np.random.default_rng(seeds[mod])
        found = 0
        for _ in range(tries):
            if found == count:
                break
            layers = layers_of(mod, found)
            snr = float(draw.uniform(*snr_db[mod]))
            h, y = random_tile(draw, layers, mod, snr)
            tile = {"h": h, "y": y, "layers": layers, "mod": mod, "scale": int(draw.integers(2, 16)),
                    "nrec": nrec_for(draw, snr), "erase": 0}
            cases = marks(tile)
            if cases:
                marked += [(len(tiles), *case) for case in cases]
                tiles.append(tile)
                found += 1
        assert found == count, f"modulation {mod}: {found} tiles in {tries} drawn"
    return tiles, marked


def column1_changes(tile):
    """LLR indices (vector, index) that the column-1 alternatives change, with the llr without them."""
    from model import lane_model

    args = (tile["h"], tile["y"], tile["layers"], tile["mod"], tile["scale"], tile["nrec"], tile["erase"])
    full = lane_model.lane_tile(*args)
    without = lane_model.lane_tile(*args, alternative_columns=(0,))
    return [(v, i, without[v][i]) for v in range(4) for i in range(32) if full[v][i] != without[v][i]]


@cocotb.test()
async def lane_column1_alternatives(dut):
    """Tiles of every modulation in which the column-1 alternatives change llrs, bit-exact against the lane model."""
    rng = np.random.default_rng(SEED_LANE_COLUMN1_IDLE)
    tiles, changed = draw_marked_tiles(SEED_LANE_COLUMN1, COLUMN1_SNR_DB, COLUMN1_TILES, COLUMN1_TRIES,
                                       lambda mod, found: 4 - found % 2, column1_changes)
    starts = [5 + spec.SLV_LANE_PERIOD * n for n in range(len(tiles))]
    seen = await run_tiles(dut, tiles, starts, rng)
    check(dut, tiles, starts, seen)

    for n, v, index, llr_without in changed:
        got = seen[4 * n + v][1][index]
        assert got != llr_without, f"tile {n} vector {v} llr {index}: {got} equals the value without column 1"
    relaxed_without = sum(1 for _, _, _, llr in changed if abs(llr) == LLR_MAX)
    dut._log.info("%d llrs changed by the column-1 alternatives, %d of them at the clip value without them",
                  len(changed), relaxed_without)


def third_lane_only(tile):
    """(vector, llr index, llr without lane 2) of every bit whose counter-hypothesis only lane 2 carries."""
    from model import kbest_model, lane_model, qr_real_model, soft_model

    layers, mod = tile["layers"], tile["mod"]
    r, z, perm = qr_real_model.qr_tile(tile["h"], tile["y"], layers, mod)
    without = lane_model.lane_tile(tile["h"], tile["y"], layers, mod, tile["scale"], tile["nrec"], tile["erase"],
                                   third_lane=False)
    cases = []
    for v in range(4):
        d0, d1 = soft_model.min_distances(kbest_model.kbest_vector(r, z[v], layers, mod), mod)
        r0, r1 = soft_model.min_distances(kbest_model.kbest_vector(r, z[v], layers, mod, third_lane=False), mod)
        for j in range(2 * layers):
            for t in range(mod + 1):
                i = j * soft_model.COLUMN_BITS + t
                if None in (r0[i], r1[i]) and None not in (d0[i], d1[i]):
                    index = soft_model.output_index(perm[j], t)
                    cases.append((v, index, without[v][index]))
    return cases


@cocotb.test()
async def lane_third_lane_counter_hypotheses(dut):
    """Tiles of every modulation in which a lane-2 path is the only counter-hypothesis of some bits."""
    rng = np.random.default_rng(SEED_LANE_THIRD_LANE_IDLE)
    tiles, marked = draw_marked_tiles(SEED_LANE_THIRD_LANE, THIRD_LANE_SNR_DB, THIRD_LANE_TILES, THIRD_LANE_TRIES,
                                      lambda mod, found: 4 if mod == 0 else 4 - found % 2, third_lane_only)
    starts = [5 + spec.SLV_LANE_PERIOD * n for n in range(len(tiles))]
    seen = await run_tiles(dut, tiles, starts, rng)
    check(dut, tiles, starts, seen)

    # without lane 2 these bits take the relaxed value
    inside = 0
    for n, v, index, llr_without in marked:
        got = seen[4 * n + v][1][index]
        assert abs(llr_without) == LLR_MAX, f"tile {n} vector {v} llr {index}: {llr_without} without lane 2"
        inside += abs(got) < LLR_MAX
    dut._log.info("%d llrs whose counter-hypothesis only lane 2 carries, %d of them inside the clip range",
                  len(marked), inside)
    assert inside > len(marked) // 2


def test_lane():
    lane_dir = RTL_DIR / "lane"
    missing = [name for name in LANE_SOURCES_NEEDED if not (lane_dir / name).exists()]
    assert not missing, "lane RTL not in the repository yet: " + ", ".join(missing)
    sources = [path for path in slv_runner.read_filelist("slv_top.f") if path.parent.name == "lane"]
    checkers = [RTL_DIR / "checkers" / name for name in LANE_CHECKERS if (RTL_DIR / "checkers" / name).exists()]
    slv_runner.run("lane", "slv_lane", "test_lane", Path(__file__).parent, sources, SEED_LANE_UNIT,
                   extra_sources=checkers)
