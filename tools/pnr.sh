#!/usr/bin/env bash
# usage: tools/pnr.sh UNIT OUT_DIR CORES MEMORY_BITS GOAL LIB...
set -u

unit=$1
out_dir=$(realpath -m "$2")
cores=$3
memory_bits=$4
goal=$5
shift 5
libs=("$@")
repo=$(cd "$(dirname "$0")/.." && pwd)
status=0

mkdir -p "$out_dir"
rm -rf "$out_dir/synth" "$out_dir/flow" "$out_dir/eq" "$out_dir/platform"
mkdir -p "$out_dir/synth" "$out_dir/flow" "$out_dir/eq/in"
cd "$repo"

# the sources are copied first, so that synthesis and the reference read the same text
rm -rf "$out_dir/rtl"
cp -r rtl "$out_dir/rtl"
{
  git rev-parse HEAD
  git --no-optional-locks status --short rtl
} > "$out_dir/source.txt" 2>&1

# synthesis
start=$SECONDS
gatesyn tools/pnr_synth.tcl "$out_dir/synth/stages" "$unit" "$out_dir/synth" "$out_dir/rtl/slv_top.f" \
  syn/constraints.sdc "$cores" "$memory_bits" "$goal" "${libs[@]}" > "$out_dir/synth/$unit.log" 2>&1
synth_status=$?
synth_time=$((SECONDS - start))
if [ $synth_status -ne 0 ]; then
  echo "$unit: synthesis failed, see $out_dir/synth/$unit.log"
  exit 1
fi

# reference for the equivalence check, from the same sources
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$unit" "${lib_args[@]}" -o "$out_dir/eq/in/ref.v" --findings "$out_dir/eq/in/ref.findings" \
  -F "$out_dir/rtl/slv_top.f" > "$out_dir/eq/ref.log" 2>&1 || status=1

# platform copy with the corrected register-file abstract
platform_dir=$out_dir/platform/asap7
if ! python3 syn/make_platform.py --source "$FLOW_HOME/platforms/asap7" --dest "$platform_dir"; then
  echo "$unit: platform copy failed"
  exit 1
fi

# placement and routing
start=$SECONDS
make -C "$out_dir/flow" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$repo/syn/config.mk" \
  DESIGN_NAME="$unit" \
  PLATFORM_DIR="$platform_dir" \
  WORK_HOME="$out_dir/flow" \
  OPENROAD_EXE="$(command -v laypnr)" \
  SYNTH_NETLIST_FILES="$out_dir/synth/$unit.v" \
  NUM_CORES="$cores" > "$out_dir/flow.log" 2>&1
flow_status=$?
flow_time=$((SECONDS - start))
results=$(ls -d "$out_dir"/flow/results/asap7/*/base 2>/dev/null | head -n 1)
if [ $flow_status -ne 0 ] || [ ! -f "$results/6_final.v" ]; then
  echo "$unit: layout failed, see $out_dir/flow.log"
  exit 1
fi

# the databases of the steps before the last take about 20 GB on the QR engine
rm -f "$results"/[1-5]_*.odb "$results"/6_1_*.odb "$results"/6_1_merged.gds "$results"/route.guide

# equivalence of the routed netlist to the RTL
# eqcheck refuses inputs in its working folder, so they go one folder below.
start=$SECONDS
eq_dir=$out_dir/eq
cp "$results/6_final.v" "$eq_dir/in/net.v"
cp -r "$out_dir/synth/stages" "$eq_dir/in/st"

# eqcheck takes about 3 GB per thread on the largest units, so it gets at
# most two threads whatever the layout had
eq_threads=$((cores < 2 ? cores : 2))

lib_list=$(printf "'%s', " "${libs[@]}")

# a unit without a clock port is proved with no clock, because eqcheck
# refuses a clock that is not an input of the reference
clock_list="['clk']"
if ! sed -n "/^module $unit(/,/);/p" "$eq_dir/in/ref.v" | grep -qw clk; then
  clock_list="[]"
fi

cat > "$eq_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: $clock_list
hints: ['in/st']
threads: $eq_threads
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# the units of PNR_EQ_FROM_RESET are proved from the reset on, which claims
# less than a proof from any start: without it the search found no relation
# between the QR engine's registers
if [[ " ${PNR_EQ_FROM_RESET:-} " == *" $unit "* ]]; then
  printf 'reset: {rst_n: 0}\nreset_cycles: 1\n' >> "$eq_dir/job.yaml"
fi

eq_status=5
if [ $status -eq 0 ]; then
  (cd "$eq_dir" && eqcheck --config job.yaml > run.log 2>&1)
  eq_status=$?
fi
eq_time=$((SECONDS - start))
echo "$eq_status" > "$eq_dir/exit_code"
verdict=$(grep -o "Verdict: [A-Z]*[A-Z ]*[A-Z]" "$eq_dir/run.log" 2>/dev/null | tail -n 1)

printf "%s: synthesis %d s, layout %d s, equivalence %d s, eqcheck exit %d (%s)\n" \
  "$unit" "$synth_time" "$flow_time" "$eq_time" "$eq_status" "${verdict:-no verdict}" | tee "$out_dir/run.txt"
[ "$eq_status" -eq 0 ]
