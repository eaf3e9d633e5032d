#!/usr/bin/env bash
# usage: tools/pnr_unit.sh UNIT OUTPUT_DIR, with the settings that tools/pnr.mk exports
set -u -o pipefail

unit=$1
output=$(realpath -m "$2")
root=$(pwd)

# module and parameters of the unit
module=$unit
parameters=()
if [ -n "${PNR_UNIT_TABLE:-}" ]; then
  read -r -a row < <(awk -v unit="$unit" '$1 == unit' "$PNR_UNIT_TABLE")
  if [ ${#row[@]} -gt 0 ]; then
    module=${row[1]}
    for parameter in "${row[@]:2}"; do
      parameters+=(-G "$parameter")
    done
  fi
fi

synth_dir=$output/synth
flow_dir=$output/flow
eq_dir=$output/eq
results=$flow_dir/results/asap7/dmt/base
reports=$flow_dir/reports/asap7/dmt/base
figures=$output/figures.txt

rm -rf "$output"
mkdir -p "$synth_dir" "$flow_dir" "$eq_dir/in"
: > "$figures"

note() {
  echo "$1 $2" >> "$figures"
}

# peak resident memory of the largest process of each step, in kB
memory_log=$output/memory.txt
: > "$memory_log"
measured() {
  /usr/bin/time -a -o "$memory_log" -f '%M' "$@"
}

step() {
  local name=$1
  shift
  local start=$SECONDS
  echo "pnr: $unit: $name"
  "$@"
  local status=$?
  note "${name}_seconds" $((SECONDS - start))
  return $status
}

libs=()
for lib in $PNR_CELL_LIBS $PNR_MACRO_LIBS; do
  libs+=(--lib "$lib")
done
dont_use=()
for pattern in $PNR_DONT_USE; do
  dont_use+=(--dont-use "$pattern")
done

synthesize() {
  measured gatesyn --top "$module" "${parameters[@]}" --threads "$PNR_JOBS" --reset rst_n --same-polarity \
    "${libs[@]}" "${dont_use[@]}" \
    --sdc "$PNR_SDC" \
    --stages "$eq_dir/in/stages" \
    --stat "$synth_dir/$module.stat" \
    -o "$synth_dir/$module.v" \
    -f "$RTL_FILELIST" > "$synth_dir/synth.log" 2>&1 || return 1
  grep -h 'FLOW-04[0246]' "$synth_dir/synth.log"
  return 0
}

reference() {
  measured gatesyn ref --top "$module" "${parameters[@]}" "${libs[@]}" --threads "$PNR_JOBS" \
    --findings "$eq_dir/in/ref.found" \
    -o "$eq_dir/in/ref.v" \
    -f "$RTL_FILELIST" > "$eq_dir/ref.log" 2>&1
}

layout() {
  measured env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/$PNR_CONFIG" \
    DESIGN_NAME="$module" \
    DMT_UNIT="$unit" \
    WORK_HOME="$flow_dir" \
    OPENROAD_EXE="$(command -v laypnr)" \
    SYNTH_NETLIST_FILES="$synth_dir/$module.v" \
    NUM_CORES="$PNR_JOBS" > "$flow_dir/flow.log" 2>&1
}

check_layout() {
  python3 "$root/tools/pnr_check.py" --reports "$reports" --logs "$flow_dir/logs/asap7/dmt/base" \
    --figures "$figures"
}

# The equivalence checker refuses inputs in its working folder and paths
# through links, so it runs in eq/ on real copies in eq/in/.
equivalence() {
  cp "$results/6_final.v" "$eq_dir/in/routed.v" || return 1
  local liberty
  liberty=$(printf "'%s', " $PNR_CELL_LIBS $PNR_MACRO_LIBS)

  # eqcheck refuses a clock that is not a port, so a unit without registers names none
  local clock="clock: ['clk']"
  grep -q '^ *input clk;' "$eq_dir/in/routed.v" || clock=""
  cat > "$eq_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [${liberty%, }]
mode: replace
golden_x: free
coarse_cells: true
$clock
hints: ['in/stages']
budget_wall_s: $PNR_EQ_BUDGET
report_json: 'report.json'
EOF
  (cd "$eq_dir" && measured eqcheck --config job.yaml > eqcheck.log 2>&1)
  local status=$?
  tail -n 3 "$eq_dir/eqcheck.log"
  return $status
}

status=0
if step synth synthesize; then
  note synth_cells "$(awk '/ cells$/ {print $1; exit}' "$synth_dir/$module.stat")"
else
  echo "pnr: $unit: synthesis failed, see $synth_dir/synth.log" >&2
  note result fail
  exit 1
fi

if step flow layout; then
  step check check_layout || status=1
else
  echo "pnr: $unit: the layout flow failed, see $flow_dir/flow.log" >&2
  note layout fail
  status=1
fi

if [ -f "$results/6_final.v" ]; then
  if step reference reference && step equivalence equivalence; then
    note equivalence pass
  else
    echo "pnr: $unit: the routed netlist is not proved equal to the RTL, see $eq_dir" >&2
    note equivalence fail
    status=1
  fi
else
  note equivalence not_run
  status=1
fi

note peak_memory_mb "$(awk '/^[0-9]+$/ && $1 > peak {peak = $1} END {printf "%d", peak / 1024}' "$memory_log")"

if [ $status -eq 0 ]; then
  note result pass
else
  note result fail
fi
exit $status
