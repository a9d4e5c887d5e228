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

test_command() {
  awk -v name="$1" '$1 == name { sub(/^[^ \t]+[ \t]+/, ""); print; exit }' dv/tests.list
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
# One Verilator front-end pass over the build that the catching test uses
# tells whether the mutant builds. A unit test uses its own testbench file
# list, any other test the first shipped build that lists the file.
# Returns 1 when the front end reports an error, 2 when no such build lists
# the mutated file and 3 when Verilator failed without an error message.
# The list searches read to the end, because an early exit of grep would
# fail the pipeline under pipefail.
front_end_check() {
  local dir=$1
  local file=$2
  local command=$3
  local log=$4
  (
    cd "$dir"
    list=""
    flags=()
    if [[ "$command" =~ ^make\ -s\ unit\ NAME=([A-Za-z0-9_]+)$ ]]; then
      name=${BASH_REMATCH[1]}
      list=dv/unit/$name/tb.f
      top=tb_$name
      if [ -f "dv/unit/$name/top.txt" ]; then
        top=$(tr -d ' \n' < "dv/unit/$name/top.txt")
      fi
      flags+=(--timing)
      [ -f "$list" ] && expand_list "$list" | grep -xF "$file" > /dev/null || exit 2
    else
      for entry in $(make -s print-builds); do
        IFS=: read -r candidate top params <<< "$entry"
        if [ -f "$candidate" ] && expand_list "$candidate" | grep -xF "$file" > /dev/null; then
          list=$candidate
          for p in ${params//+/ }; do flags+=("-G$p"); done
          break
        fi
      done
      [ -n "$list" ] || exit 2
    fi
    if ! verilator --lint-only -Wno-fatal -Wno-lint -Wno-style "${flags[@]}" \
      -f "$list" --top-module "$top" > "$log" 2>&1; then
      grep -q "%Error" "$log" && exit 1
      exit 3
    fi
  )
}

# ============================================================================
# Runs
# ============================================================================
# The baseline runs in this tree, so it reuses the models that make test
# has built and repeats only the simulation.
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
  timeout "$timeout_seconds" bash -c "$command" > "$base.log" 2>&1 < /dev/null || status=$?
  case "$status" in
    0) echo "pass" > "$base.result" ;;
    124) echo "timed out after $timeout_seconds s" > "$base.result" ;;
    *) echo "fail" > "$base.result" ;;
  esac
}

run_mutant() {
  local id=$1
  local dir=$out/$id
  local file=${row_file[$id]}
  local start=$SECONDS
  local result
  copy_tree "$dir"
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
  local status=0
  front_end_check "$dir" "$file" "$command" "$root/$out/$id.front_end.log" || status=$?
  case "$status" in
    0) ;;
    1) echo "no-build"; return ;;
    2) echo "file not in the build of ${row_test[$id]}"; return ;;
    *) echo "front end failed without an error, log $out/$id.front_end.log"; return ;;
  esac

  # A failed model build or a wall-clock timeout is no kill. The cycle
  # watchdog of a testbench ends the simulation with a failure, which is.
  status=0
  (cd "$dir" && timeout "$timeout_seconds" bash -c "$command") > "$out/$id.log" 2>&1 < /dev/null \
    || status=$?
  if [ "$status" -eq 0 ]; then
    echo "survived"
  elif [ "$status" -eq 124 ]; then
    echo "timed out after $timeout_seconds s"
  elif grep -qE "^unit [A-Za-z0-9_]+: build failed|: FAIL build, see" "$out/$id.log"; then
    echo "no-build"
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
      printf 'NO-BUILD  %s %-32s %4d s  log %s\n' "$id" "$where" "$seconds" "$out/$id.front_end.log"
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
