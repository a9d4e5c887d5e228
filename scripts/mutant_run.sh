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

# ============================================================================
# Build check
# ============================================================================
# A mutant that stops the Verilator front end does not build, which is not
# a kill. The file is checked in every shipped build that lists it, or in
# the unit testbenches that list it when no shipped build does.
expand_list() {
  local list=$1
  while read -r entry rest; do
    case "$entry" in
      -f) expand_list "$rest" ;;
      "" | "#"* | //*) ;;
      *) echo "$entry" ;;
    esac
  done < "$list"
}

build_check() {
  local dir=$1
  local file=$2
  local checked=0
  local entry list top params flags
  (
    cd "$dir"
    for entry in $(make -s print-builds); do
      IFS=: read -r list top params <<< "$entry"
      [ -f "$list" ] || continue
      if expand_list "$list" | grep -qxF "$file"; then
        flags=""
        for p in ${params//+/ }; do flags+=" -G$p"; done
        verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -f "$list" --top-module "$top" $flags \
          > /dev/null 2>&1 || exit 1
        checked=1
      fi
    done
    if [ "$checked" -eq 0 ]; then
      for list in dv/unit/*/tb.f; do
        if expand_list "$list" | grep -qxF "$file"; then
          top=tb_$(basename "$(dirname "$list")")
          [ -f "$(dirname "$list")/top.txt" ] && top=$(tr -d ' \n' < "$(dirname "$list")/top.txt")
          verilator --lint-only --timing -Wno-fatal -Wno-lint -Wno-style -f "$list" --top-module "$top" \
            > /dev/null 2>&1 || exit 1
          checked=1
        fi
      done
    fi
    [ "$checked" -eq 1 ] || exit 2
  )
}

# ============================================================================
# Runs
# ============================================================================
run_baseline() {
  local test=$1
  local dir=$out/base-$test
  local command
  command=$(test_command "$test")
  copy_tree "$dir"
  if [ -z "$command" ]; then
    echo "no-test" > "$dir.result"
  elif (cd "$dir" && timeout "$timeout_seconds" bash -c "$command") > "$dir.log" 2>&1 < /dev/null; then
    echo "pass" > "$dir.result"
  else
    echo "fail" > "$dir.result"
  fi
}

run_mutant() {
  local id=$1
  local dir=$out/$id
  local file=${row_file[$id]}
  local result
  copy_tree "$dir"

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
    echo "gone" > "$dir.result"
    return
  fi
  OLD="${row_old[$id]}" NEW="${row_new[$id]}" LINE=$line perl -i -pe '
    if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/; }' "$dir/$file"
  if cmp -s "$file" "$dir/$file"; then
    echo "gone" > "$dir.result"
    return
  fi

  local status=0
  build_check "$dir" "$file" || status=$?
  if [ "$status" -eq 1 ]; then
    echo "no-build" > "$dir.result"
    return
  elif [ "$status" -eq 2 ]; then
    echo "no-build (in no build)" > "$dir.result"
    return
  fi

  local command
  command=$(test_command "${row_test[$id]}")
  if [ -z "$command" ]; then
    echo "no-test" > "$dir.result"
  elif (cd "$dir" && timeout "$timeout_seconds" bash -c "$command") > "$dir.log" 2>&1 < /dev/null; then
    echo "survived" > "$dir.result"
  else
    echo "killed" > "$dir.result"
  fi
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
}

declare -A baseline_tests=()
for id in "${ids[@]}"; do
  baseline_tests[${row_test[$id]}]=1
done
for test in "${!baseline_tests[@]}"; do
  throttle
  run_baseline "$test" &
done
for id in "${ids[@]}"; do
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
  where="${row_file[$id]}:${row_line[$id]}"
  case "$result" in
    killed)
      killed=$((killed + 1))
      printf 'KILLED    %s %-32s %s\n' "$id" "$where" "${row_test[$id]}"
      ;;
    survived)
      if [ -n "${row_waiver[$id]}" ]; then
        waived=$((waived + 1))
        printf 'WAIVED    %s %-32s %s: %s\n' "$id" "$where" "${row_test[$id]}" "${row_waiver[$id]}"
      else
        survived=$((survived + 1))
        printf 'SURVIVED  %s %-32s %s, log %s\n' "$id" "$where" "${row_test[$id]}" "$out/$id.log"
      fi
      ;;
    no-build*)
      not_built=$((not_built + 1))
      printf 'NO-BUILD  %s %-32s %s\n' "$id" "$where" "$result"
      ;;
    gone)
      gone=$((gone + 1))
      printf 'GONE      %s %-32s line no longer holds the old text\n' "$id" "$where"
      ;;
    *)
      failures=$((failures + 1))
      printf 'ERROR     %s %-32s %s\n' "$id" "$where" "$result"
      ;;
  esac
done

echo "mutants: $killed killed, $survived survived, $waived waived, $not_built not built, $gone gone"
[ "$failures" -eq 0 ] && [ "$survived" -eq 0 ]
