import fcntl
import hashlib
import os
from pathlib import Path

from common import slv_runner
from common.verilator_build import CXX_OPTIMIZATION, SlvVerilator


def top_sources():
    """Sources of the simulation build of the top, from rtl/slv_sim.f or the list named by SLV_TOP_SOURCES."""
    override = os.environ.get("SLV_TOP_SOURCES")
    if override:
        return [Path(line.strip()) for line in Path(override).read_text().splitlines() if line.strip()]
    if not (slv_runner.RTL / "slv_sim.f").exists():
        raise FileNotFoundError("rtl/slv_sim.f is missing, the top cannot be built")
    return slv_runner.read_filelist("slv_sim.f")


def _digest(paths, args):
    digest = hashlib.sha256(" ".join(args).encode())
    for path in sorted(str(p) for p in paths):
        digest.update(path.encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def include_dir():
    """rtl/include, or the folder named by SLV_TOP_INCLUDE when the sources come from elsewhere."""
    return Path(os.environ.get("SLV_TOP_INCLUDE", slv_runner.RTL / "include"))


def top_build_name():
    return os.environ.get("SLV_TOP_BUILD", "top")


def build_top(name="top"):
    """Build slv_top once per source state; parallel workers wait on a lock and share it."""
    sources = top_sources()
    build_dir = slv_runner.build_root() / name
    build_dir.mkdir(parents=True, exist_ok=True)
    args = [
        "--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-DECLFILENAME",
        "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM", "--timing", "-O2",
    ]
    if slv_runner.coverage_on():
        args += ["--coverage-line", "--coverage-user"]
    includes = sorted(include_dir().glob("*.vh"))
    stamp = build_dir / "sources.sha256"
    options = [f"{variable}={value}" for variable, value in CXX_OPTIMIZATION.items()]
    digest = _digest(list(sources) + includes, args + options)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not stamp.exists() or stamp.read_text() != digest:
            runner = SlvVerilator()
            runner.build(sources=sources, includes=[include_dir()], hdl_toplevel="slv_top",
                         build_args=args, build_dir=build_dir, timescale=("1ns", "1ps"), always=True)
            stamp.write_text(digest)
    return build_dir


def run_top(test_module, module_dir, testcase, seed, extra_env=None, build_name=None):
    """Run one cocotb test of `test_module` against the shared build of the top (SLV_TOP_BUILD names it)."""
    build_name = build_name or top_build_name()
    build_dir = build_top(build_name)
    test_dir = build_dir / "runs" / f"{test_module}.{testcase}"
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"PYTHONPATH": os.pathsep.join([str(slv_runner.REPO / "dv"), str(Path(module_dir))])}
    if "SLV_LLR_AGNOSTIC" in os.environ:
        env["SLV_LLR_AGNOSTIC"] = os.environ["SLV_LLR_AGNOSTIC"]
    env.update(extra_env or {})
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    plusargs += slv_runner.coverage_plusargs(f"{build_name}.{test_module}.{testcase}", slv_runner.coverage_on())
    runner = SlvVerilator()
    results = runner.test(test_module=test_module, hdl_toplevel="slv_top", hdl_toplevel_lang="verilog",
                          build_dir=build_dir, test_dir=test_dir, seed=seed, testcase=testcase,
                          plusargs=plusargs, extra_env=env)
    slv_runner.check_results(results)


