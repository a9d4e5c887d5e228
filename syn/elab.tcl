# ============================================================================
# elab.tcl : Yosys elaboration and structural checks
# ============================================================================

set filelist $::env(ELAB_FILELIST)
set top      $::env(ELAB_TOP)
set workdir  $::env(ELAB_WORKDIR)
set params   {}
if {[info exists ::env(ELAB_PARAMS)]} {
  foreach assignment [split $::env(ELAB_PARAMS) "+"] {
    if {$assignment ne ""} {
      lappend params -G $assignment
    }
  }
}

# ============================================================================
# Read
# ============================================================================
yosys read_slang -D SYNTHESIS syn/pa_macros_bb.v -f $filelist --top $top {*}$params
yosys hierarchy -check -top $top

# ============================================================================
# Latches
# ============================================================================
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# ============================================================================
# Undriven variables
# ============================================================================
# read_slang drives a variable that is never assigned from an X constant
# through a $buf cell, which check does not report, so those are found here.
set netlist_file [file join $workdir "$top.il"]
yosys write_rtlil $netlist_file
set netlist [open $netlist_file r]
set in_buf 0
set undriven {}
set module ""
while {[gets $netlist line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^\s*cell \$buf } $line]} {
    set in_buf 1
    set buf_input ""
  } elseif {$in_buf && [regexp {^\s*connect \\A (.*)$} $line -> value]} {
    set buf_input $value
  } elseif {$in_buf && [regexp {^\s*connect \\Y (.*)$} $line -> value]} {
    if {[regexp {^\d+'x+$} $buf_input]} {
      lappend undriven "$module $value"
    }
  } elseif {[regexp {^\s*end$} $line]} {
    set in_buf 0
  }
}
close $netlist
foreach name $undriven {
  puts "ERROR: never assigned: $name"
}
if {[llength $undriven] > 0} {
  error "[llength $undriven] variables are never assigned"
}

# ============================================================================
# Loops and drivers
# ============================================================================
yosys flatten
yosys opt
yosys check -assert
yosys stat
