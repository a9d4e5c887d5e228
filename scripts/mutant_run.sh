#!/usr/bin/env bash
# ============================================================================
# mutant_run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: scripts/mutant_run.sh [TABLE] [ID...]
set -euo pipefail

table=${1:-dv/mutants.tsv}
shift || true
root=$(pwd)
out=build/mutants
jobs=${JOBS:-$(nproc)}
timeout_seconds=${MUTANT_TIMEOUT:-1800}
export PA_TOP_BUILD_JOBS=${PA_TOP_BUILD_JOBS:-${VERILATOR_JOBS:-2}}

if [ ! -f "$table" ]; then
  echo "mutant_run: $table is missing"
  exit 1
fi
mkdir -p "$out"

declare -a ids=()
declare -A row_file=() row_line=() row_old=() row_new=() row_test=() row_waiver=()
while IFS=$'\t' read -r id file line old new test waiver; do
  [ "$id" = "id" ] && continue
  [ -z "$id" ] && continue
  if [ $# -gt 0 ] && [[ ! " $* " =~ " $id " ]]; then
    continue
  fi
  ids+=("$id")
  row_file[$id]=$file
  row_line[$id]=$line
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_waiver[$id]=${waiver:-}
done < "$table"

for id in "$@"; do
  if [ -z "${row_file[$id]+set}" ]; then
    echo "mutant_run: $id is not in $table"
    exit 1
  fi
done
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutant_run: no mutants in $table"
  exit 1
fi

# The command of a test as make test runs it, without the runner's after=
# field and without the prebuilt top model, which a copy does not have.
test_command() {
  awk -v name="$1" '$1 == name {
      sub(/^[^ \t]+[ \t]+/, ""); sub(/^after=[^ \t]+[ \t]+/, ""); sub(/PA_TOP_PREBUILT=1[ \t]+/, "")
      print; exit }' dv/tests.list
}

copy_tree() {
  local target=$1
  rm -rf "$target"
  mkdir -p "$target"
  if git rev-parse --is-inside-work-tree > /dev/null 2>&1; then
    git ls-files -z -co --exclude-standard | tar --null -cf - -T - | tar -xf - -C "$target"
  else
    tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$target"
  fi
}

expand_list() {
  local list=$1
  while read -r entry rest; do
    case "$entry" in
      -f) expand_list "$rest" ;;
      "" | "#"* | //* | +* | -*) ;;
      *) echo "$entry" ;;
    esac
  done < "$list"
}

# ============================================================================
# Build check
# ============================================================================
# The mutated file must be in the build of the catching test: the unit
# testbench file list for a unit test, the top-level list for any other.
# Whether the mutant builds is read from the test's own build, where a
# Verilator error means no-build. The list searches read to the end,
# because an early exit of grep would fail the pipeline under pipefail.
in_test_build() {
  local dir=$1
  local file=$2
  local command=$3
  (
    cd "$dir"
    if [[ "$command" =~ ^make\ -s\ unit\ NAME=([A-Za-z0-9_]+)$ ]]; then
      list=dv/unit/${BASH_REMATCH[1]}/tb.f
    else
      list=dv/top/top.f
    fi
    [ -f "$list" ] && expand_list "$list" | grep -xF "$file" > /dev/null
  )
}

# ============================================================================
# Runs
# ============================================================================
# A pass of the test in the last make test of this tree stands as the
# baseline when no source has changed since. Otherwise the baseline runs
# here, reusing the models that make test has built.
passed_since_change() {
  local status_file=build/test/$1/status
  local status rest
  [ -f "$status_file" ] || return 1
  read -r status rest < "$status_file"
  [ "$status" = 0 ] || return 1
  [ -z "$(find rtl dv scripts Makefile -type f -newer "$status_file" \
    -not -path '*/__pycache__/*' -print -quit 2> /dev/null)" ]
}

run_baseline() {
  local test=$1
  local base=$out/base-$test
  local command
  local status=0
  command=$(test_command "$test")
  if [ -z "$command" ]; then
    echo "no-test" > "$base.result"
    return
  fi
  if passed_since_change "$test"; then
    echo "pass" > "$base.result"
    echo "passed in make test, no source changed since" > "$base.log"
    return
  fi
  if [[ "$command" == *run_case.sh* ]]; then
    command="dv/top/run_case.sh --build && $command"
  fi
  timeout "$timeout_seconds" bash -c "$command" > "$base.log" 2>&1 < /dev/null || status=$?
  case "$status" in
    0) echo "pass" > "$base.result" ;;
    124) echo "timed out after $timeout_seconds s" > "$base.result" ;;
    *) echo "fail" > "$base.result" ;;
  esac
}

# Reference-model inputs that a unit test generated in this tree (its cases
# folder) go into the copy, where the generator keeps them if their stamps
# still match, so a mutant does not repeat the model run.
seed_inputs() {
  local dir=$1
  local name=${2#unit-}
  if [ -d "build/unit/$name/cases" ]; then
    mkdir -p "$dir/build/unit/$name"
    cp -r "build/unit/$name/cases" "$dir/build/unit/$name/"
  fi
}

run_mutant() {
  local id=$1
  local dir=$out/$id
  local file=${row_file[$id]}
  local start=$SECONDS
  local result
  copy_tree "$dir"
  seed_inputs "$dir" "${row_test[$id]}"
  result=$(mutate_and_run "$id" "$dir" "$file")
  echo "$result" > "$dir.result"
  echo "$((SECONDS - start))" > "$dir.seconds"
  case "$result" in
    killed | no-build | gone) rm -rf "$dir" ;;
  esac
}

mutate_and_run() {
  local id=$1
  local dir=$2
  local file=$3

  # Apply at the recorded line, or at the one line that still holds the text.
  local line
  line=$(OLD="${row_old[$id]}" LINE="${row_line[$id]}" perl -ne '
    chomp; s/^\s+//; s/\s+$//;
    if ($_ eq $ENV{OLD}) { push @hits, $.; }
    END {
      if (grep { $_ == $ENV{LINE} } @hits) { print $ENV{LINE}; }
      elsif (@hits == 1) { print $hits[0]; }
    }' "$dir/$file" 2> /dev/null || true)
  if [ -z "$line" ]; then
    echo "gone"
    return
  fi
  NEW="${row_new[$id]}" LINE=$line perl -i -pe '
    if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/; }' "$dir/$file"
  if cmp -s "$file" "$dir/$file"; then
    echo "gone"
    return
  fi

  local command
  command=$(test_command "${row_test[$id]}")
  if [ -z "$command" ]; then
    echo "no-test"
    return
  fi
  if ! in_test_build "$dir" "$file" "$command"; then
    echo "file not in the build of ${row_test[$id]}"
    return
  fi

  # A failed model build or a wall-clock timeout is no kill. The cycle
  # watchdog of a testbench ends the simulation with a failure, which is.
  # A build that stops on a Verilator error is a mutant that does not
  # build, and any other build failure is an error of the run.
  local status=0
  local build_log=""
  (cd "$dir" && timeout "$timeout_seconds" bash -c "$command") > "$out/$id.log" 2>&1 < /dev/null \
    || status=$?
  if grep -qE "^unit [A-Za-z0-9_]+: build failed" "$out/$id.log"; then
    build_log=$dir/build/unit/${row_test[$id]#unit-}/build.log
  elif grep -qE ": FAIL build, see" "$out/$id.log"; then
    build_log=$dir/build/top/build.log
  fi
  if [ "$status" -eq 0 ]; then
    echo "survived"
  elif [ "$status" -eq 124 ]; then
    echo "timed out after $timeout_seconds s"
  elif [ -n "$build_log" ]; then
    if grep -q "%Error" "$build_log" 2> /dev/null; then
      cp "$build_log" "$out/$id.build.log"
      echo "no-build"
    else
      echo "model build failed without a Verilator error, log $out/$id.log"
    fi
  else
    echo "killed"
  fi
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
}

# Mutants whose test took longest in the last make test start first.
test_seconds() {
  awk -F'\t' -v name="$1" '$1 == name { print $3; found = 1 } END { if (!found) print 0 }' \
    build/test/times.tsv 2> /dev/null || echo 0
}

declare -A baseline_tests=()
for id in "${ids[@]}"; do
  baseline_tests[${row_test[$id]}]=1
done
mapfile -t ordered < <(
  for id in "${ids[@]}"; do
    printf '%s\t%s\n' "$(test_seconds "${row_test[$id]}")" "$id"
  done | sort -t $'\t' -k1,1nr -k2,2 | cut -f2
)

start=$SECONDS
for test in "${!baseline_tests[@]}"; do
  throttle
  run_baseline "$test" &
done
for id in "${ordered[@]}"; do
  throttle
  run_mutant "$id" &
done
wait || true

# ============================================================================
# Report
# ============================================================================
failures=0
for test in "${!baseline_tests[@]}"; do
  result=$(cat "$out/base-$test.result" 2> /dev/null || echo "missing")
  if [ "$result" != "pass" ]; then
    echo "BASELINE $test: $result, log $out/base-$test.log"
    failures=$((failures + 1))
  fi
done

killed=0
survived=0
waived=0
not_built=0
gone=0
for id in "${ids[@]}"; do
  result=$(cat "$out/$id.result" 2> /dev/null || echo "missing")
  seconds=$(cat "$out/$id.seconds" 2> /dev/null || echo 0)
  where="${row_file[$id]}:${row_line[$id]}"
  case "$result" in
    killed)
      killed=$((killed + 1))
      printf 'KILLED    %s %-32s %4d s  %s\n' "$id" "$where" "$seconds" "${row_test[$id]}"
      ;;
    survived)
      if [ -n "${row_waiver[$id]}" ]; then
        waived=$((waived + 1))
        printf 'WAIVED    %s %-32s %4d s  %s: %s\n' "$id" "$where" "$seconds" "${row_test[$id]}" \
          "${row_waiver[$id]}"
      else
        survived=$((survived + 1))
        printf 'SURVIVED  %s %-32s %4d s  %s, log %s\n' "$id" "$where" "$seconds" "${row_test[$id]}" \
          "$out/$id.log"
      fi
      ;;
    no-build)
      not_built=$((not_built + 1))
      printf 'NO-BUILD  %s %-32s %4d s  log %s\n' "$id" "$where" "$seconds" "$out/$id.build.log"
      ;;
    gone)
      gone=$((gone + 1))
      printf 'GONE      %s %-32s no line holds the old text\n' "$id" "$where"
      ;;
    *)
      failures=$((failures + 1))
      printf 'ERROR     %s %-32s %4d s  %s\n' "$id" "$where" "$seconds" "$result"
      ;;
  esac
done

echo "mutants: $killed killed, $survived survived, $waived waived, $not_built not built, $gone gone" \
  "in $((SECONDS - start)) s on $jobs jobs"
[ "$failures" -eq 0 ] && [ "$survived" -eq 0 ]
