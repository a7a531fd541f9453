#!/usr/bin/env python3
"""Show that every assertion of slv_flow_chk can fail: run slv_flow_tb on the clean RTL and on one-line faults."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
RTL = REPO / "rtl"
SOURCES = [
    "front/slv_dispatch.v",
    "common/slv_tile_beats.v",
    "back/slv_output.v",
    "back/slv_output_lane.v",
    "back/slv_output_port.v",
    "common/slv_ram_1r1w.v",
    "sim/fakeregfile_128x64.v",
]
SEED_FLOW = 7101

# name, file, original line text, faulty text
FAULTS = [
    ("lane_order", "front/slv_dispatch.v",
     "dsp_lane_ptr_q <= (dsp_lane_ptr_q == LAST_LANE)",
     "dsp_lane_ptr_q <= (dsp_lane_ptr_q == 2'd1)"),
    ("start_dropped", "front/slv_dispatch.v",
     "      dsp_issue_s2_q <= dsp_issue_s1_q;",
     "      dsp_issue_s2_q <= 1'b0;"),
    ("window_late", "back/slv_output.v",
     "localparam integer WIN_START_FULL = WIN_END_AGE - 1;",
     "localparam integer WIN_START_FULL = WIN_END_AGE;"),
    ("schedule_not_popped", "back/slv_output.v",
     "        out_sched_rd_ptr_q <= out_sched_rd_ptr_q + 1'b1;",
     "        out_sched_rd_ptr_q <= out_sched_rd_ptr_q;"),
    ("skid_drop", "back/slv_output_port.v",
     "        out_port_skid_valid_q <= 1'b1;",
     "        out_port_skid_valid_q <= 1'b0;"),
    ("beat_credit_twice", "front/slv_dispatch.v",
     "          + {{(BEAT_CREDIT_W - 1) {1'b0}}, out_beat_ret};",
     "          + {{(BEAT_CREDIT_W - 2) {1'b0}}, out_beat_ret, 1'b0};"),
    ("credits_ignored", "front/slv_dispatch.v",
     "assign dsp_can_issue = dsp_lane_ready & dsp_gap_ready & dsp_beat_ready & dsp_side_ready;",
     "assign dsp_can_issue = dsp_lane_ready & dsp_gap_ready;"),
    ("side_credit_ignored", "front/slv_dispatch.v",
     "assign dsp_side_ready = dsp_side_credit_q != {SIDE_CREDIT_W{1'b0}};",
     "assign dsp_side_ready = 1'b1;"),
    ("pend_not_loaded", "back/slv_output_port.v",
     "        out_port_valid_q <= out_port_skid_valid_q | out_port_pend_q;",
     "        out_port_valid_q <= out_port_skid_valid_q;"),
    ("tile_return_on_tlast", "back/slv_output_port.v",
     "assign out_tile_ret = out_port_pop & out_port_end_q;",
     "assign out_tile_ret = out_port_pop & m_llr_tlast;"),
    ("beat_return_on_read", "back/slv_output_port.v",
     "assign out_beat_ret = out_port_pop;",
     "assign out_beat_ret = out_port_re;"),
]


def checker_copy(folder):
    """The checker without its bind to slv_top, which the testbench does not contain."""
    text = (RTL / "checkers" / "slv_flow_chk.sv").read_text()
    path = folder / "slv_flow_chk.sv"
    path.write_text(text[:text.index("endmodule") + len("endmodule")] + "\n")
    return path


def assertion_names():
    text = (RTL / "checkers" / "slv_flow_chk.sv").read_text()
    return re.findall(r"^\s*(a_\w+)\s*:", text, re.M)


def build_and_run(folder, rtl_dir):
    sources = [str(rtl_dir / source) for source in SOURCES]
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O1",
               "--top-module", "slv_flow_tb", f"-I{RTL / 'include'}", "-Mdir", str(folder / "obj"), "-j", "2",
               *sources, str(checker_copy(folder)), str(REPO / "formal" / "slv_flow_tb.sv")]
    build = subprocess.run(command, capture_output=True, text=True)
    if build.returncode != 0:
        return None, build.stdout + build.stderr
    run = subprocess.run([str(folder / "obj" / "Vslv_flow_tb"), f"+verilator+seed+{SEED_FLOW}",
                          "+verilator+error+limit+1000000"], capture_output=True, text=True)
    return run.returncode, run.stdout + run.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "flow_faults"))
    parser.add_argument("faults", nargs="*", default=[fault[0] for fault in FAULTS])
    args = parser.parse_args()
    build = Path(args.build).resolve()
    names = assertion_names()
    caught = set()
    ok = True

    for name in ["clean"] + args.faults:
        folder = build / name
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        rtl_dir = RTL
        if name != "clean":
            _, path, old, new = next(fault for fault in FAULTS if fault[0] == name)
            rtl_dir = folder / "rtl"
            for source in SOURCES:
                (rtl_dir / source).parent.mkdir(parents=True, exist_ok=True)
                shutil.copy(RTL / source, rtl_dir / source)
            text = (rtl_dir / path).read_text()
            if text.count(old) != 1:
                print(f"{name:<22} fault line not found once in {path}")
                ok = False
                continue
            (rtl_dir / path).write_text(text.replace(old, new))
        returncode, log = build_and_run(folder, rtl_dir)
        (folder / "run.log").write_text(log)
        fired = sorted(set(re.findall(r"Assertion failed in \S*u_flow_chk\.(?:g_window\[\d+\]\.)?(a_\w+)", log)))
        sent = re.search(r"tiles sent: (\d+)", log)
        if returncode is None or sent is None:
            print(f"{name:<22} did not build or run to the end, see {folder / 'run.log'}")
            ok = False
            continue
        if name == "clean":
            print(f"{name:<22} {sent.group(1)} tiles sent, failed: {', '.join(fired) or 'none'}")
            ok = ok and not fired and int(sent.group(1)) > 0
        else:
            print(f"{name:<22} failed: {', '.join(fired) or 'none'}")
            ok = ok and bool(fired)
            caught.update(fired)

    never = [name for name in names if name not in caught]
    print(f"assertions never failed by a fault: {', '.join(never) or 'none'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
