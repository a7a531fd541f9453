"""Verilator runner of cocotb with the project's C++ optimization, job count and compiler cache."""

import os
import shutil

from cocotb_tools.runner import Verilator

# hot code at -O1, because -Os takes five to six times as long on the long
# evaluation functions of the lane; cold code and the library keep their defaults
CXX_OPTIMIZATION = {"OPT_FAST": "-O1"}


def build_jobs():
    """Compile jobs of one build: SLV_BUILD_JOBS, else the cores this process may run on."""
    jobs = os.environ.get("SLV_BUILD_JOBS")
    if jobs:
        return max(1, int(jobs))
    return len(os.sched_getaffinity(0))


class SlvVerilator(Verilator):
    """Builds with CXX_OPTIMIZATION and build_jobs(), through ccache when it is installed."""

    def _build_command(self):
        verilate, make = super()._build_command()
        make = list(make)
        make[make.index("-j") + 1] = str(build_jobs())
        make += [f"{name}={value}" for name, value in CXX_OPTIMIZATION.items()]
        if shutil.which("ccache"):
            make.append("OBJCACHE=ccache")
        return [verilate, make]
