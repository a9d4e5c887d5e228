#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : parallel test runner over dv/tests.list
# ============================================================================
set -euo pipefail

list=${1:-dv/tests.list}
known_list=${2:-dv/known_failing.txt}
log_dir=build/test
jobs=${JOBS:-$(nproc)}
timeout_seconds=${TEST_TIMEOUT:-1800}

if [ ! -f "$list" ]; then
  echo "run_tests: $list is missing"
  exit 1
fi
mkdir -p "$log_dir"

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
run_one() {
  local name=$1
  local start=$SECONDS
  local status=0
  timeout "$timeout_seconds" bash -c "${commands[$name]}" > "$log_dir/$name.log" 2>&1 < /dev/null \
    || status=$?
  echo "$status $((SECONDS - start))" > "$log_dir/$name.status"
}

for name in "${names[@]}"; do
  rm -f "$log_dir/$name.status"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  run_one "$name" &
done
wait || true

# ============================================================================
# Report
# ============================================================================
passed=0
failed=0
known_failed=0
for name in "${names[@]}"; do
  if [ -f "$log_dir/$name.status" ]; then
    read -r status seconds < "$log_dir/$name.status"
  else
    status=255
    seconds=0
  fi
  if [ "$status" -eq 124 ]; then
    note="timed out after ${timeout_seconds} s"
  else
    note="exit $status"
  fi
  if [ "$status" -eq 0 ]; then
    passed=$((passed + 1))
    if [ -n "${known[$name]+set}" ]; then
      printf 'PASS   %-32s %5d s   (listed as known failing)\n' "$name" "$seconds"
    else
      printf 'PASS   %-32s %5d s\n' "$name" "$seconds"
    fi
  elif [ -n "${known[$name]+set}" ]; then
    known_failed=$((known_failed + 1))
    printf 'KNOWN  %-32s %5d s   known failing: %s\n' "$name" "$seconds" "${known[$name]}"
  else
    failed=$((failed + 1))
    printf 'FAIL   %-32s %5d s   %s, log %s\n' "$name" "$seconds" "$note" "$log_dir/$name.log"
  fi
done

for name in "${!known[@]}"; do
  if [ -z "${commands[$name]+set}" ]; then
    echo "run_tests: known failing test $name is not in $list"
    failed=$((failed + 1))
  fi
done

echo "known failing: $known_failed"
echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
