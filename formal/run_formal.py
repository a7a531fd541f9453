#!/usr/bin/env python3
"""Run the flow proofs of formal/flow.sby and fail unless every one passes."""

import argparse
import os
import resource
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
CONFIG = REPO / "formal" / "flow.sby"

# the lemma proof comes first, because the property proofs assume what it proves
PROOFS = ["lemmas", "order", "latency", "credit", "loss", "cover"]


def applies(scope, task):
    """Whether a line with this task prefix (none, names, or ~names) belongs to the task."""
    if scope is None:
        return True
    names = scope.split()
    if all(name.startswith("~") for name in names):
        return f"~{task}" not in names
    return task in names


def task_options(text, task):
    """Mode, depth and engine of one task, from the lines of the configuration that apply to it."""
    section = re.search(r"^\[options\]\n(.*?)(?=^\[)", text, re.S | re.M).group(1)
    options = {}
    for line in section.splitlines():
        match = re.match(r"^(?:([\w~ ]+):\s*)?(\w+)\s+(\S+)\s*$", line)
        if match and applies(match.group(1), task):
            options[match.group(2)] = match.group(3)
    engine = re.search(r"^\[engines\]\n(.*?)$", text, re.M).group(1).strip()
    return options["mode"], int(options["depth"]), engine


def describe(mode, depth, engine):
    if mode == "prove" and engine.startswith("smtbmc"):
        return f"unbounded, k-induction depth {depth}"
    if mode == "prove":
        return f"unbounded, {engine}"
    if mode == "cover":
        return f"cover, depth {depth}"
    return f"bounded, depth {depth}"


def local_config(rtl_dir, build):
    """Copy of the configuration whose sources point at rtl_dir, written into the build folder."""
    text = CONFIG.read_text()
    text = re.sub(r"^rtl/", f"{rtl_dir}/", text, flags=re.M)
    text = re.sub(r" rtl/include/", f" {rtl_dir}/include/", text)
    text = re.sub(r"^formal/", f"{REPO}/formal/", text, flags=re.M)
    path = build / "flow.sby"
    path.write_text(text)
    return path, text


def run_proof(config, build, task, timeout):
    workdir = build / task
    command = ["sby", "-f", "-d", str(workdir), str(config), task]
    started = time.monotonic()
    cpu_before = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(build / f"{task}.log", "w") as log:
        process = subprocess.Popen(command, cwd=build, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            return "TIMEOUT", time.monotonic() - started, cpu_seconds(cpu_before)
    elapsed = time.monotonic() - started
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if returncode != 0 and status == "PASS":
        status = "ERROR"
    return status, elapsed, cpu_seconds(cpu_before)


def cpu_seconds(before):
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    return after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "formal"))
    parser.add_argument("--rtl", default=str(REPO / "rtl"), help="rtl folder to prove, for copies with faults")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per proof")
    parser.add_argument("proofs", nargs="*", default=PROOFS)
    args = parser.parse_args()
    if "lemmas" not in args.proofs:
        args.proofs.insert(0, "lemmas")

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    config, text = local_config(Path(args.rtl).resolve(), build)

    failed = 0
    lemmas_ok = True
    for task in args.proofs:
        mode, depth, engine = task_options(text, task)
        if task != "lemmas" and not lemmas_ok:
            status, elapsed, cpu = "SKIPPED", 0.0, 0.0
        else:
            status, elapsed, cpu = run_proof(config, build, task, args.timeout)
        if task == "lemmas" and status != "PASS":
            lemmas_ok = False
        if status != "PASS":
            failed += 1
        print(f"{task:<8} {describe(mode, depth, engine):<34} {engine:<17} {status:<8} "
              f"{elapsed:5.0f} s wall {cpu:5.0f} s cpu", flush=True)

    print(f"{len(args.proofs) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
