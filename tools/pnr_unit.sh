#!/usr/bin/env bash
# usage: tools/pnr_unit.sh UNIT OUTPUT_DIR, with the settings that tools/pnr.mk exports
set -u -o pipefail

unit=$1
output=$(realpath -m "$2")
root=$(pwd)

synth_dir=$output/synth
flow_dir=$output/flow
eq_dir=$output/eq
results=$flow_dir/results/asap7/dmt/base
reports=$flow_dir/reports/asap7/dmt/base
figures=$output/figures.txt

rm -rf "$output"
mkdir -p "$synth_dir" "$flow_dir" "$eq_dir/in"
: > "$figures"

# module, assumed clock latencies and parameters of the unit
read -r -a row < <(awk -v unit="$unit" '$1 == unit' "$PNR_UNIT_TABLE")
if [ ${#row[@]} -lt 4 ] || ! [[ ${row[2]} =~ ^[0-9]+$ ]] || ! [[ ${row[3]} =~ ^[0-9]+$ ]]; then
  echo "pnr: $unit: no row with a module and a WC and BC latency in $PNR_UNIT_TABLE" >&2
  echo "result fail" > "$figures"
  exit 1
fi
module=${row[1]}
export DMT_CLOCK_LATENCY_WC=${row[2]}
export DMT_CLOCK_LATENCY_BC=${row[3]}
# the sign-off hook reads the nominal budgets from the source of the constraints
export DMT_SDC_FILE=$root/$PNR_SDC
parameters=()
for parameter in "${row[@]:4}"; do
  parameters+=(-G "$parameter")
done

# port budgets of the paths across units, as direction:port:delay words
budgets=()
while read -r -a budget; do
  if [ ${#budget[@]} -ne 4 ] || ! [[ ${budget[2]} =~ ^(input|output)$ ]] || ! [[ ${budget[3]} =~ ^-?[0-9]+$ ]]; then
    echo "pnr: $unit: cannot read the row '${budget[*]}' of $PNR_PORT_TABLE" >&2
    echo "result fail" > "$figures"
    exit 1
  fi
  budgets+=("${budget[2]}:${budget[1]}:${budget[3]}")
done < <(awk -v unit="$unit" '$1 == unit' "$PNR_PORT_TABLE")
export DMT_PORT_BUDGETS="${budgets[*]}"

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
  (cd "$source_dir" && measured gatesyn --top "$module" "${parameters[@]}" --threads "$PNR_JOBS" --reset rst_n --same-polarity \
    "${libs[@]}" "${dont_use[@]}" \
    --sdc "$root/$PNR_SDC" \
    --stages "$eq_dir/in/stages" \
    --stat "$synth_dir/$module.stat" \
    -o "$synth_dir/$module.v" \
    -f "$RTL_FILELIST") > "$synth_dir/synth.log" 2>&1 || return 1
  grep -h 'FLOW-04[0246]' "$synth_dir/synth.log"
  return 0
}

reference() {
  (cd "$source_dir" && measured gatesyn ref --top "$module" "${parameters[@]}" "${libs[@]}" --threads "$PNR_JOBS" \
    --findings "$eq_dir/in/ref.found" \
    -o "$eq_dir/in/ref.v" \
    -f "$RTL_FILELIST") > "$eq_dir/ref.log" 2>&1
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
    --figures "$figures" --assumed-latency-wc "$DMT_CLOCK_LATENCY_WC" \
    --assumed-latency-bc "$DMT_CLOCK_LATENCY_BC" --latency-margin "$PNR_LATENCY_MARGIN"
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

# RTL of a given revision, or of the working tree
source_dir=$root
if [ -n "${PNR_RTL_REV:-}" ]; then
  source_dir=$output/source
  mkdir -p "$source_dir"
  if ! git -C "$root" archive "$PNR_RTL_REV" rtl | tar -x -C "$source_dir"; then
    echo "pnr: $unit: cannot read the RTL of revision $PNR_RTL_REV" >&2
    note result fail
    exit 1
  fi
  note rtl_commit "$(git -C "$root" log -1 --format=%h "$PNR_RTL_REV" -- rtl)"
else
  note rtl_commit "$(git -C "$root" log -1 --format=%h -- rtl)"
  if [ -n "$(git -C "$root" status --porcelain -- rtl)" ]; then
    note rtl_tree modified
  fi
fi
note clock_latency_assumed_wc "$DMT_CLOCK_LATENCY_WC"
note clock_latency_assumed_bc "$DMT_CLOCK_LATENCY_BC"
note port_budgets "${#budgets[@]}"

status=0
# every budget must name a port of the netlist
missing_ports() {
  local budget port
  for budget in "${budgets[@]}"; do
    port=${budget#*:}
    port=${port%%:*}
    port=${port%%\[*}
    if ! grep -Eq "^[[:space:]]*(input|output)[[:space:]]+(\[[^]]*\][[:space:]]*)?$port[[:space:]]*;" "$synth_dir/$module.v"; then
      echo "pnr: $unit: the budget port $port is not a port of $module" >&2
      return 1
    fi
  done
  return 0
}

if ! step synth synthesize; then
  echo "pnr: $unit: synthesis failed, see $synth_dir/synth.log" >&2
  note result fail
  exit 1
fi
if ! missing_ports; then
  note result fail
  exit 1
fi
note synth_cells "$(awk '/ cells$/ {print $1; exit}' "$synth_dir/$module.stat")"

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

# The stage databases take up to 3 GB a unit, more than a disk holds for all
# units, so only the final results stay unless PNR_KEEP_STAGES is 1.
if [ "${PNR_KEEP_STAGES:-0}" != 1 ]; then
  rm -f "$results"/[1-5]_*.odb "$results"/[1-5]_*.v "$results/6_1_fill.odb" "$results/6_1_merged.gds"
  rm -rf "$eq_dir/in"
fi

note peak_memory_mb "$(awk '/^[0-9]+$/ && $1 > peak {peak = $1} END {printf "%d", peak / 1024}' "$memory_log")"

if [ $status -eq 0 ]; then
  note result pass
else
  note result fail
fi
exit $status
