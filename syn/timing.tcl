# ============================================================================
# timing.tcl : post-synthesis area and slow-corner timing report
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner       WC
set unit_depth   3
set path_count   20
set detail_count 3

# Resets are single unbuffered nets until placement, so paths from the reset
# ports are left out here and timed after buffering in the layout flow.
set reset_ports [get_ports -quiet {rst_core_n rst_disp_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

proc section {title} {
  puts ""
  puts "==== $title ===="
}

proc unit_of {name depth} {
  set parts [split $name "/"]
  if {[llength $parts] <= 1} {
    return "(top)"
  }
  set parts [lrange $parts 0 end-1]
  if {[llength $parts] > $depth} {
    set parts [lrange $parts 0 [expr {$depth - 1}]]
  }
  return [join $parts "/"]
}

# ============================================================================
# Cells and area per unit
# ============================================================================
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set total_cells 0
array set unit_cells {}
array set unit_flops {}
array set unit_macros {}
array set unit_area {}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set name [$inst getName]
  set parts [split [unit_of $name $unit_depth] "/"]
  set prefixes [list "total"]
  for {set level 1} {$level <= [llength $parts]} {incr level} {
    lappend prefixes [join [lrange $parts 0 [expr {$level - 1}]] "/"]
  }
  foreach prefix [lsort -unique $prefixes] {
    if {![info exists unit_cells($prefix)]} {
      set unit_cells($prefix) 0
      set unit_flops($prefix) 0
      set unit_macros($prefix) 0
      set unit_area($prefix) 0.0
    }
    incr unit_cells($prefix)
    set unit_area($prefix) [expr {$unit_area($prefix) + $area}]
    if {[$master isBlock]} {
      incr unit_macros($prefix)
    } elseif {[$master isSequential]} {
      incr unit_flops($prefix)
    }
  }
  incr total_cells
}

section "Cells and area per unit"
if {$total_cells == 0} {
  error "timing: the netlist has no cells"
}
puts [format "%-48s %10s %9s %7s %14s" "Unit" "Cells" "Flops" "Macros" "Area (um2)"]
foreach prefix [lsort [array names unit_cells]] {
  if {$prefix eq "total"} {
    continue
  }
  set indent [string repeat "  " [expr {[llength [split $prefix "/"]] - 1}]]
  puts [format "%-48s %10d %9d %7d %14.1f" "$indent$prefix" $unit_cells($prefix) \
    $unit_flops($prefix) $unit_macros($prefix) $unit_area($prefix)]
}
puts [format "%-48s %10d %9d %7d %14.1f" "Total" $unit_cells(total) \
  $unit_flops(total) $unit_macros(total) $unit_area(total)]

# ============================================================================
# Worst slack per clock
# ============================================================================
section "Worst slack per clock"
set clocks [lsort [lmap clock_object [all_clocks] {get_name $clock_object}]]
if {[llength $clocks] == 0} {
  error "timing: no clock is defined"
}
puts [format "%-10s %10s %12s %12s %12s" "Clock" "Period" "Setup WNS" "Setup TNS" "Hold WNS"]
foreach clock $clocks {
  set period [get_property [get_clocks $clock] period]
  set setup_paths [find_timing_paths -path_delay max -corner $corner -path_group $clock \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path_end $setup_paths {
    set tns [expr {$tns + [get_property $path_end slack]}]
  }
  # Path ends are freed by the next search, so each slack is read at once.
  set worst_setup [find_timing_paths -path_delay max -corner $corner -path_group $clock \
    -group_path_count 1]
  if {[llength $worst_setup] == 0} {
    error "timing: clock $clock has no timed setup path"
  }
  set setup_slack [get_property [lindex $worst_setup 0] slack]
  set worst_hold [find_timing_paths -path_delay min -corner $corner -path_group $clock \
    -group_path_count 1]
  if {[llength $worst_hold] == 0} {
    error "timing: clock $clock has no timed hold path"
  }
  set hold_slack [get_property [lindex $worst_hold 0] slack]
  puts [format "%-10s %10.1f %12.1f %12.1f %12.1f" $clock $period $setup_slack $tns $hold_slack]
}

# ============================================================================
# Worst paths
# ============================================================================
# Logic levels count the cell outputs along a path after its launch point.
proc path_levels {path_end} {
  set levels 0
  set points [get_property $path_end points]
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
      incr levels
    }
  }
  if {![get_property [get_property [lindex $points 0] pin] is_port]} {
    incr levels -1
  }
  return $levels
}

section "Worst paths"
puts [format "%-10s %9s %6s  %-56s %s" "Clock" "Slack" "Levels" "Start" "End"]
foreach clock $clocks {
  set paths [find_timing_paths -path_delay max -corner $corner -path_group $clock \
    -group_path_count $path_count -endpoint_path_count 1 -unique_paths_to_endpoint]
  foreach path_end $paths {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts [format "%-10s %9.1f %6d  %-56s %s" $clock [get_property $path_end slack] \
      [path_levels $path_end] $start $end]
  }
}

section "Worst failing path per unit pair"
set worst_pairs [dict create]
foreach clock $clocks {
  set paths [find_timing_paths -path_delay max -corner $corner -path_group $clock \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  foreach path_end $paths {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set key "[unit_of $start $unit_depth] -> [unit_of $end $unit_depth]"
    set slack [get_property $path_end slack]
    if {![dict exists $worst_pairs $key] || $slack < [lindex [dict get $worst_pairs $key] 0]} {
      dict set worst_pairs $key [list $slack [path_levels $path_end] $start $end]
    }
  }
}
if {[dict size $worst_pairs] == 0} {
  puts "no failing path"
} else {
  set rows {}
  dict for {key value} $worst_pairs {
    lappend rows [list $key {*}$value]
  }
  foreach row [lsort -real -index 1 $rows] {
    lassign $row key slack levels start end
    puts [format "%9.1f %4d  %s" $slack $levels $key]
    puts [format "%16s%s" "" "$start -> $end"]
  }
}

section "Worst path detail"
foreach clock $clocks {
  report_checks -path_delay max -corner $corner -path_group $clock \
    -group_path_count $detail_count -endpoint_path_count 1 -fields {fanout cap slew} \
    -digits 1
}

section "End of report"
