#!/usr/bin/env bash
# ============================================================================
# run_pnr.sh : OpenROAD layout of each unit through detailed routing
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)

# Units under about 30,000 cells, largest first. The other eye units are far
# larger and are not laid out alone.
PNR_UNITS=${PNR_UNITS:-"pa_shared_flat pa_hdr_cache_flat pa_mesh_fetch_flat pa_fill_ring_flat
  pa_out_fifo_flat pa_counters_flat pa_frame_ctrl_flat"}
PNR_JOBS=${PNR_JOBS:-2}
PNR_CORES=${PNR_CORES:-2}
PNR_MEM_LIMIT=${PNR_MEM_LIMIT:-9663676416}
PNR_WORK=${PNR_WORK:-$root/build/pnr}
PYTHON=${PYTHON:-/usr/bin/python3}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not name the OpenROAD flow folder"
  exit 1
fi
mkdir -p "$PNR_WORK"

# ============================================================================
# One unit
# ============================================================================
# The flow stops at the final report, because the GDS merge adds nothing that
# the checks below read.
run_unit() {
  local unit=$1
  local log=$PNR_WORK/$unit
  local flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk"
              WORK_HOME="$PNR_WORK" PA_PNR_UNIT="$unit" NUM_CORES="$PNR_CORES")
  local final=$PNR_WORK/logs/asap7/paita_lsr/$unit/6_report.log

  "${flow[@]}" clean_all > "$log.flow.log" 2>&1
  if ! prlimit --as="$PNR_MEM_LIMIT" "${flow[@]}" "$final" >> "$log.flow.log" 2>&1; then
    grep -E "ERROR|Error" "$log.flow.log" | head -20
    echo "pnr: layout of $unit failed"
    return 1
  fi
  if ! "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr/pa_pnr_report.tcl" \
       RUN_LOG_NAME_STEM=pnr_report > "$log.report.log" 2>&1; then
    tail -20 "$log.report.log"
    echo "pnr: report of $unit failed"
    return 1
  fi
  echo "pnr: $unit done"
}

# ============================================================================
# Units, PNR_JOBS at a time
# ============================================================================
failed=0
running=()
for unit in $PNR_UNITS; do
  while [ "${#running[@]}" -ge "$PNR_JOBS" ]; do
    wait "${running[0]}" || failed=1
    running=("${running[@]:1}")
  done
  echo "pnr: $unit started"
  run_unit "$unit" &
  running+=($!)
done
for pid in "${running[@]}"; do
  wait "$pid" || failed=1
done

# ============================================================================
# Report check
# ============================================================================
# A unit that failed in the flow is still passed to the checker, which then
# reports its missing sections.
"$PYTHON" "$root/scripts/pnr_report.py" --work "$PNR_WORK" $PNR_UNITS || failed=1

if [ "$failed" -ne 0 ]; then
  echo "pnr: failed"
  exit 1
fi
echo "pnr: passed"
