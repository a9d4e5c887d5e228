#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : parallel test runner over dv/tests.list
# ============================================================================
set -euo pipefail

list=${1:-dv/tests.list}
known_list=${2:-dv/known_failing.txt}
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
declare -a names=()
declare -A commands=()
declare -A known=()

while IFS= read -r line || [ -n "$line" ]; do
  [[ -z "${line//[[:space:]]/}" || "$line" =~ ^[[:space:]]*# ]] && continue
  name=${line%%[[:space:]]*}
  command=${line#"$name"}
  command=${command#"${command%%[![:space:]]*}"}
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
# Run
# ============================================================================
# Tests start in list order, which puts the longest first. Each test gets
# its own folder and temporary folder, so that tests running side by side
# never share a scratch file.
run_one() {
  local name=$1
  local dir=$out/$name
  local start=$SECONDS
  local status=0
  local TIMEFORMAT='%U %S'
  local user system
  { time TMPDIR=$PWD/$dir/tmp timeout "$timeout_seconds" bash -c "${commands[$name]}" \
    > "$dir/log" 2>&1 < /dev/null || status=$?; } 2> "$dir/time"
  read -r user system < "$dir/time"
  echo "$status $((SECONDS - start)) ${user%.*} ${system%.*}" > "$dir/status"
}

wall_start=$SECONDS
for name in "${names[@]}"; do
  rm -rf "${out:?}/$name"
  mkdir -p "$out/$name/tmp"
done
for name in "${names[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  run_one "$name" &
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
  if [ -z "${commands[$name]+set}" ]; then
    echo "run_tests: known failing test $name is not in $list"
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
