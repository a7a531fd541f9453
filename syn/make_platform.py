#!/usr/bin/env python3
"""Copies the ASAP7 platform of the flow with the register-file abstract corrected."""

import argparse
import re
import shutil
import sys
from pathlib import Path

MACRO = "fakeregfile_128x64"
SIZE_LINE = re.compile(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;", re.MULTILINE)
OBS_BLOCK = re.compile(r"^\s*OBS\s*$(.*?)^\s*END\s*$", re.MULTILINE | re.DOTALL)
M4_RECT = re.compile(r"(LAYER M4 ;\s*RECT )([0-9.]+ [0-9.]+ [0-9.]+ [0-9.]+)( ;)")


class PlatformError(Exception):
    pass


# The M4 obstruction of the register file leaves its pin column open, so the
# router lands vias there whose enclosure ends 20 nm from the power pins. It is
# widened to the whole macro, as in the fakeram7 abstracts, so that the pins
# are reached along their tracks from outside.
def correct_abstract(text):
    sizes = SIZE_LINE.findall(text)
    obstructions = list(OBS_BLOCK.finditer(text))
    if len(sizes) != 1 or len(obstructions) != 1:
        raise PlatformError(f"{MACRO}: expected one SIZE and one OBS, found {len(sizes)} and {len(obstructions)}")
    width, height = sizes[0]

    block = obstructions[0]
    rects = M4_RECT.findall(block.group(1))
    if len(rects) != 1:
        raise PlatformError(f"{MACRO}: expected one M4 obstruction, found {len(rects)}")
    corrected = M4_RECT.sub(rf"\g<1>0 0 {width} {height}\g<3>", block.group(1))
    return text[: block.start(1)] + corrected + text[block.end(1) :]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--source", type=Path, required=True, help="platform folder of the flow")
    parser.add_argument("--dest", type=Path, required=True, help="folder of the copy, replaced if present")
    args = parser.parse_args()

    try:
        if args.dest.resolve().is_relative_to(args.source.resolve()):
            raise PlatformError("the copy must lie outside the flow's platform")
        if args.dest.exists():
            shutil.rmtree(args.dest)
        shutil.copytree(args.source, args.dest)

        lef = args.dest / "lef" / f"{MACRO}.lef"
        lef.write_text(correct_abstract(lef.read_text()))
    except (OSError, PlatformError) as error:
        print(f"make_platform: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
