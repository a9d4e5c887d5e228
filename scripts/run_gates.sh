#!/usr/bin/env bash
# ============================================================================
# run_gates.sh : reduced-build netlist, window case and reset test
# ============================================================================

# Usage: scripts/run_gates.sh [synth] [window] [reset], all three by default.
# A step run on its own uses the netlist of an earlier synth step, or the one
# named by GATES_NETLIST.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

work=${GATES_WORK:-$root/build/gates}
top=${GATES_TOP:-pa_lsr_top}
case_name=${GATES_CASE:-counters_gates}
mem_limit=${GATES_MEM_LIMIT:-8589934592}
cores=${GATES_CORES:-2}
jobs=${VERILATOR_JOBS:-2}
window_timeout=${GATES_WINDOW_TIMEOUT:-43200}
# The unit libraries hold about 1.4 kB of generated C++ per cell. gcc takes
# about 1.8 times as long at -O1 as at -O0, and clang++ (GATES_LIBRARY_CXX)
# about two thirds of the gcc time at -O0 in half the memory. Make does not
# see a change of either setting, so it needs an empty hier/lib folder.
library_opt=${GATES_LIBRARY_OPT:--O0}
library_cxx=${GATES_LIBRARY_CXX:-c++}
reset_timeout=${GATES_RESET_TIMEOUT:-7200}
macro_models=${GATES_MACRO_MODELS:-$root/dv/unit/ram_map/pa_macro_models.sv}
defines=+define+PA_REDUCED
mem_cap_kb=$((mem_limit / 1024))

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
# The window case replaces the platform's flop models by syn/gates/pa_gates_dff.v
window_models=("$root/syn/gates/pa_gates_dff.v")
for model in "${cell_models[@]}"; do
  [[ $model == *_SEQ_* ]] || window_models+=("$model")
done
models=("${cell_models[@]}")
[ -f "$macro_models" ] || fail "missing RAM macro models $macro_models"

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/gates/config.mk"
  WORK_HOME="$work" PA_SYNTH_TOP="$top" NUM_CORES="$cores")
results=$("${flow[@]}" print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
[ -n "$results" ] || fail "the flow does not report its results folder"
netlist=${GATES_NETLIST:-$results/1_2_yosys.v}
mkdir -p "$work"

# ============================================================================
# Memory guard
# ============================================================================
# A gate-level build of the full netlist outgrows the machine, and the OOM
# killer would then pick any process of the host. The command therefore runs
# in a session of its own with every process capped at GATES_MEM_LIMIT of
# address space, and the summed resident memory of the session is sampled
# every two seconds. The session is stopped once the sum passes the same
# limit, so that two parallel jobs cannot exceed it together. The peak sum in
# kB is written to the file named first.
run_capped() {
  local peak_file=$1
  shift
  setsid prlimit --as="$mem_limit" "$@" &
  local session=$! peak=0 total status=0
  while kill -0 "$session" 2> /dev/null; do
    total=$(ps -s "$session" -o rss= | awk '{ sum += $1 } END { print sum + 0 }')
    [ "$total" -le "$peak" ] || peak=$total
    if [ "$total" -gt "$mem_cap_kb" ]; then
      echo "gates: stopping session $session at $((total / 1024)) MB resident"
      kill -- -"$session" 2> /dev/null || true
    fi
    echo "$peak" > "$peak_file"
    sleep 2
  done
  wait "$session" || status=$?
  echo "$peak" > "$peak_file"
  return "$status"
}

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
    <({ grep -ohE '^ *module +\\?[^ (;]+' "$netlist" "${models[@]}" "$macro_models" |
        awk '{ sub(/^\\/, "", $2); print $2 }'
      grep -ohE 'PA_(SP|RF)_MODEL\([A-Za-z0-9_]+' "$macro_models" | sed 's/.*(//'
    } | sort -u))
  [ -z "$missing" ] || fail "cells without a model: $(echo $missing)"
}

# ============================================================================
# Window case on the netlist
# ============================================================================
# The case runs in Verilator with random initial values (--x-initial unique
# and +verilator+rand+reset+2 from run_case.sh) and the testbench of the RTL
# cases, without the bound checkers, which name RTL signals. The default
# case, counters_gates, is one frame of a 256 x 32 window with the counter,
# interrupt and debug checks on. The netlist model runs about 2 core clocks
# per second.
#
# A flat Verilation of the whole netlist does not fit in memory, and neither
# does --hierarchical, because every block run of it parses the whole file
# list again. The netlist is therefore Verilated hierarchically by hand, every
# unit module into a library of its own (--lib-create) that parses only its
# own module and the wrappers of its child units. A module that synthesis
# merged serves every instance of it. scripts/gates_hier.py first copies the
# netlist with plain module and port names, one file per module, because the
# wrappers do not parse escaped names, and writes the make rules of the
# libraries. The top-level model then takes the top module, the wrappers and
# the libraries, and the case runs on it.
# The window case's flop model is compared in Icarus with the platform's
# model over random data that moves away from the clock edge.
check_flop_model() {
  local dir=$work/flop
  mkdir -p "$dir"
  command -v iverilog > /dev/null || fail "missing tool iverilog"
  sed 's/^module DFFHQx4_ASAP7_75t_R/module pa_gates_dff_model/' syn/gates/pa_gates_dff.v > "$dir/model.v"
  iverilog -g2012 -gspecify -o "$dir/flop.vvp" -s tb_gates_dff dv/gates/tb_gates_dff.sv "$dir/model.v" \
    "$cells"/*_SEQ_RVT*.v > "$dir/flop.log" 2>&1 &&
    vvp -n "$dir/flop.vvp" >> "$dir/flop.log" 2>&1 ||
    fail "flop model check, see $dir/flop.log"
  grep -E "^DFF" "$dir/flop.log" | tail -1
  grep -q "^DFF PASS" "$dir/flop.log" || fail "flop model differs from the platform's, see $dir/flop.log"
}

step_window() {
  local list=$work/window.f hier=$work/hier build=$work/window
  local block_flags=(--timing --assert -Wno-fatal --x-assign unique --x-initial unique
    --timescale 1ps/1ps "$defines")
  local seconds peak sum
  [ -s "$netlist" ] || fail "no netlist $netlist, run the synth step first"
  models=("${window_models[@]}")
  check_models
  check_flop_model
  /usr/bin/python3 scripts/gates_hier.py --top "$top" "$netlist" "$hier" > "$work/hier.log" 2>&1 ||
    { cat "$work/hier.log"; fail "renamed netlist copy, see $work/hier.log"; }
  cat "$work/hier.log"

  # Unit libraries
  echo "gates: building the unit libraries in $hier/lib"
  run_capped "$work/window_lib.peak" /usr/bin/time -o "$work/window_lib.time" -f "%e %M" \
    make --no-print-directory -f "$hier/blocks.mk" -j "$jobs" \
    BLOCK_FLAGS="${block_flags[*]}" SUPPORT_FILES="${window_models[*]} $macro_models" \
    COMPILE_FLAGS="OPT_FAST=$library_opt OPT_SLOW=-O0 CXX=$library_cxx" \
    > "$work/window_lib.log" 2>&1 ||
    { tail -30 "$work/window_lib.log"; fail "unit libraries, see $work/window_lib.log"; }
  read -r seconds peak < "$work/window_lib.time"
  sum=$(cat "$work/window_lib.peak")
  echo "gates: libraries built in $seconds s, largest process $((peak / 1024)) MB," \
    "session peak $((sum / 1024)) MB"

  # Top-level model
  # The cell models set a time scale of 1ns/10ps that holds for every file
  # after them, so they come last. The testbench would otherwise count its
  # delays in ns and report every time 1,000 times too large.
  {
    grep -v '^-f ' dv/top/top.f
    cat "$hier/top.f"
    echo "$macro_models"
    printf '%s\n' "${window_models[@]}"
  } > "$list"
  local case_env=(PA_TOP_FILELIST="$list" PA_TOP_BUILD="$build" PA_TOP_DEFINES="$defines"
    PA_COVERAGE=0 PA_TOP_BUILD_JOBS="$jobs" PA_TOP_TIMEOUT="$window_timeout")
  echo "gates: building the top-level model in $build"
  mkdir -p "$build"
  run_capped "$work/window_build.peak" /usr/bin/time -o "$work/window_build.time" -f "%e %M" \
    env "${case_env[@]}" dv/top/run_case.sh --build ||
    { tail -20 "$build/build.log"; fail "top-level model build, see $build/build.log"; }
  read -r seconds peak < "$work/window_build.time"
  sum=$(cat "$work/window_build.peak")
  echo "gates: top level built in $seconds s, largest process $((peak / 1024)) MB," \
    "session peak $((sum / 1024)) MB"

  # Case
  local status=0
  echo "gates: case $case_name on the netlist"
  run_capped "$work/window_case.peak" /usr/bin/time -o "$work/window_case.time" -f "%e %M" \
    env "${case_env[@]}" PA_TOP_PREBUILT=1 dv/top/run_case.sh "$case_name" || status=$?
  read -r seconds peak < <(tail -1 "$work/window_case.time")
  echo "gates: case ran in $seconds s with a peak of $((peak / 1024)) MB"
  compare_reads "$build/out/$case_name"
  [ "$status" -eq 0 ] || fail "case $case_name on the netlist"
}

# The read logs of the RTL run of the case (make test, or GATES_RTL_OUT)
# and of the netlist run hold every accepted read with its time, and their
# first difference is the first clock at which the two models part.
compare_reads() {
  local netlist_out=$1 rtl_out=${GATES_RTL_OUT:-$root/build/top_reduced/out/$case_name}
  local eye line result rtl_log netlist_log
  for eye in 0 1; do
    if [ ! -s "$rtl_out/eye${eye}_reads.txt" ] || [ ! -s "$netlist_out/eye${eye}_reads.txt" ]; then
      echo "gates: no read logs of eye $eye in $rtl_out and $netlist_out to compare"
      continue
    fi
    rtl_log=$rtl_out/eye${eye}_reads.txt
    netlist_log=$netlist_out/eye${eye}_reads.txt
    result=$(cmp "$rtl_log" "$netlist_log" 2>&1) && {
      echo "gates: eye $eye reads equal to the RTL run ($(wc -l < "$netlist_log") reads)"
      continue
    }
    line=$(sed -n 's/.* line \([0-9]*\).*/\1/p' <<< "$result")
    if [[ "$result" == *EOF* ]]; then
      echo "gates: eye $eye reads equal to the RTL run for $line reads, where one log ends ($result)"
    else
      echo "gates: eye $eye read $line differs from the RTL run (time in ns, frame, line, column," \
        "ID, address, beats, running):"
      echo "  RTL     $(sed -n "${line}p" "$rtl_log")"
      echo "  netlist $(sed -n "${line}p" "$netlist_log")"
    fi
  done
}

# ============================================================================
# Reset test from X
# ============================================================================
# Icarus starts every flop and RAM bit at X. The platform's cell models cost
# Icarus about 10 kB per cell in the compiler and 3.4 kB in vvp (22 GB and
# 8 GB for the 2.2 million cells of the reduced netlist), so the netlist is
# first copied with every cell written as a UDP that scripts/gates_cells.py
# derives from the liberty functions. A UDP costs about 1.4 kB per cell in
# the compiler on top of about 1.1 GB for parsing the netlist, and 0.7 kB in
# vvp. Its table is exact for X (an output is known only if every 0/1 value
# of the unknown inputs gives the same one), and a flop clock edge that
# involves X makes the flop X, so the copy is never more optimistic than the
# netlist. Before it is used, every UDP is compared with the platform's
# model of its cell in Icarus, exhaustively over 0, 1 and X for the logic
# cells and over a random sequence for the flop. The RAM macros are those of
# dv/gates/pa_gates_macros.sv, which write X wherever an unknown enable or
# address could write, where plain if statements would skip the write.
#
# A control run with both resets withheld must end with unknown outputs,
# which shows that the checks can fail. The test then releases both resets
# from X and checks every control output in every clock from the end of the
# power-on hold. GATES_RESET_SEQUENCE selects how far it goes, at about
# 0.2 s of vvp per core clock:
#   power_on  register accesses and 256 idle clocks (about 310 core clocks)
#   full      the display timing, both shadow sets, a pose per eye and CTRL,
#             then one frame of both eyes from the responder, checked for
#             markers, black quads, the latched pose, interrupts and counters
#             (about 2,550 core clocks, the default)
#   domains   full, then each domain reset alone and a second frame (about
#             8,100 core clocks)
# GATES_RESET_PREBUILT=1 runs the tb.vvp of an earlier build step.
step_reset() {
  local dir=$work/reset seconds peak sum
  local liberty=${GATES_LIBERTY:-$FLOW_HOME/platforms/asap7/lib/NLDM/*RVT_TT*.lib*}
  local gates_macros=${GATES_RESET_MACROS:-$root/dv/gates/pa_gates_macros.sv}
  local udp=$dir/pa_gates_udp.v copy=$dir/netlist_udp.v
  local plusargs=()
  case ${GATES_RESET_SEQUENCE:-full} in
    power_on) plusargs=(+power_on_only) ;;
    full) ;;
    domains) plusargs=(+domain_resets) ;;
    *) fail "unknown reset sequence ${GATES_RESET_SEQUENCE}" ;;
  esac
  [ -s "$netlist" ] || fail "no netlist $netlist, run the synth step first"
  command -v iverilog > /dev/null || fail "missing tool iverilog"
  models=("${cell_models[@]}")
  [ -f "$gates_macros" ] || fail "missing RAM macro models $gates_macros"
  check_models
  mkdir -p "$dir"
  if [ "${GATES_RESET_PREBUILT:-0}" = 1 ]; then
    [ "$dir/tb.vvp" -nt "$netlist" ] || fail "no Icarus build in $dir newer than $netlist"
  else
    # UDP copy of the netlist
    echo "gates: writing the cells of the netlist as UDPs"
    /usr/bin/time -o "$dir/udp.time" -f "%e %M" prlimit --as="$mem_limit" \
      /usr/bin/python3 scripts/gates_cells.py --liberty "$liberty" --netlist "$netlist" \
      --udp "$udp" --check "$dir/tb_gates_cells.v" --netlist-out "$copy" > "$dir/udp.log" 2>&1 ||
      { cat "$dir/udp.log"; fail "UDP copy of the netlist, see $dir/udp.log"; }
    cat "$dir/udp.log"

    # UDPs against the platform's models
    iverilog -g2012 -gno-specify -o "$dir/cells.vvp" -s tb_gates_cells "$dir/tb_gates_cells.v" \
      "$udp" "${cell_models[@]}" > "$dir/cells.log" 2>&1 &&
      vvp -n "$dir/cells.vvp" >> "$dir/cells.log" 2>&1 ||
      { grep -v "sorry: ifnone" "$dir/cells.log" | head -20; fail "cell check, see $dir/cells.log"; }
    grep -E "^cell check|^ERROR" "$dir/cells.log" | head -20
    grep -q "^CELLS PASS" "$dir/cells.log" || fail "UDPs differ from the cell models, see $dir/cells.log"

    echo "gates: reset test of the netlist in Icarus"
    run_capped "$dir/build.peak" /usr/bin/time -o "$dir/build.time" -f "%e %M" \
      iverilog -g2012 -o "$dir/tb.vvp" -s tb_gates_reset \
      dv/gates/pa_gates_axi.sv dv/gates/tb_gates_reset.sv "$udp" "$copy" "$gates_macros" \
      > "$dir/build.log" 2>&1 ||
      {
        head -20 "$dir/build.log"
        fail "Icarus build with a session peak of $(($(cat "$dir/build.peak") / 1024)) MB" \
          "under a limit of $((mem_limit >> 20)) MB, see $dir/build.log"
      }
    read -r seconds peak < <(tail -1 "$dir/build.time")
    sum=$(cat "$dir/build.peak")
    echo "gates: Icarus build took $seconds s, largest process $((peak / 1024)) MB," \
      "session peak $((sum / 1024)) MB"
  fi

  # Control run
  local start=$SECONDS status=0
  run_capped "$dir/control.peak" timeout "$reset_timeout" \
    stdbuf -oL vvp -n "$dir/tb.vvp" +withhold_reset > "$dir/control.log" 2>&1 || status=$?
  grep -E "^RESET" "$dir/control.log" | head -20
  echo "gates: control run ran $((SECONDS - start)) s with a session peak of" \
    "$(($(cat "$dir/control.peak") / 1024)) MB"
  [ "$status" -ne 124 ] || fail "control run timed out after $reset_timeout s"
  grep -q "^RESET OUTPUT .* FAIL" "$dir/control.log" && grep -q "^RESET FAIL" "$dir/control.log" ||
    fail "no unknown output with the resets withheld, see $dir/control.log"

  # Reset test
  start=$SECONDS
  status=0
  run_capped "$dir/sim.peak" timeout "$reset_timeout" stdbuf -oL vvp -n "$dir/tb.vvp" \
    "${plusargs[@]}" > "$dir/sim.log" 2>&1 || status=$?
  grep -E "^reset test: [^c]|^ERROR|^RESET" "$dir/sim.log" | head -60
  echo "gates: reset test ran $((SECONDS - start)) s with a session peak of" \
    "$(($(cat "$dir/sim.peak") / 1024)) MB"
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
