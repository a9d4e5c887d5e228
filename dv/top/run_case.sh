#!/usr/bin/env bash
# ============================================================================
# run_case.sh : Build, simulate and compare one top-level case
# ============================================================================

set -u

case_name=${1:?usage: run_case.sh CASE or run_case.sh --build}
model_only=0
if [ "$case_name" = --build ]; then
  model_only=1
  case_name=model
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1

python=/usr/bin/python3
build=${PA_TOP_BUILD:-build/top}
obj=$build/obj
case_file=dv/tests/cases/$case_name.case
case_dir=$build/cases/$case_name
out_dir=$build/out/$case_name
file_list=${PA_TOP_FILELIST:-dv/top/top.f}
sim_timeout=${PA_TOP_TIMEOUT:-3600}
# Each compile job of the model takes about 1 GB, and make test builds the
# full-size and the reduced model side by side, so the jobs stop at 4.
build_jobs=${PA_TOP_BUILD_JOBS:-$(($(nproc) < 4 ? $(nproc) : 4))}

fail() {
  echo "top-$case_name: FAIL $*"
  exit 1
}

for tool in verilator flock timeout "$python"; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[ -f "$file_list" ] || fail "missing $file_list"

# ----------------------------------------------------------------------------
# Case directory
# ----------------------------------------------------------------------------

mkdir -p "$build"
if [ "$model_only" = 0 ]; then
  [ -f "$case_file" ] || fail "missing $case_file"
  mkdir -p "$out_dir"
  rm -f "$out_dir"/eye*_frame*.hex "$out_dir"/eye*.txt
  # PA_TOP_CASE_READY=1 keeps a case directory built after the description and
  # the model, because a full-size case takes many minutes to build.
  if [ "${PA_TOP_CASE_READY:-0}" = 1 ]; then
    for input in "$case_file" dv/model/pa_case.py dv/model/pa_ref.py dv/model/pa_content.py; do
      [ "$case_dir/case.txt" -nt "$input" ] || fail "case directory $case_dir older than $input"
    done
    echo "case: kept $case_dir" > "$out_dir/case.log"
  else
    "$python" dv/model/pa_case.py "$case_file" "$case_dir" > "$out_dir/case.log" 2>&1 ||
      fail "case build, see $out_dir/case.log"
  fi
  seed=$(awk '$1 == "seed" { print $2 }' "$case_file")
  seed=${seed:-1}
fi

# ----------------------------------------------------------------------------
# Simulation model, shared by every case
# ----------------------------------------------------------------------------

# Bound checkers join the default file list once they exist
extra=()
if [ "$file_list" = dv/top/top.f ]; then
  if [ -f dv/checkers/pa_top_chk.f ]; then
    extra+=(-f dv/checkers/pa_top_chk.f)
  elif [ -f dv/checkers/pa_top_binds.sv ]; then
    extra+=(dv/checkers/pa_top_binds.sv)
  fi
fi

# The model carries line, branch and cover-point coverage unless
# PA_COVERAGE=0, as for the release runs.
coverage=()
if [ "${PA_COVERAGE:-1}" != 0 ]; then
  coverage=(--coverage-line --coverage-user dv/coverage/pa_coverage.vlt)
fi

# PA_TOP_DEFINES selects a build configuration, for example
# "+define+PA_REDUCED". Such a model needs a PA_TOP_BUILD folder of its own,
# because the folder is shared by every case that runs on its model.
read -r -a defines <<< "${PA_TOP_DEFINES:-}"

# PA_TOP_PREBUILT=1 runs the model already in the build folder as it is, so
# that long runs started side by side are not rebuilt under each other.
# Verilator skips identical inputs, so only a source change rebuilds. The
# lock keeps parallel cases from building into the same folder at once.
# The generated model is large, and gcc takes far longer at its default -Os
# than at -O1, so the fast objects are built at -O1. Code that runs once is
# built at -O0, because the coverage point table of an eye takes gcc many
# minutes at -O1.
if [ "${PA_TOP_PREBUILT:-0}" = 1 ]; then
  [ -x "$obj/tb_top" ] || fail "no prebuilt model in $obj"
  [ "$(cat "$obj/defines.txt" 2> /dev/null)" = "${defines[*]}" ] ||
    fail "model in $obj was not built with defines '${defines[*]}'"
else
(
  flock 9 || exit 1
  verilator --binary --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique --timescale 1ps/1ps \
    --top-module tb_top "${defines[@]}" -f "$file_list" "${extra[@]}" "${coverage[@]}" \
    --Mdir "$obj" -o tb_top -j "$build_jobs" --build-jobs "$build_jobs" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    > "$build/build.log" 2>&1 &&
    echo "${defines[*]}" > "$obj/defines.txt"
) 9> "$build/build.lock" || fail "build, see $build/build.log"
fi

if [ "$model_only" = 1 ]; then
  echo "top-model: built in $obj"
  exit 0
fi

# ----------------------------------------------------------------------------
# Run and compare
# ----------------------------------------------------------------------------

# The simulator stays in the caller's process group, so that a runner that
# times the whole case out stops the simulator too. Coverage data go to
# PA_COVERAGE_FILE, which make test sets for each test.
coverage_file=${PA_COVERAGE_FILE:-$out_dir/coverage.dat}
rm -f "$coverage_file"
sim_start=$(date +%s)
timeout --foreground "$sim_timeout" "$obj/tb_top" \
  +case_dir="$case_dir" +out_dir="$out_dir" +seed="$seed" \
  +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$coverage_file" > "$out_dir/sim.log" 2>&1
sim_status=$?
sim_seconds=$(($(date +%s) - sim_start))
[ "$sim_status" -eq 124 ] && echo "top-$case_name: simulation timed out after $sim_timeout s"
grep -q "^TB PASS" "$out_dir/sim.log" || sim_status=1

compare_start=$(date +%s)
"$python" dv/model/pa_compare.py "$case_dir" "$out_dir" > "$out_dir/compare.log" 2>&1
compare_status=$?
compare_seconds=$(($(date +%s) - compare_start))

grep "ERROR\|TB PASS\|TB FAIL" "$out_dir/sim.log" | head -20
cat "$out_dir/compare.log"

figures=$(sed -n 's/^figures: //p' "$out_dir/compare.log")
simulated=$(sed -n 's/^- Verilator: \$finish at \([^;]*\);.*/\1/p' "$out_dir/sim.log")
tree=$(git rev-parse --short HEAD 2> /dev/null || echo unknown)
[ -n "$(git status --porcelain rtl 2> /dev/null)" ] && tree="$tree with local rtl changes"
echo "top-$case_name: ${figures:-no figures}; tree $tree; simulated ${simulated:-unknown};" \
  "simulation $sim_seconds s, compare $compare_seconds s"

if [ "$sim_status" -ne 0 ] || [ "$compare_status" -ne 0 ]; then
  fail "simulation $sim_status, compare $compare_status, logs in $out_dir"
fi
echo "top-$case_name: PASS"
