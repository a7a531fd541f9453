#!/usr/bin/env python3
"""Run every proof in formal/ and fail unless each one passes."""

import argparse
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
PROOFS = ["order", "credit", "latency"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "formal"))
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per proof")
    parser.add_argument("proofs", nargs="*", default=PROOFS)
    args = parser.parse_args()

    results = {}
    for name in args.proofs:
        workdir = Path(args.build) / name
        command = ["sby", "-f", "-d", str(workdir), str(Path("formal") / f"{name}.sby")]
        try:
            run = subprocess.run(command, cwd=REPO, timeout=args.timeout, capture_output=True, text=True)
            status_file = workdir / "status"
            status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
            if run.returncode != 0 and status == "PASS":
                status = "ERROR"
        except subprocess.TimeoutExpired:
            status = "TIMEOUT"
        results[name] = status
        print(f"{name}: {status}", flush=True)

    passed = sum(status == "PASS" for status in results.values())
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
