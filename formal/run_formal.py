#!/usr/bin/env python3
"""Run the flow proofs of formal/flow.sby and fail unless every one passes."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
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
    with open(build / f"{task}.log", "w") as log:
        process = subprocess.Popen(command, cwd=build, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        returncode, cpu = wait_with_usage(process, timeout)
        if returncode is None:
            os.killpg(process.pid, signal.SIGTERM)
            returncode, cpu = wait_with_usage(process, 30)
            if returncode is None:
                os.killpg(process.pid, signal.SIGKILL)
                returncode, cpu = wait_with_usage(process, 30)
            return "TIMEOUT", time.monotonic() - started, cpu
    elapsed = time.monotonic() - started
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if returncode != 0 and status == "PASS":
        status = "ERROR"
    return status, elapsed, cpu


def wait_with_usage(process, timeout):
    """Exit code and processor seconds of one proof with its solvers, or None past the time limit.

    Proofs run side by side, so the time is read from this child alone rather than from all children.
    """
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            return None, 0.0
        time.sleep(0.2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "formal"))
    parser.add_argument("--rtl", default=str(REPO / "rtl"), help="rtl folder to prove, for copies with faults")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per proof")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="proofs run at once")
    parser.add_argument("proofs", nargs="*", default=PROOFS)
    args = parser.parse_args()
    if "lemmas" not in args.proofs:
        args.proofs.insert(0, "lemmas")

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    config, text = local_config(Path(args.rtl).resolve(), build)

    # the cover task takes longest, so it starts beside the lemmas; it counts only
    # once they pass, as the property proofs, which start after them
    results = {}
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        first = {task: pool.submit(run_proof, config, build, task, args.timeout)
                 for task in args.proofs if task in ("lemmas", "cover")}
        results["lemmas"] = first["lemmas"].result()
        lemmas_ok = results["lemmas"][0] == "PASS"
        rest = {task: pool.submit(run_proof, config, build, task, args.timeout)
                for task in args.proofs if task not in first and lemmas_ok}
        for task, future in list(first.items()) + list(rest.items()):
            results[task] = future.result()

    failed = 0
    for task in args.proofs:
        mode, depth, engine = task_options(text, task)
        if task != "lemmas" and not lemmas_ok:
            status, elapsed, cpu = "SKIPPED", 0.0, 0.0
        else:
            status, elapsed, cpu = results[task]
        if status != "PASS":
            failed += 1
        print(f"{task:<8} {describe(mode, depth, engine):<34} {engine:<17} {status:<8} "
              f"{elapsed:5.0f} s wall {cpu:5.0f} s cpu", flush=True)

    print(f"{len(args.proofs) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
