import itertools
import re
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from common import slv_runner
from model import float_ref
from model import qr_model

SEED_QR_SIM = 4100
SEED_QR_RANDOM = 4101
SEED_QR_DIRECTED = 4102
SEED_QR_SPACING = 4103
SEED_QR_RESET = 4104



def include_value(name, file):
    text = (slv_runner.RTL / "include" / file).read_text()
    return int(re.search(rf"localparam\s+{name}\s*=\s*(\d+)\s*;", text).group(1))


QR_LAT = include_value("SLV_QR_LAT", "slv_qr.vh")
LANE_PERIOD = include_value("SLV_LANE_PERIOD", "slv_params.vh")
TILES_PER_MODE = 4
NOISE_RMS = 0.05

# float checks: R within 0.08 of the largest column norm plus 2 LSB per entry,
# mean relative R error below 0.012, and |z| within 1% of c|y|
R_TOL_REL = 0.08
R_TOL_LSB = 2
R_MEAN_TOL = 0.012
Z_NORM_TOL = 0.01
# the order is compared with the float V-BLAST order where the best two candidates of every
# decision differ by at least this fraction of their post-cancellation power
ORDER_SEPARATION = 0.01

RTL = slv_runner.RTL
SOURCES = [path for path in slv_runner.read_filelist("slv_top.f") if path.parent.name == "lane"]
CHECKERS = [RTL / "checkers" / "slv_qr_chk.sv"]


def pam_points(mod):
    levels = 2 ** (mod + 1)
    return np.arange(-levels + 1, levels, 2)


def random_tile(rng, layers, mod, column_gain=None):
    """H as CN(0,1), or with orthonormal columns times column_gain, and four vectors
    y = H a / c + n, all as 16-bit codes."""
    h = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) / np.sqrt(2)
    if column_gain is not None:
        h = np.linalg.qr(h)[0] * np.asarray(column_gain)[None, :]
    points = pam_points(mod)
    a = rng.choice(points, (4, 4)) + 1j * rng.choice(points, (4, 4))
    a[:, layers:] = 0
    c = np.sqrt(qr_model.MOD_NORM_SQ[mod])
    noise = NOISE_RMS * (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4)))
    y = np.einsum("rl,vl->vr", h, a / c) + noise
    return np.rint(h * 128), np.rint(y * 128)


def float_perm(h, layers):
    """Float V-BLAST order as real columns, or None where two candidates of a decision are too close to call."""
    order, gap = float_ref.nulling_order(h, min(layers, 4))
    return qr_model.real_perm(order) if gap >= ORDER_SEPARATION else None


def real_channel(h, perm, layers):
    """Real channel of the active real columns in the sorted order perm."""
    hc = h / 128
    hr = np.zeros((8, 8))
    hr[0::2, 0::2] = hc.real
    hr[0::2, 1::2] = -hc.imag
    hr[1::2, 0::2] = hc.imag
    hr[1::2, 1::2] = hc.real
    return hr[:, perm[:2 * layers]]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.qr_in_valid.value = 0
    dut.qr_in_h.value = 0
    dut.qr_in_y.value = 0
    dut.qr_in_layers.value = 0
    dut.qr_in_mod.value = 0
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_tiles(dut, tiles, gaps, rng, reset_at=None):
    """Drive tiles (h, y, layers, mod) with the given start spacing.

    Returns the observed output events (cycle, r, z, perm) and the start cycles.
    Between starts the data inputs carry random values, which must be ignored.
    """
    starts = []
    events = []
    held = None
    cycle = 0
    schedule = {}
    at = 2
    for index, gap in enumerate(gaps):
        schedule[at] = index
        at += gap
    last = at + QR_LAT + 4
    while cycle < last:
        await FallingEdge(dut.clk)
        cycle += 1
        assert dut.qr_out_r.value.is_resolvable and dut.qr_out_z.value.is_resolvable
        assert dut.qr_out_perm.value.is_resolvable and dut.qr_out_valid.value.is_resolvable
        outputs = (int(dut.qr_out_r.value), int(dut.qr_out_z.value), int(dut.qr_out_perm.value))
        if int(dut.qr_out_valid.value):
            events.append((cycle, outputs))
            held = outputs
        elif held is not None and dut.rst_n.value == 1:
            assert outputs == held, f"outputs changed without qr_out_valid in cycle {cycle}"
        if reset_at is not None and cycle == reset_at:
            dut.rst_n.value = 0
            held = None
        if reset_at is not None and cycle == reset_at + 2:
            dut.rst_n.value = 1
        if cycle in schedule:
            h, y, layers, mod = tiles[schedule[cycle]]
            dut.qr_in_h.value = qr_model.pack_h(h)
            dut.qr_in_y.value = qr_model.pack_y(y)
            dut.qr_in_layers.value = layers
            dut.qr_in_mod.value = mod
            dut.qr_in_valid.value = 1
            starts.append(cycle)
        else:
            dut.qr_in_valid.value = 0
            dut.qr_in_h.value = int(rng.integers(0, 1 << 62)) << 400
            dut.qr_in_y.value = int(rng.integers(0, 1 << 62)) << 300
            dut.qr_in_layers.value = int(rng.integers(0, 8))
            dut.qr_in_mod.value = int(rng.integers(0, 4))
    return starts, events


def check_against_model(starts, events, tiles):
    assert len(events) == len(tiles), f"{len(events)} results for {len(tiles)} tiles"
    for index, (start, (cycle, (r_bus, z_bus, perm_bus)), (h, y, layers, mod)) in enumerate(
            zip(starts, events, tiles)):
        assert cycle - start == QR_LAT, f"tile {index}: latency {cycle - start}, expected {QR_LAT}"
        r, z, perm = qr_model.qr_tile(h, y, layers, mod)
        got_perm = qr_model.unpack_perm(perm_bus)
        got_r = qr_model.unpack_r(r_bus)
        got_z = qr_model.unpack_z(z_bus)
        assert got_perm == perm, f"tile {index}: perm {got_perm}, model {perm}"
        assert np.array_equal(got_r, r), f"tile {index}: R differs at {np.argwhere(got_r != r).tolist()}"
        assert np.array_equal(got_z, z), f"tile {index}: Z differs at {np.argwhere(got_z != z).tolist()}"


def check_against_float(events, tiles):
    """R against numpy.linalg.qr up to sign, triangular shape and |z| against c|y|."""
    relative = []
    compared = 0
    for (_, (r_bus, z_bus, perm_bus)), (h, y, layers, mod) in zip(events, tiles):
        r = qr_model.unpack_r(r_bus)
        z = qr_model.unpack_z(z_bus)
        perm = qr_model.unpack_perm(perm_bus)
        expected = float_perm(h, layers)
        if expected is not None:
            compared += 1
            assert perm == expected, f"perm {perm}, float V-BLAST {expected}"
        assert np.all(np.tril(r, -1) == 0)
        assert np.all(np.diag(r) >= 0)
        active = 2 * layers
        assert np.all(r[active:, :] == 0) and np.all(r[:, active:] == 0)
        hr = real_channel(h, perm, layers)
        _, ref = np.linalg.qr(hr)
        ref = ref * np.where(np.diag(ref) < 0, -1.0, 1.0)[:, None]
        scale = np.linalg.norm(hr, axis=0).max()
        error = np.abs(r[:active, :active] / 128 - ref).max()
        assert error <= R_TOL_REL * scale + R_TOL_LSB / 128, f"R error {error:.4f} at column norm {scale:.3f}"
        relative.append(error / scale)
        c = np.sqrt(qr_model.MOD_NORM_SQ[mod])
        y_norm = c * np.linalg.norm(y / 128, axis=1)
        z_norm = np.linalg.norm(z / 128, axis=1)
        assert np.all(np.abs(z_norm - y_norm) <= Z_NORM_TOL * y_norm + 4 / 128), f"|z| {z_norm} vs c|y| {y_norm}"
    assert np.mean(relative) <= R_MEAN_TOL, f"mean relative R error {np.mean(relative):.4f}"
    return compared


@cocotb.test()
async def random_tiles(dut):
    """Every layer count and modulation, back to back every 40 cycles."""
    rng = np.random.default_rng(SEED_QR_RANDOM)
    await start(dut)
    tiles = []
    for layers, mod in itertools.product(range(1, 5), range(4)):
        for _ in range(TILES_PER_MODE):
            h, y = random_tile(rng, layers, mod)
            tiles.append((h, y, layers, mod))
    starts, events = await run_tiles(dut, tiles, [LANE_PERIOD] * len(tiles), rng)
    check_against_model(starts, events, tiles)
    compared = check_against_float(events, tiles)
    assert compared >= 0.8 * len(tiles), f"order compared with float on {compared} of {len(tiles)} tiles"


@cocotb.test()
async def directed_tiles(dut):
    """Zero, repeated, reversed and equal-norm columns, full-scale codes, a circulant channel."""
    rng = np.random.default_rng(SEED_QR_DIRECTED)
    await start(dut)
    tiles = []

    h, y = random_tile(rng, 4, 1)
    h[:, 1] = 0
    tiles.append((h, y, 4, 1))

    h, y = random_tile(rng, 4, 2)
    h[:, 2] = h[:, 0]
    h[:, 3] = h[:, 0]
    tiles.append((h, y, 4, 2))

    for layers in range(1, 5):
        h, y = random_tile(rng, layers, 0, column_gain=[2.0, 1.5, 1.0, 0.5])
        tiles.append((h, y, layers, 0))

    h, y = random_tile(rng, 4, 3)
    hadamard = np.array([[1, 1, 1, 1], [1, -1, 1, -1], [1, 1, -1, -1], [1, -1, -1, 1]])
    tiles.append((hadamard * (70 - 30j), y, 4, 3))

    tiles.append((np.zeros((4, 4)), np.zeros((4, 4)), 4, 2))
    tiles.append((np.zeros((4, 4)), random_tile(rng, 4, 2)[1], 3, 2))

    full = np.full((4, 4), -32768 - 32768j)
    tiles.append((full, full, 4, 3))
    corner = rng.choice([-32768, 32767], (4, 4)) + 1j * rng.choice([-32768, 32767], (4, 4))
    tiles.append((corner, corner[::-1], 4, 3))

    h, y = random_tile(rng, 4, 3)
    for layer in range(4):
        h[:, layer] = np.roll(h[:, 0], layer)
    tiles.append((h, y, 4, 3))

    starts, events = await run_tiles(dut, tiles, [LANE_PERIOD] * len(tiles), rng)
    check_against_model(starts, events, tiles)

    perms = [qr_model.unpack_perm(bus) for _, (_, _, bus) in events]
    for perm, (h, _, layers, _) in zip(perms, tiles):
        expected = float_perm(h, layers)
        assert expected is None or perm == expected, f"perm {perm}, float V-BLAST {expected}"
    assert sorted(perms[0][:2]) == [2, 3], "a zero column is detected last"
    reversed_orders = [[0, 1, 2, 3], [1, 0, 2, 3], [2, 1, 0, 3], [3, 2, 1, 0]]
    assert [perms[index] for index in range(2, 6)] == [qr_model.real_perm(order) for order in reversed_orders], \
        "orthogonal columns of decreasing norm reverse the active layers"
    assert perms[6] == list(range(8)), "orthogonal columns of equal norm keep index order"
    for _, (r_bus, _, _) in events:
        r = qr_model.unpack_r(r_bus)
        assert np.all(np.tril(r, -1) == 0) and np.all(np.diag(r) >= 0)
    assert np.all(qr_model.unpack_r(events[7][1][0]) == 0), "zero channel gives zero R"


@cocotb.test()
async def spacing_and_hold(dut):
    """Irregular spacing of at least 40 cycles, outputs held between results."""
    rng = np.random.default_rng(SEED_QR_SPACING)
    await start(dut)
    tiles = []
    gaps = []
    for index in range(12):
        layers = int(rng.integers(1, 5))
        mod = int(rng.integers(0, 4))
        h, y = random_tile(rng, layers, mod)
        tiles.append((h, y, layers, mod))
        gaps.append(LANE_PERIOD + int(rng.integers(0, 30)) if index % 3 else LANE_PERIOD)
    starts, events = await run_tiles(dut, tiles, gaps, rng)
    check_against_model(starts, events, tiles)


@cocotb.test()
async def reset_mid_tile(dut):
    """A reset in mid-tile drops that tile, and the next tile is exact."""
    rng = np.random.default_rng(SEED_QR_RESET)
    await start(dut)
    tiles = []
    for _ in range(2):
        h, y = random_tile(rng, 4, 2)
        tiles.append((h, y, 4, 2))
    # first tile starts in cycle 2, reset lands 20 cycles into its rotations
    starts, events = await run_tiles(dut, tiles, [LANE_PERIOD + 10, LANE_PERIOD], rng, reset_at=26)
    assert len(events) == 1, "only the tile after the reset may complete"
    check_against_model(starts[1:], events, tiles[1:])
    r, z, perm = (int(dut.qr_out_r.value), int(dut.qr_out_z.value), int(dut.qr_out_perm.value))
    assert (r, z, perm) == events[0][1]


def assert_outputs_zero(dut, when):
    for name in ("qr_out_r", "qr_out_z", "qr_out_perm", "qr_out_valid"):
        value = getattr(dut, name).value
        assert value.is_resolvable and int(value) == 0, f"{name} not zero {when}"


@cocotb.test()
async def reset_clears_outputs(dut):
    """Outputs read zero during and after a reset, before any tile and after one."""
    rng = np.random.default_rng(SEED_QR_RESET)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.qr_in_valid.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    assert_outputs_zero(dut, "in reset")
    dut.rst_n.value = 1
    for cycle in range(3):
        await FallingEdge(dut.clk)
        assert_outputs_zero(dut, f"{cycle + 1} cycles after reset")

    h, y = random_tile(rng, 4, 3)
    starts, events = await run_tiles(dut, [(h, y, 4, 3)], [LANE_PERIOD], rng)
    check_against_model(starts, events, [(h, y, 4, 3)])
    assert int(dut.qr_out_r.value) != 0

    # a second reset clears the held result
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert_outputs_zero(dut, "after a reset that follows a tile")
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert_outputs_zero(dut, "after the second reset")


def test_qr():
    slv_runner.run("qr", "slv_qr", "test_qr", Path(__file__).parent, SOURCES, SEED_QR_SIM,
                   extra_sources=CHECKERS)
