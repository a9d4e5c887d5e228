# ============================================================================
# pa_pnr_report.tcl : routed cells, nets and slack per corner
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]

proc section {title} {
  puts ""
  puts "==== $title ===="
}

# ============================================================================
# Parasitics
# ============================================================================
# The routed extraction is required. The global-route estimate is no sign-off
# figure, so its absence stops the report.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_report: $spef is missing"
}
read_spef $spef

# ============================================================================
# Cells and area
# ============================================================================
# Fillers, tap cells and decaps are physical only and are not counted.
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set cells 0
set flops 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type ne "CORE" && $type ne "BLOCK"} {
    continue
  }
  if {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr flops
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

section "Cells and area"
puts [format "%-12s %12d" "Cells" $cells]
puts [format "%-12s %12d" "Flops" $flops]
puts [format "%-12s %12d" "Macros" $macros]
puts [format "%-12s %12.1f" "Area" $area]
puts [format "%-12s %12.1f" "Core" $core_area]

# ============================================================================
# Nets
# ============================================================================
# A signal net with two or more terminals must carry routed wire.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}

section "Nets"
puts [format "%-12s %12d" "Signal" $signal_nets]
puts [format "%-12s %12d" "Routed" $routed_nets]
puts [format "%-12s %12d" "Unrouted" [expr {$signal_nets - $routed_nets}]]

# ============================================================================
# Worst slack per corner and clock
# ============================================================================
# A clock without a timed path in this unit (the display clock of a unit
# with core ports only) is reported as none.
proc worst_slack {delay corner clock} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -path_group $clock \
    -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

section "Worst slack"
puts [format "%-6s %-10s %10s %10s %10s" "Corner" "Clock" "Period" "Setup" "Hold"]
foreach corner $::env(CORNERS) {
  foreach clock [lsort [lmap clock_object [all_clocks] {get_name $clock_object}]] {
    set period [get_property [get_clocks $clock] period]
    puts [format "%-6s %-10s %10.1f %10s %10s" $corner $clock $period \
      [worst_slack max $corner $clock] [worst_slack min $corner $clock]]
  }
}

# ============================================================================
# Crossing slack per corner
# ============================================================================
# Paths between the clocks carry the maximum delay of the constraints, one
# core period, and no hold check. A unit without one of the clocks has no
# such path.
proc crossing_slack {corner from to} {
  if {[llength [get_clocks -quiet $from]] == 0 || [llength [get_clocks -quiet $to]] == 0} {
    return "none"
  }
  set paths [find_timing_paths -path_delay max -corner $corner -from [get_clocks $from] \
    -to [get_clocks $to] -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

set crossing_limit [get_property [get_clocks clk_core] period]

section "Crossing slack"
puts [format "%-6s %-10s %-10s %10s %10s" "Corner" "From" "To" "Limit" "Setup"]
foreach corner $::env(CORNERS) {
  foreach {from to} {clk_core clk_disp clk_disp clk_core} {
    puts [format "%-6s %-10s %-10s %10.1f %10s" $corner $from $to $crossing_limit \
      [crossing_slack $corner $from $to]]
  }
}

# ============================================================================
# Worst path detail
# ============================================================================
section "Worst path detail"
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 1 \
    -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 1 \
    -fields {fanout cap slew} -digits 1
}

section "End of report"
