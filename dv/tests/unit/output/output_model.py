"""Codeword packing, quantization and LLR stream fields of the output unit, written from the specification."""

import re
from pathlib import Path

LLR_PER_BEAT = 16
TILE_VEC = 4
LLR_INT_W = 13
LLR_VEC_N = 32

INCLUDE_DIR = Path(__file__).resolve().parents[4] / "rtl" / "include"


def include_constants(names=("slv_params.vh", "slv_qr.vh", "slv_kbest.vh", "slv_soft.vh",
                             "slv_output.vh", "slv_latency.vh")):
    """Integer localparams of the shared include files, evaluated in order."""
    values = {}
    for name in names:
        text = (INCLUDE_DIR / name).read_text()
        for match in re.finditer(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", text):
            expr = re.sub(r"\d+'[dh]([0-9A-Fa-f_]+)", lambda m: str(int(m.group(1).replace("_", ""), 10)),
                          match.group(2))
            try:
                values[match.group(1)] = int(eval(expr, {}, dict(values)))
            except (NameError, SyntaxError, ValueError):
                pass
    return values


def quantize(x):
    """8-bit LLR from the 13-bit internal LLR: clamp((x + 16) >> 5, -127, 127)."""
    return max(-127, min(127, (x + 16) >> 5))


def tile_llrs(desc, vectors):
    """Codeword order: valid vectors ascending, then layer, then bit b0 first."""
    bits = 2 * desc["mod"] + 2
    out = []
    for vec in range(TILE_VEC):
        if desc["vmask"] >> vec & 1:
            for layer in range(desc["layers"]):
                for bit in range(bits):
                    out.append(quantize(vectors[vec][layer * 8 + bit]))
    return out


def tile_user(desc):
    return (desc["rnti"] | desc["slot"] << 16 | desc["sym"] << 24 | desc["time"] << 28
            | desc["erase"] << 92)


def tile_beats(desc, vectors):
    """Expected beats of a tile as dicts of data, keep, last, user and tile_end."""
    llrs = tile_llrs(desc, vectors)
    beats = []
    for start in range(0, len(llrs), LLR_PER_BEAT):
        chunk = llrs[start:start + LLR_PER_BEAT]
        data = 0
        for index, value in enumerate(chunk):
            data |= (value & 0xFF) << (8 * index)
        end = start + LLR_PER_BEAT >= len(llrs)
        beats.append({"data": data, "keep": (1 << len(chunk)) - 1, "last": int(end and desc["last"]),
                      "user": tile_user(desc), "tile_end": int(end)})
    return beats


def pack_vector(values):
    """Lane bus word of 32 signed 13-bit LLRs, index layer*8+bit."""
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << LLR_INT_W) - 1)) << (index * LLR_INT_W)
    return word
