#!/usr/bin/env bash
# ============================================================================
# run_pnr.sh : OpenROAD layout of each unit through detailed routing
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)

# ============================================================================
# Units
# ============================================================================
# Every unit of the eye and the shared units, largest first by synthesized
# cell count. Units under 40,000 cells are laid out whole. Larger units are
# laid out as their sub-units, with one instance of each replicated lane: the
# coordinate generator as its control, delay line, sum, output, homography
# axis and denominator, reciprocal, divider lane, split by N and the parts of
# its mesh walk and mesh lane; the scan-ahead generator, the lookup, the
# sampler, the decoder, the compositor and the directory likewise. The
# directory parts and the tile store are built at the reduced configuration.
# The display timing, which holds every clock crossing of the shared units,
# is also laid out on its own.
#
# Units past 20,000 cells run one at a time with the whole memory cap, units
# of 10,000 to 20,000 two at a time and smaller units three at a time, each
# with its share of the cap. Detailed routing of a unit of about 19,000 cells
# takes about 6 GB with three threads, so a share must not fall below that of
# the defaults. PNR_MEDIUM_JOBS and PNR_SMALL_JOBS run fewer units side by side
# when the machine also runs other work.
PNR_LARGE_DEFAULT="pa_shared_flat pa_decomp_row_flat pa_hdr_cache_flat pa_persp_div_flat
  pa_tile_store_flat pa_tile_gather_flat"
PNR_MEDIUM_DEFAULT="pa_layer_fetch_flat pa_tile_sched_flat pa_tile_window_flat pa_decomp_bufs_flat
  pa_scan_box_hom_flat pa_tile_rtt_flat pa_scan_fifo_flat pa_mesh_fetch_flat
  pa_mesh_lane_pixel_flat pa_hom_axis_flat pa_sample_queue_flat pa_compositor_ctrl_flat
  pa_scan_box_end_flat pa_sample_window_flat pa_compositor_pixel_flat pa_sample_merge_flat
  pa_scan_half_flat"
PNR_SMALL_DEFAULT="pa_nsplit_flat pa_coord_out_flat pa_fill_ring_flat pa_mesh_split_flat
  pa_decomp_tile_flat pa_mesh_records_flat pa_hom_w_flat pa_decomp_pixel_flat pa_counters_flat
  pa_tile_record_flat pa_scan_filter_flat pa_coord_delay_flat pa_scan_box_mesh_flat
  pa_tile_dir_way_flat pa_tile_dir_read_flat pa_recip_flat pa_bilinear_flat pa_sample_issue_flat
  pa_axi_rd_flat pa_scan_walk_flat pa_tile_match_flat pa_out_fifo_flat pa_coord_ctl_flat
  pa_tile_dir_write_flat pa_mesh_blend_flat pa_scan_box_tile_flat pa_dbg_route_flat
  pa_sample_taps_flat pa_tile_dir_ctl_flat pa_tile_dir_fill_flat pa_coord_sum_flat pa_mesh_lane_step_flat
  pa_tile_dir_queue_flat pa_decomp_ctrl_flat pa_cache_dbg_flat pa_mesh_walk_seq_flat
  pa_frame_ctrl_flat pa_tile_dir_set_flat pa_disp_timing_flat"

PNR_UNITS=${PNR_UNITS:-"$PNR_LARGE_DEFAULT $PNR_MEDIUM_DEFAULT $PNR_SMALL_DEFAULT"}
PNR_MEM_TOTAL=${PNR_MEM_TOTAL:-21474836480}
PNR_LARGE_CORES=${PNR_LARGE_CORES:-6}
PNR_CORES=${PNR_CORES:-2}
PNR_MEDIUM_JOBS=${PNR_MEDIUM_JOBS:-2}
PNR_SMALL_JOBS=${PNR_SMALL_JOBS:-3}
PNR_WORK=${PNR_WORK:-$root/build/pnr}
PYTHON=${PYTHON:-/usr/bin/python3}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not name the OpenROAD flow folder"
  exit 1
fi
mkdir -p "$PNR_WORK"

# A unit that is in no default group, for example a new wrapper, is treated
# as large.
medium_set=" $(echo $PNR_MEDIUM_DEFAULT) "
small_set=" $(echo $PNR_SMALL_DEFAULT) "
large=()
medium=()
small=()
for unit in $PNR_UNITS; do
  case "$medium_set" in
    *" $unit "*) medium+=("$unit"); continue ;;
  esac
  case "$small_set" in
    *" $unit "*) small+=("$unit"); continue ;;
  esac
  large+=("$unit")
done

# ============================================================================
# One unit
# ============================================================================
# The flow stops at the final report, because the GDS merge adds nothing that
# the checks below read.
run_unit() {
  local unit=$1
  local cores=$2
  local limit=$3
  local log=$PNR_WORK/$unit
  local flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk"
              WORK_HOME="$PNR_WORK" PA_PNR_UNIT="$unit" NUM_CORES="$cores")
  local final=$PNR_WORK/logs/asap7/paita_lsr/$unit/6_report.log

  "${flow[@]}" clean_all > "$log.flow.log" 2>&1
  if ! prlimit --as="$limit" "${flow[@]}" "$final" >> "$log.flow.log" 2>&1; then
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
# Groups, one after the other
# ============================================================================
# A group runs its units the given number at a time, and every running unit
# has an equal share of the memory cap, so the layouts together never pass
# it.
failed=0

run_group() {
  local jobs=$1
  local cores=$2
  shift 2
  local limit=$((PNR_MEM_TOTAL / jobs))
  local running=()
  local unit
  local pid
  for unit in "$@"; do
    while [ "${#running[@]}" -ge "$jobs" ]; do
      wait "${running[0]}" || failed=1
      running=("${running[@]:1}")
    done
    echo "pnr: $unit started"
    run_unit "$unit" "$cores" "$limit" &
    running+=($!)
  done
  for pid in "${running[@]}"; do
    wait "$pid" || failed=1
  done
}

run_group 1 "$PNR_LARGE_CORES" "${large[@]}"
run_group "$PNR_MEDIUM_JOBS" "$PNR_CORES" "${medium[@]}"
run_group "$PNR_SMALL_JOBS" "$PNR_CORES" "${small[@]}"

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
