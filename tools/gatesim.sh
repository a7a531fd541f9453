#!/usr/bin/env bash
# usage: tools/gatesim.sh NETLIST|rtl OUT_DIR THREADS [reset] [replay] [replay-symbol] [replay-irc] [short] [symbol]
set -u

design=$1
out_dir=$(realpath -m "$2")
threads=$3
shift 3
steps=("$@")
if [ ${#steps[@]} -eq 0 ]; then
  steps=(reset replay replay-symbol replay-irc short symbol)
fi
repo=$(cd "$(dirname "$0")/.." && pwd)
stdcell=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
status=0

mkdir -p "$out_dir"
cd "$repo"

# sources: the RTL, or the netlist on the kit's cell models; the macros' own models in both
sources=$out_dir/sources.f
if [ "$design" = rtl ]; then
  echo "-F $repo/rtl/slv_top.f" > "$sources"
  {
    git rev-parse HEAD
    git --no-optional-locks status --short rtl
  } > "$out_dir/source.txt" 2>&1
else
  netlist=$(realpath "$design")
  if [ ! -f "$netlist" ]; then
    echo "gatesim: no netlist at $design"
    exit 1
  fi
  cells=("$stdcell"/asap7sc7p5t_*_RVT_*.v)
  if [ ${#cells[@]} -ne 5 ] || [ ! -f "$stdcell/empty.v" ]; then
    echo "gatesim: the cell models under $stdcell are incomplete"
    exit 1
  fi
  printf '%s\n' "${cells[@]}" "$stdcell/empty.v" "$netlist" > "$sources"
  ls -l --time-style=full-iso "$netlist" > "$out_dir/source.txt"
fi
echo "-F $repo/rtl/slv_macros.f" >> "$sources"
# the testbenches take the port widths from the design's include files
printf '%s\n' "+incdir+$repo/rtl/include" "+incdir+$repo/dv/tests/gate" >> "$sources"

# the recording of the replay step always runs on the RTL
rtl_sources=$out_dir/rtl_sources.f
printf '%s\n' "-F $repo/rtl/slv_top.f" "-F $repo/rtl/slv_macros.f" "+incdir+$repo/dv/tests/gate" > "$rtl_sources"

# the simulator runs in the output folder, where a failed test leaves its logs
cd "$out_dir"

# the cell models set 1ns/10ps, too coarse for the clock of the top-level test;
# builds run on one thread to keep their memory down
poppy_args=(--threads "$threads" --build-threads 1 --timescale-override 1ns/1ps -nospecify)

# peak memory of a run, from the kernel's count
timed() {
  local name=$1
  shift
  /usr/bin/time -f '%M' -o "$out_dir/$name.peak" "$@"
}

peak() {
  echo "peak $(tail -1 "$out_dir/$1.peak" 2>/dev/null) kB"
}

run_reset() {
  local log=$out_dir/reset.log
  local start=$SECONDS
  timed reset poppy sim "${poppy_args[@]}" --cache "$out_dir/cache" -f "$sources" \
    "$repo/dv/tests/gate/slv_gate_reset_tb.sv" --top slv_gate_reset_tb > "$log" 2>&1
  local result=$?
  echo "reset from X: exit $result, $((SECONDS - start)) s, $(peak reset)"
  grep '^reset check: ' "$log"
  if [ $result -ne 0 ] || ! grep -q '^reset check: [0-9]* cycles checked' "$log" || grep -q '^ERROR' "$log"; then
    echo "reset from X: FAIL, see $log"
    return 1
  fi
  echo "reset from X: pass"
}

# a cocotb test through VPI, which costs the netlist of slv_top more memory than
# the machine has; the optional folder records the test for the replay step
run_test() {
  local name=$1
  local test_sources=$2
  local cache=$3
  local record=${4:-}
  local label=$name${record:+_record}
  local log=$out_dir/$label.log
  local results=$out_dir/$label.xml
  local start=$SECONDS
  rm -f "$results"
  SLV_GATE_REPLAY_DIR=$record \
    COCOTB_TEST_MODULES=gate_top_tiles \
    COCOTB_TESTCASE=$name \
    COCOTB_TOPLEVEL=slv_top \
    COCOTB_RESULTS_FILE=$results \
    PYTHONPATH=$repo/dv:$repo/dv/tests/gate \
    PYGPI_PYTHON_BIN="$(cocotb-config --python-bin)" \
    GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)" \
    timed "$label" poppy sim "${poppy_args[@]}" --cache "$cache" -f "$test_sources" \
    --top slv_top -vpi "$(cocotb-config --lib-name-path vpi icarus)" \
    > "$log" 2>&1
  local result=$?
  echo "top-level test $label: exit $result, $((SECONDS - start)) s, $(peak "$label")"
  grep -E 'measured|scoreboard:|cycles [0-9]+, RE beats' "$log" | grep -v 'measured: cycle' | sed -E 's/^ *[0-9.]*ns *//; s/^INFO +test +//'
  grep 'measured: cycle' "$log" | tail -1 | sed -E 's/^ *[0-9.]*ns *//; s/^INFO +test +//'

  # a failed cocotb test still exits 0, so the verdict is read from its results
  python3 - "$results" <<'EOF'
import sys
import xml.etree.ElementTree as tree
from pathlib import Path

path = Path(sys.argv[1])
if not path.exists():
    sys.exit(f"top-level test: FAIL, no results file {path}")
cases = list(tree.parse(path).iter("testcase"))
failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
if not cases or failed:
    sys.exit(f"top-level test: FAIL, {len(cases)} run, failed {failed}")
print(f"top-level test: pass, {len(cases)} run: {[case.get('name') for case in cases]}")
EOF
  [ $? -eq 0 ] && [ $result -eq 0 ]
}

# a top-level test recorded on the RTL against the model, then its inputs
# replayed on the design without VPI and its outputs checked against the model
run_replay() {
  local step=$1
  local name=$2
  local record=$out_dir/$step
  local log=$out_dir/$step.log
  rm -rf "$record"
  if ! run_test "$name" "$rtl_sources" "$out_dir/cache_rtl" "$record"; then
    echo "$step: FAIL, the recording on the RTL did not pass"
    return 1
  fi
  local start=$SECONDS
  timed "$step" poppy sim "${poppy_args[@]}" --cache "$out_dir/cache" -f "$sources" \
    "$repo/dv/tests/gate/slv_gate_replay_tb.sv" --top slv_gate_replay_tb "+replay=$record" > "$log" 2>&1
  local result=$?
  echo "$step, $name replayed: exit $result, $((SECONDS - start)) s, $(peak "$step")"
  grep -E '^(ERROR )?replay: ' "$log"
  if [ $result -ne 0 ] || ! grep -q '^replay: .* 0 errors$' "$log" || grep -q '^ERROR' "$log"; then
    echo "$step: FAIL, see $log"
    return 1
  fi
  echo "$step: pass"
}

for step in "${steps[@]}"; do
  case $step in
    reset) run_reset || status=1 ;;
    replay) run_replay replay one_prb_short_symbol || status=1 ;;
    replay-symbol) run_replay replay-symbol one_allocation_one_symbol || status=1 ;;
    replay-irc) run_replay replay-irc two_prb_irc_short_symbol || status=1 ;;
    short) run_test one_prb_short_symbol "$sources" "$out_dir/cache" || status=1 ;;
    symbol) run_test one_allocation_one_symbol "$sources" "$out_dir/cache" || status=1 ;;
    *)
      echo "gatesim: unknown step $step"
      status=1
      ;;
  esac
done
exit $status
