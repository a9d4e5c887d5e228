#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : SymbiYosys proofs of the formal target
# ============================================================================

set -uo pipefail

cd "$(dirname "$0")/.."

SBY=${SBY:-sby}
WORK=${FORMAL_WORK:-build/formal}
LIMIT=${FORMAL_TIMEOUT:-420}
JOBS=${FORMAL_JOBS:-2}

# ============================================================================
# Proofs
# ============================================================================
# One entry per line: name, sby file and task. A reach task shows that the
# assumptions of the proofs beside it leave the behaviour of interest open.
# It passes when every cover statement of its harness is reached, or, for
# a reach task in bmc mode, when the bounded search breaks the assertion
# that the behaviour never happens.
PROOFS=(
  "out_fifo       dv/formal/pa_out_fifo.sby prove"
  "out_fifo_reach dv/formal/pa_out_fifo.sby reach"
  "fill           dv/formal/pa_fill.sby     prove"
  "fill_reach     dv/formal/pa_fill.sby     reach"
  "fill_busy      dv/formal/pa_fill.sby     busy"
  "sample_order   dv/formal/pa_sample.sby   order"
  "sample_bound   dv/formal/pa_sample.sby   bound"
  "sample_reach   dv/formal/pa_sample.sby   reach"
  "tile_dir       dv/formal/pa_tile_dir.sby prove"
  "tile_dir_reach dv/formal/pa_tile_dir.sby reach"
  "layer          dv/formal/pa_layer.sby    prove"
  "layer_reach    dv/formal/pa_layer.sby    reach"
)

# Value of an option for one task, from lines such as "bound: depth 48"
option() {
  local file=$1 task=$2 key=$3
  awk -v task="$task" -v key="$key" '
    /^\[/ { section = $0; next }
    section == "[options]" {
      line = $0
      if (line ~ /^[a-z_]+:/) {
        split(line, part, ":")
        if (part[1] != task) next
        line = substr(line, length(part[1]) + 2)
      }
      split(line, word, " ")
      if (word[1] == key) value = word[2]
    }
    section == "[engines]" && key == "engine" {
      line = $0
      if (line ~ /^[a-z_]+:/) {
        split(line, part, ":")
        if (part[1] != task) next
        line = substr(line, length(part[1]) + 2)
      }
      sub(/^ +/, "", line)
      if (line != "") value = line
    }
    END { print value }
  ' "$file"
}

run_one() {
  local name=$1 file=$2 task=$3
  local dir=$WORK/$name
  local mode depth engine scope status result start seconds

  mode=$(option "$file" "$task" mode)
  depth=$(option "$file" "$task" depth)
  engine=$(option "$file" "$task" engine)
  case $mode in
    prove) scope="unbounded" ;;
    bmc)   scope="depth $depth" ;;
    cover) scope="depth $depth" ;;
    *)     scope="?" ;;
  esac

  start=$(date +%s)
  status=0
  timeout "$LIMIT" "$SBY" -f -d "$dir" "$file" "$task" > "$WORK/$name.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))

  case $status in
    0)   result=PASS ;;
    2)   result=FAIL ;;
    124) result=TIMEOUT ;;
    *)   result=ERROR ;;
  esac
  if [ "$task" = reach ]; then
    case $mode:$result in
      cover:PASS) result=REACHED ;;
      cover:FAIL) result=UNREACHED ;;
      bmc:FAIL)   result=REACHED ;;
      bmc:PASS)   result=UNREACHED ;;
    esac
  fi

  printf 'formal: %-15s %-8s %-6s %-10s %-18s %4d s\n' \
    "$name" "$result" "$mode" "$scope" "$engine" "$seconds" > "$WORK/$name.result"
}

# ============================================================================
# Run
# ============================================================================
if ! command -v "$SBY" > /dev/null; then
  echo "formal: $SBY is not on PATH"
  exit 1
fi

mkdir -p "$WORK"
names=()
for entry in "${PROOFS[@]}"; do
  read -r name file task <<< "$entry"
  names+=("$name")
  rm -f "$WORK/$name.result"
  if [ ! -f "$file" ]; then
    printf 'formal: %-15s %-8s %s is missing\n' "$name" ERROR "$file" > "$WORK/$name.result"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  run_one "$name" "$file" "$task" &
done
wait

failed=0
for name in "${names[@]}"; do
  if [ -f "$WORK/$name.result" ]; then
    cat "$WORK/$name.result"
    grep -qE " (PASS|REACHED) " "$WORK/$name.result" || failed=1
  else
    printf 'formal: %-15s %-8s\n' "$name" ERROR
    failed=1
  fi
done

if [ $failed -ne 0 ]; then
  echo "formal: failed, logs in $WORK"
  exit 1
fi
echo "formal: passed"
