import os
import signal
import subprocess
import sys
from pathlib import Path

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))

# longest first, from a run with coverage on; tests not listed follow in collection order
LONGEST_FIRST = [
    "tests/unit/lane/test_lane.py::test_lane",
    "tests/unit/lane/test_lane_quality.py::test_lane_quality",
    "tests/unit/kbest/test_kbest.py::test_kbest",
    "tests/top/test_accept_latency.py::test_exact_latency_random_tiles",
    "tests/top/test_accept_irc.py::test_irc_exact_latency_random_tiles",
    "tests/top/test_accept_fullband.py::test_four_symbols_sink_80_percent",
    "tests/top/test_accept_fullband.py::test_four_symbols_tight_deadlines",
    "tests/top/test_accept_irc.py::test_irc_four_symbols_sink_80_percent",
    "tests/top/test_accept_soft.py::test_soft_accuracy_16qam",
    "tests/top/test_accept_soft.py::test_soft_accuracy_256qam",
    "tests/top/test_accept_stall.py::test_long_sink_stalls_mixed_tiles",
    "tests/top/test_accept_soft.py::test_soft_accuracy_64qam",
    "tests/top/test_accept_irc.py::test_irc_accuracy_16qam",
    "tests/top/test_accept_irc.py::test_irc_accuracy_64qam",
    "tests/top/test_accept_irc.py::test_irc_accuracy_256qam",
    "tests/top/test_accept_irc.py::test_irc_identity_covariance",
    "tests/top/test_accept_llr_quality.py::test_llr_quality_16qam",
    "tests/top/test_accept_llr_quality.py::test_llr_quality_64qam",
    "tests/top/test_accept_llr_quality.py::test_llr_quality_256qam",
    "tests/unit/ingest/test_ingest.py::test_ingest",
    "tests/unit/output/test_output.py::test_output",
    "tests/unit/chan_store/test_chan_store.py::test_chan_store",
    "tests/unit/host/test_host.py::test_host",
    "tests/unit/qr/test_qr.py::test_qr",
    "tests/top/test_top_functional.py::test_framing_errors",
    "tests/top/test_top_stats.py::test_stats_back_to_back_slots",
    "tests/top/test_accept_fullband.py::test_full_band_single_symbol",
    "tests/top/test_accept_irc.py::test_irc_full_band_single_symbol",
]

TOP_TESTS = DV / "tests" / "top"


def pytest_configure(config):
    # workers' builds share the cores, while the top-level build started by the session keeps all of them
    workers = getattr(config, "workerinput", {}).get("workercount")
    if workers:
        os.environ.setdefault("SLV_BUILD_JOBS", str(max(2, len(os.sched_getaffinity(0)) // workers)))


def pytest_collection_modifyitems(session, config, items):
    rank = {name: index for index, name in enumerate(LONGEST_FIRST)}
    items.sort(key=lambda item: rank.get(item.nodeid, len(rank)))

    # xdist hands each worker two tests at first, so pair the longest with the
    # shortest of the first two rounds
    workers = getattr(config, "workerinput", {}).get("workercount", 1)
    head = items[:2 * workers]
    if workers > 1 and len(items) > 2 * workers:
        paired = []
        for index in range(workers):
            paired += [head[index], head[-1 - index]]
        items[:2 * workers] = paired


def selects_top_tests(config):
    """Whether the run takes in the top-level tests, judged from its paths alone."""
    if config.option.collectonly or config.option.keyword or config.option.markexpr:
        return False
    for arg in config.args:
        path = (Path(config.invocation_params.dir) / arg.split("::")[0]).resolve()
        if path == TOP_TESTS or TOP_TESTS in path.parents or path in TOP_TESTS.parents:
            return True
    return False


def pytest_sessionstart(session):
    """Start the shared top build at once, so that it compiles while the unit tests run.

    The test that needs it first waits on its lock. A failed build is built again by that
    test, which then reports the error.
    """
    config = session.config
    if hasattr(config, "workerinput") or not selects_top_tests(config):
        return
    from tb import runner

    log_dir = runner.slv_runner.build_root()
    log_dir.mkdir(parents=True, exist_ok=True)
    config.slv_top_build_log = log_dir / "top_build.log"
    command = ("import time; from tb.runner import build_top; started = time.monotonic(); "
               f"build_top({runner.top_build_name()!r}); "
               "print(f'top-level build ready after {time.monotonic() - started:.0f} s')")
    with open(config.slv_top_build_log, "w") as log:
        config.slv_top_build = subprocess.Popen([sys.executable, "-c", command], cwd=DV, stdout=log,
                                                stderr=subprocess.STDOUT, start_new_session=True)


def pytest_sessionfinish(session):
    build = getattr(session.config, "slv_top_build", None)
    if build is not None and build.poll() is None:
        os.killpg(build.pid, signal.SIGTERM)
        build.wait()


def pytest_terminal_summary(terminalreporter, config):
    build = getattr(config, "slv_top_build", None)
    if build is None:
        return
    lines = config.slv_top_build_log.read_text().splitlines()
    if build.returncode == 0 and lines:
        terminalreporter.write_line(lines[-1])
    elif build.returncode < 0:
        terminalreporter.write_line("top-level build stopped unfinished at the end of the session")
    else:
        terminalreporter.write_line(f"top-level build failed, see {config.slv_top_build_log}")
