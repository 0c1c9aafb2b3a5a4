#!/usr/bin/env bash
# Layout of one unit: synthesis, the stock flow on laypnr, the report check and
# the equivalence of the routed netlist with the unit's RTL.
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 synth|layout|check|eq|all lq|lb UNIT OUT_DIR" >&2
  exit 2
fi
step=$1
build=$2
unit=$3
out=$4

for var in PDK_ROOT FLOW_HOME; do
  if [ -z "${!var:-}" ]; then
    echo "pnr: $var is not set" >&2
    exit 1
  fi
done
for tool in gatesyn laypnr eqcheck; do
  command -v "$tool" >/dev/null || { echo "pnr: $tool is not on PATH" >&2; exit 1; }
done

root=$(pwd -P)
list=rtl/ldm_${build}_syn.f
sdc=syn/pnr/unit.sdc
table=syn/pnr/units.txt
[ -f "$list" ] || { echo "pnr: no synthesis list $list for build '$build'" >&2; exit 1; }

# The unit's parameters are those that the build's top gives it, from the table.
if ! awk -v build="$build" -v unit="$unit" '$1 == build && $2 == unit { found = 1 } END { exit !found }' "$table"; then
  echo "pnr: $unit is not a unit of build $build in $table" >&2
  exit 1
fi
params=$(awk -v build="$build" -v unit="$unit" \
  '$1 == build && $2 == unit { for (i = 3; i <= NF; i++) printf "%s%s", (i > 3 ? " " : ""), $i }' "$table")
param_flags=()
for setting in $params; do
  param_flags+=(-G "$setting")
done
config=$root/syn/pnr/config.mk
libs_ref=$PDK_ROOT/ihp-sg13g2/libs.ref
std_lib=$libs_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
netlist=$out/synth/$unit.v
flow=$out/flow
reports=$flow/reports/ihp-sg13g2/$unit/base
results=$flow/results/ihp-sg13g2/$unit/base
logs=$flow/logs/ihp-sg13g2/$unit/base

# SYNTHESIS
run_synth() {
  rm -rf "$out/synth"
  mkdir -p "$out/synth"
  SYNTH_STAGES=$out/synth/stages SYNTH_PARAMS="$params" tools/synth.sh "$out/synth" "$unit" "$list" "$sdc" "$libs_ref"
}

# LAYOUT
# One make call runs every stage. A failed stage leaves its log in $logs.
run_layout() {
  [ -f "$netlist" ] || { echo "pnr: no netlist $netlist" >&2; exit 1; }
  rm -rf "$flow"
  local status=0
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$flow" \
    PNR_UNIT="$unit" PNR_NETLIST="$netlist" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="${NUM_CORES:-3}" \
    finish >"$out/flow.log" 2>&1 || status=$?
  if [ "$status" -ne 0 ]; then
    tail -20 "$out/flow.log" >&2
    echo "pnr: $unit: the flow failed with status $status, see $out/flow.log" >&2
    exit "$status"
  fi
}

# REPORT CHECK
run_check() {
  python3 syn/pnr/check_reports.py "$unit" "$reports" "$results"
}

# EQUIVALENCE
# Two proofs chain the RTL to the routed netlist: the RTL against the
# synthesized netlist with the synthesis stages as hints, and that netlist
# against the routed one register by register. The checker refuses inputs in
# its own folder and paths through links, so each job runs in a real folder
# with its inputs one folder below.
prove() {
  local job=$1
  local status=0
  (cd "$(dirname "$job")" && eqcheck --config "$(basename "$job")" >eq.out 2>&1) || status=$?
  grep -h 'Verdict' "$(dirname "$job")/eq.out" || tail -5 "$(dirname "$job")/eq.out"
  return "$status"
}

run_eq() {
  local routed=$results/6_final.v
  [ -f "$routed" ] || { echo "pnr: no routed netlist $routed" >&2; exit 1; }
  [ -f "$netlist" ] || { echo "pnr: no netlist $netlist" >&2; exit 1; }
  local eq=$out/eq
  rm -rf "$eq"
  mkdir -p "$eq/rtl/in" "$eq/routed/in"

  local macros libs
  macros=$(grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' "$routed" | sort -u || true)
  libs="'$std_lib'"
  local ref_libs=(--lib "$std_lib")
  for macro in $macros; do
    local lib=$libs_ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
    libs="$libs, '$lib'"
    ref_libs+=(--lib "$lib")
  done

  # CLOCKS
  # A unit that also takes clk_free (the LB gradient port) has its own gated
  # clk and the ungated one, both from the top's single clock, so no register
  # pair crosses between real domains. eqcheck refuses several clocks unless
  # its control rule is off, and glitches on the gated clock then go unchecked
  # here; the clock gate wrapper is the only source of that clock.
  local clocks="'clk'"
  local control=""
  if grep -qE '^[[:space:]]*input[[:space:]]+clk_free;' "$netlist"; then
    clocks="'clk', 'clk_free'"
    control="control_rule: off"
  fi

  # RTL AGAINST SYNTHESIS
  gatesyn ref --top "$unit" "${param_flags[@]}" "${ref_libs[@]}" --ignore-assertions \
    -o "$eq/rtl/in/ref.v" --findings "$eq/rtl/in/ref.findings" -f "$list" \
    >"$eq/rtl/ref.log" 2>&1 || { cat "$eq/rtl/ref.log" >&2; exit 1; }
  cp "$netlist" "$eq/rtl/in/synth.v"
  cp -r "$out/synth/stages" "$eq/rtl/in/stages"
  cat >"$eq/rtl/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/synth.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: [$clocks]
$control
hints: ['in/stages']
budget_wall_s: ${EQ_WALL_S:-3600}
threads: ${NUM_CORES:-3}
report_json: 'eq.json'
log_file: 'eq.log'
JOB

  # SYNTHESIS AGAINST LAYOUT
  cp "$netlist" "$eq/routed/in/synth.v"
  cp "$routed" "$eq/routed/in/routed.v"
  cat >"$eq/routed/job.yaml" <<JOB
input_paths:
  - ['in/synth.v']
  - ['in/routed.v']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: strict
golden_x: free
clock: [$clocks]
$control
budget_wall_s: ${EQ_WALL_S:-3600}
threads: ${NUM_CORES:-3}
report_json: 'eq.json'
log_file: 'eq.log'
JOB

  local status=0
  prove "$eq/rtl/job.yaml" || status=$?
  if [ "$status" -ne 0 ]; then
    echo "pnr: $unit: RTL against synthesis ended with status $status, see $eq/rtl/eq.out" >&2
    exit 1
  fi
  prove "$eq/routed/job.yaml" || status=$?
  if [ "$status" -ne 0 ]; then
    echo "pnr: $unit: synthesis against layout ended with status $status, see $eq/routed/eq.out" >&2
    exit 1
  fi
  echo "pnr: $unit: routed netlist proved equal to its RTL"
}

case $step in
  synth) run_synth ;;
  layout) run_layout ;;
  check) run_check ;;
  eq) run_eq ;;
  all)
    start=$(date +%s)
    status=0
    run_synth
    run_layout
    (run_check) | tee "$out/check.txt" || status=1
    (run_eq) || status=1
    echo "$unit: parameters ${params:-none}" | tee -a "$out/check.txt"
    elapsed=$(( $(date +%s) - start ))
    echo "$unit: run time $(( elapsed / 60 )) min $(( elapsed % 60 )) s" | tee -a "$out/check.txt"
    exit "$status"
    ;;
  *)
    echo "pnr: unknown step '$step'" >&2
    exit 2
    ;;
esac
