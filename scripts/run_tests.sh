#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : parallel test runner over dv/tests.list
# ============================================================================
set -euo pipefail

list=${1:-dv/tests.list}
known_list=${2:-dv/known_failing.txt}
# Further lists that share the known failing list. A known failing test
# must be in one of the lists given.
other_lists=("${@:3}")
out=${TEST_OUT:-build/test}
jobs=${JOBS:-$(nproc)}
timeout_seconds=${TEST_TIMEOUT:-1800}

if [ ! -f "$list" ]; then
  echo "run_tests: $list is missing"
  exit 1
fi
mkdir -p "$out"

# ============================================================================
# Read the lists
# ============================================================================
# A line holds a name, an optional after=NAME and the command. A test with
# after=NAME starts once NAME has finished, whatever its result.
declare -a names=()
declare -A commands=()
declare -A after=()
declare -A known=()

while IFS= read -r line || [ -n "$line" ]; do
  [[ -z "${line//[[:space:]]/}" || "$line" =~ ^[[:space:]]*# ]] && continue
  name=${line%%[[:space:]]*}
  command=${line#"$name"}
  command=${command#"${command%%[![:space:]]*}"}
  if [[ "$command" =~ ^after=([^[:space:]]+)[[:space:]]+(.*)$ ]]; then
    after[$name]=${BASH_REMATCH[1]}
    command=${BASH_REMATCH[2]}
  fi
  if [ -z "$command" ]; then
    echo "run_tests: test $name has no command"
    exit 1
  fi
  if [ -n "${commands[$name]+set}" ]; then
    echo "run_tests: test $name is listed twice"
    exit 1
  fi
  names+=("$name")
  commands[$name]=$command
done < "$list"

for name in "${!after[@]}"; do
  if [ -z "${commands[${after[$name]}]+set}" ]; then
    echo "run_tests: test $name waits for ${after[$name]}, which is not in $list"
    exit 1
  fi
done

if [ -f "$known_list" ]; then
  while IFS= read -r line || [ -n "$line" ]; do
    [[ -z "${line//[[:space:]]/}" || "$line" =~ ^[[:space:]]*# ]] && continue
    name=${line%%[[:space:]]*}
    reason=${line#"$name"}
    reason=${reason#"${reason%%[![:space:]]*}"}
    if [ -z "$reason" ]; then
      echo "run_tests: known failing test $name has no reason"
      exit 1
    fi
    known[$name]=$reason
  done < "$known_list"
fi

if [ ${#names[@]} -eq 0 ]; then
  echo "run_tests: no tests in $list"
  exit 1
fi

# ============================================================================
# Start order
# ============================================================================
# Longest first, by the CPU seconds of the last run in this folder. Without
# a last run the list order stands, which is kept longest first. A test that
# is new since the last run counts as the longest.
declare -A estimate=()
if [ -f "$out/times.tsv" ]; then
  while IFS=$'\t' read -r name result seconds cpu; do
    [ -n "${commands[$name]+set}" ] && estimate[$name]=$cpu
  done < "$out/times.tsv"
fi
mapfile -t order < <(
  position=0
  for name in "${names[@]}"; do
    printf '%s\t%s\t%s\n' "${estimate[$name]:-999999}" "$position" "$name"
    position=$((position + 1))
  done | if [ ${#estimate[@]} -gt 0 ]; then sort -t $'\t' -k1,1nr -k2,2n; else cat; fi | cut -f3
)

# ============================================================================
# Run
# ============================================================================
# Each test gets its own folder, temporary folder and coverage data file, so
# that tests running side by side never share a scratch file.
run_one() {
  local name=$1
  local dir=$out/$name
  local start=$SECONDS
  local status=0
  local TIMEFORMAT='%U %S'
  local user system
  { time TMPDIR=$PWD/$dir/tmp PA_COVERAGE_FILE=$PWD/$dir/coverage.dat \
    timeout "$timeout_seconds" bash -c "${commands[$name]}" \
    > "$dir/log" 2>&1 < /dev/null || status=$?; } 2> "$dir/time"
  read -r user system < "$dir/time"
  echo "$status $((SECONDS - start)) ${user%.*} ${system%.*}" > "$dir/status"
}

for name in "${names[@]}"; do
  rm -rf "${out:?}/$name"
  mkdir -p "$out/$name/tmp"
done

# A test is ready when the test it waits for has written its status
ready() {
  local name=$1
  [ -z "${after[$name]+set}" ] || [ -f "$out/${after[$name]}/status" ]
}

wall_start=$SECONDS
declare -A started=()
left=${#order[@]}
while [ "$left" -gt 0 ]; do
  # Tests that may start now, in start order
  candidates=()
  for name in "${order[@]}"; do
    [ -n "${started[$name]+set}" ] && continue
    ready "$name" && candidates+=("$name")
  done
  running=$(jobs -rp | wc -l)
  for name in "${candidates[@]}"; do
    [ "$running" -ge "$jobs" ] && break
    started[$name]=1
    left=$((left - 1))
    running=$((running + 1))
    run_one "$name" &
  done
  [ "$left" -eq 0 ] && break
  if [ "$(jobs -rp | wc -l)" -eq 0 ]; then
    if [ ${#candidates[@]} -eq 0 ]; then
      echo "run_tests: the after= entries of $list form a loop"
      exit 1
    fi
    continue
  fi
  wait -n || true
done
wait || true
wall_seconds=$((SECONDS - wall_start))

# ============================================================================
# Report
# ============================================================================
passed=0
failed=0
known_failed=0
: > "$out/times.tsv"
for name in "${names[@]}"; do
  if [ -f "$out/$name/status" ]; then
    read -r status seconds user system < "$out/$name/status"
  else
    status=255
    seconds=0
    user=0
    system=0
  fi
  if [ "$status" -eq 124 ]; then
    note="timed out after ${timeout_seconds} s"
  else
    note="exit $status"
  fi
  if [ "$status" -eq 0 ]; then
    passed=$((passed + 1))
    result=PASS
    if [ -n "${known[$name]+set}" ]; then
      printf 'PASS   %-32s %5d s   (listed as known failing)\n' "$name" "$seconds"
    else
      printf 'PASS   %-32s %5d s\n' "$name" "$seconds"
    fi
  elif [ -n "${known[$name]+set}" ]; then
    known_failed=$((known_failed + 1))
    result=KNOWN
    printf 'KNOWN  %-32s %5d s   known failing: %s\n' "$name" "$seconds" "${known[$name]}"
  else
    failed=$((failed + 1))
    result=FAIL
    printf 'FAIL   %-32s %5d s   %s, log %s\n' "$name" "$seconds" "$note" "$out/$name/log"
  fi
  printf '%s\t%s\t%s\t%s\n' "$name" "$result" "$seconds" "$((user + system))" >> "$out/times.tsv"
done

for name in "${!known[@]}"; do
  [ -n "${commands[$name]+set}" ] && continue
  listed=0
  for other in "${other_lists[@]}"; do
    if [ -f "$other" ] && awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' "$other"; then
      listed=1
    fi
  done
  if [ "$listed" -eq 0 ]; then
    echo "run_tests: known failing test $name is not in $list${other_lists:+ or ${other_lists[*]}}"
    failed=$((failed + 1))
  fi
done

# Time table
echo
echo "Test times in seconds (elapsed and CPU), longest first:"
sort -t $'\t' -k3,3nr "$out/times.tsv" \
  | awk -F'\t' '{ printf "  %-30s %5d %5d", $1, $3, $4; if (NR % 2 == 0) printf "\n" }
      END { if (NR % 2) printf "\n" }'
awk -F'\t' -v wall="$wall_seconds" -v jobs="$jobs" \
  '{ elapsed += $3; cpu += $4 } END { printf "  total %d s elapsed, %d s CPU, %d s wall on %d jobs\n\n", elapsed, cpu, wall, jobs }' \
  "$out/times.tsv"

echo "known failing: $known_failed"
echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
