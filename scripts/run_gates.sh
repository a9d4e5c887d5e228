#!/usr/bin/env bash
# ============================================================================
# run_gates.sh : reduced-build netlist, window case and reset test
# ============================================================================

# Usage: scripts/run_gates.sh [synth] [window] [reset], all three by default.
# A step run on its own uses the netlist of an earlier synth step.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

work=${GATES_WORK:-$root/build/gates}
top=${GATES_TOP:-pa_lsr_top}
case_name=${GATES_CASE:-counters_reduced}
mem_limit=${GATES_MEM_LIMIT:-8589934592}
cores=${GATES_CORES:-2}
jobs=${VERILATOR_JOBS:-2}
window_timeout=${GATES_WINDOW_TIMEOUT:-43200}
reset_timeout=${GATES_RESET_TIMEOUT:-7200}
macro_models=${GATES_MACRO_MODELS:-$root/dv/unit/ram_map/pa_macro_models.sv}
defines=+define+PA_REDUCED

steps=("$@")
[ ${#steps[@]} -gt 0 ] || steps=(synth window reset)

fail() {
  echo "gates: FAIL $*"
  exit 1
}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  fail "FLOW_HOME does not name the OpenROAD flow folder"
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
shopt -s nullglob
cell_models=("$cells"/*RVT*.v "$cells"/empty.v)
shopt -u nullglob
[ ${#cell_models[@]} -gt 1 ] || fail "no ASAP7 cell models in $cells"
[ -f "$macro_models" ] || fail "missing RAM macro models $macro_models"

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/gates/config.mk"
  WORK_HOME="$work" PA_SYNTH_TOP="$top" NUM_CORES="$cores")
results=$("${flow[@]}" print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
[ -n "$results" ] || fail "the flow does not report its results folder"
netlist=$results/1_2_yosys.v
mkdir -p "$work"

# ============================================================================
# Synthesis
# ============================================================================
# The flow's synthesis step with the settings of make synth and PA_REDUCED
# defined for the slang front end (syn/gates/config.mk).
step_synth() {
  local log=$work/synth.log
  echo "gates: synthesizing $top with PA_REDUCED into $results"
  "${flow[@]}" clean_synth > "$log" 2>&1
  /usr/bin/time -o "$work/synth.time" -f "%e %M" \
    prlimit --as="$mem_limit" "${flow[@]}" synth >> "$log" 2>&1 ||
    { grep -E "ERROR|Error" "$log" | head -20; fail "synthesis of $top, see $log"; }
  [ -s "$netlist" ] || fail "synthesis left no netlist $netlist"
  local seconds peak
  read -r seconds peak < "$work/synth.time"
  echo "gates: synthesized in $seconds s with a peak of $((peak / 1024)) MB"
}

# Every cell of the netlist must have a model, because a missing one would
# only show as an unconnected instance in some simulators.
check_models() {
  local missing
  missing=$(comm -23 \
    <(grep -E '^ +\\?[^ ]+ +[^ ]+ +\($' "$netlist" | awk '{ sub(/^\\/, "", $1); print $1 }' | sort -u) \
    <({ grep -ohE '^ *module +\\?[^ (;]+' "$netlist" "${cell_models[@]}" "$macro_models" |
        awk '{ sub(/^\\/, "", $2); print $2 }'
      grep -ohE 'PA_(SP|RF)_MODEL\([A-Za-z0-9_]+' "$macro_models" | sed 's/.*(//'
    } | sort -u))
  [ -z "$missing" ] || fail "cells without a model: $(echo $missing)"
}

# ============================================================================
# Window case on the netlist
# ============================================================================
# The case runs in Verilator with random initial values (--x-initial unique
# and +verilator+rand+reset+2 from run_case.sh), because Icarus would take
# many hours for two frames of the window. The testbench is that of the RTL
# cases, without the bound checkers, which name RTL signals.
step_window() {
  local list=$work/window.f
  [ -s "$netlist" ] || fail "no netlist $netlist, run the synth step first"
  check_models
  {
    echo "$netlist"
    printf '%s\n' "${cell_models[@]}"
    echo "$macro_models"
    grep -v '^-f ' dv/top/top.f
  } > "$list"
  echo "gates: case $case_name on the netlist"
  PA_TOP_FILELIST=$list PA_TOP_BUILD=$work/window PA_TOP_DEFINES=$defines PA_COVERAGE=0 \
    PA_TOP_BUILD_JOBS=$jobs PA_TOP_TIMEOUT=$window_timeout \
    dv/top/run_case.sh "$case_name" || fail "case $case_name on the netlist"
}

# ============================================================================
# Reset test from X
# ============================================================================
# Icarus starts every flop and RAM bit at X.
step_reset() {
  local dir=$work/reset
  [ -s "$netlist" ] || fail "no netlist $netlist, run the synth step first"
  command -v iverilog > /dev/null || fail "missing tool iverilog"
  check_models
  mkdir -p "$dir"
  echo "gates: reset test of the netlist in Icarus"
  iverilog -g2012 -o "$dir/tb.vvp" -s tb_gates_reset \
    dv/gates/pa_gates_axi.sv dv/gates/tb_gates_reset.sv \
    "$netlist" "${cell_models[@]}" "$macro_models" > "$dir/build.log" 2>&1 ||
    { grep -v "sorry: ifnone" "$dir/build.log" | head -20; fail "Icarus build, see $dir/build.log"; }
  local start=$SECONDS status=0
  timeout "$reset_timeout" vvp -n "$dir/tb.vvp" > "$dir/sim.log" 2>&1 || status=$?
  grep -E "^reset test|^ERROR|^RESET" "$dir/sim.log" | head -60
  echo "gates: reset test ran $((SECONDS - start)) s"
  [ "$status" -ne 124 ] || fail "reset test timed out after $reset_timeout s"
  grep -q "^RESET PASS" "$dir/sim.log" || fail "reset test, see $dir/sim.log"
}

for step in "${steps[@]}"; do
  case $step in
    synth | window | reset) "step_$step" ;;
    *) fail "unknown step $step" ;;
  esac
done
echo "gates: PASS ${steps[*]}"
