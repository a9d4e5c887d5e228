# ============================================================================
# pa_hold_repair.tcl : hold repair buffer limit for unit layouts
# ============================================================================

# Unit inputs are timed from the ideal clock edge, while the flops and RAMs
# behind them see the full insertion delay of the unit's own clock tree (about
# 200 ps). RAM write data and addresses taken straight from the ports then
# need several hold buffers per bit, which is more than the resizer's default
# share of a small unit, so the share is raised here.
if {[info procs pa_repair_timing_helper] eq ""} {
  rename repair_timing_helper pa_repair_timing_helper
  proc repair_timing_helper {args} {
    pa_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
