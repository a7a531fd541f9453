from pathlib import Path

import cocotb
import numpy as np

from model import float_ref as ref
from model import nrec_model
from model import spec_constants as spec
import test_accept_bench as bench
from test_accept_soft import LLR_SCALE, REFERENCE, detect_allocations
from tb.runner import run_top

SEED_LLR_QUALITY_16QAM = 4611
SEED_LLR_QUALITY_64QAM = 4612
SEED_LLR_QUALITY_256QAM = 4613
SLOTS = 1
VECTORS_PER_SNR = 1000
CLIPPED_MAX = 0.02

CLIP = 127
INTERNAL_MAX = 4095
INTERNAL_FRAC = 7

# normalization table of the soft-output unit: c^2 = mantissa / 2^(16 + shift)
C2_TABLE = {spec.SLV_MOD_QAM16: (52429, 3), spec.SLV_MOD_QAM64: (49932, 5), spec.SLV_MOD_QAM256: (49345, 7)}


def design_scaled(llrs, nvar, mod):
    """Float LLRs as the design would deliver them: noise reciprocal, c^2 table, LLR scale, 13 bits, port code."""
    mantissa, exponent = nrec_model.nrec(ref.nvar_code(nvar))
    reciprocal = nrec_model.value(mantissa, exponent)
    c2_mantissa, c2_shift = C2_TABLE[mod]
    c2_ratio = c2_mantissa / 2.0 ** (16 + c2_shift) * ref.MOD_NORM_SQ[mod]
    gain = nvar * reciprocal * c2_ratio * LLR_SCALE / bench.SCALE_ONE
    scaled = np.asarray(llrs, dtype=float) * gain * (1 << INTERNAL_FRAC)
    internal = np.sign(scaled) * np.minimum(np.floor(np.abs(scaled) + 0.5), INTERNAL_MAX)
    return np.vectorize(spec.llr_to_8bit)(internal.astype(np.int64))


def clipped_against_small(design, reference):
    """Mask of design LLRs at the clip value whose reference magnitude lies below half of it."""
    return (np.abs(design) == CLIP) & (2 * np.abs(reference) < CLIP)


async def run_quality(dut, mod, seed):
    tiles, snrs = await detect_allocations(dut, mod, seed, SLOTS)
    reference = bench.reference_llrs(tiles, REFERENCE[mod])
    q = spec.BITS_PER_SYMBOL[mod]
    name = {1: "16qam", 2: "64qam", 3: "256qam"}[mod]
    flagged = np.zeros((len(snrs), q), dtype=np.int64)
    small = np.zeros((len(snrs), q), dtype=np.int64)
    clipped = np.zeros((len(snrs), q), dtype=np.int64)
    totals = np.zeros(len(snrs), dtype=np.int64)
    failures = []
    for index, snr in enumerate(snrs):
        own = [t for t in tiles if t.alloc_index == index]
        design = np.concatenate([t.llrs.reshape(-1, q) for t in own])
        model = np.concatenate([design_scaled(reference[t.sequence], t.nvar, mod).reshape(-1, q) for t in own])
        vectors = sum(len(t.vectors) for t in own)
        if vectors < VECTORS_PER_SNR:
            failures.append(f"{snr} dB: only {vectors} vectors")
        totals[index] = design.shape[0]
        flagged[index] = clipped_against_small(design, model).sum(axis=0)
        small[index] = (2 * np.abs(model) < CLIP).sum(axis=0)
        clipped[index] = (np.abs(design) == CLIP).sum(axis=0)

    cocotb.log.info("%s, LLRs per bit position: %s", name, ", ".join(
        f"{snr} dB {total}" for snr, total in zip(snrs, totals)))
    header = "bit  " + "  ".join(f"{snr:>2} dB" for snr in snrs) + "   all  design clip  ref small"
    cocotb.log.info(header)
    for bit in range(q):
        per_snr = flagged[:, bit] / totals
        overall = flagged[:, bit].sum() / totals.sum()
        cocotb.log.info("b%d  %s  %.4f  %10.4f  %9.4f", bit, "  ".join(f"{value:.4f}" for value in per_snr), overall,
                        clipped[:, bit].sum() / totals.sum(), small[:, bit].sum() / totals.sum())
        bench.figure(f"llr_quality_{name}_b{bit}_clipped_against_small", f"{overall:.4f}", f"<= {CLIPPED_MAX}")
        if overall > CLIPPED_MAX:
            failures.append(f"b{bit}: {flagged[:, bit].sum()} of {totals.sum()} LLRs ({overall:.4f}) at the clip "
                            f"value with a reference below half of it")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def llr_quality_16qam(dut):
    await run_quality(dut, spec.SLV_MOD_QAM16, SEED_LLR_QUALITY_16QAM)


@cocotb.test()
async def llr_quality_64qam(dut):
    await run_quality(dut, spec.SLV_MOD_QAM64, SEED_LLR_QUALITY_64QAM)


@cocotb.test()
async def llr_quality_256qam(dut):
    await run_quality(dut, spec.SLV_MOD_QAM256, SEED_LLR_QUALITY_256QAM)


def test_llr_quality_16qam():
    run_top("test_accept_llr_quality", Path(__file__).parent, "llr_quality_16qam", SEED_LLR_QUALITY_16QAM)


def test_llr_quality_64qam():
    run_top("test_accept_llr_quality", Path(__file__).parent, "llr_quality_64qam", SEED_LLR_QUALITY_64QAM)


def test_llr_quality_256qam():
    run_top("test_accept_llr_quality", Path(__file__).parent, "llr_quality_256qam", SEED_LLR_QUALITY_256QAM)
