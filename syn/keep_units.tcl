# ============================================================================
# keep_units.tcl : keeps unit boundaries and merges identical modules
# ============================================================================

# Every unit instance directly below an eye, the cache, the fill path or the
# top keeps its own module, so that cells and area can be reported per unit.
set unit_path {^[a-z_]+(\.u_eye[01]?)?(\.(u_cache|u_fill_path))?\.u_[a-z0-9_]+$}

# The arithmetic leaves are kept as well. Flattened, they would hand ABC one
# coordinate generator of about 70 multipliers, which it does not finish in
# an hour.
set leaf_modules {
  pa_mult
  pa_nsplit
  pa_persp_div
  pa_recip
  pa_recip_rom
  pa_hom_eval
  pa_mesh_lane
  pa_mesh_walk
  pa_mesh_buf
  pa_bilinear
}

set instances {}
set kept [dict create]
foreach module [tee -q -s result.string select -list-mod =*] {
  set parts [split $module "$"]
  if {[llength $parts] != 2} {
    continue
  }
  lappend instances $module
  lassign $parts base path
  if {[regexp $unit_path $path] || [lsearch -exact $leaf_modules $base] >= 0} {
    setattr -mod -set keep_hierarchy 1 $module
    dict set kept $module 1
  }
}
puts "keep_units: [dict size $kept] modules kept"

# ============================================================================
# Identical modules
# ============================================================================
# The front end gives every instance its own module, so ABC would map each of
# the many identical multipliers, and the second eye, again. Modules that are
# equal up to the numbering of internal names, and alike in being kept, are
# merged into one from the leaves upwards, and every instance then uses it.
proc module_bodies {file modules} {
  set wanted [dict create]
  foreach module $modules {
    dict set wanted $module 1
  }
  set bodies [dict create]
  set channel [open $file r]
  set current ""
  set lines {}
  set children {}
  while {[gets $channel line] >= 0} {
    if {$current eq ""} {
      if {[regexp {^module \\(\S+)$} $line -> name] && [dict exists $wanted $name]} {
        set current $name
        set lines {}
      }
    } elseif {$line eq "end"} {
      dict set bodies $current [list [normalized [join $lines "\n"]] $children]
      set current ""
      set children {}
    } elseif {[regexp {^  cell \\(\S+\$\S+) (.*)$} $line -> type name]} {
      lappend lines "  cell - $name"
      lappend children $type
    } else {
      lappend lines $line
    }
  }
  close $channel
  return $bodies
}

# Internal names carry a running number, which differs between copies.
proc normalized {body} {
  set pattern {\$[^ \n"]*\$[0-9][^ \n"]*|\$[0-9][^ \n"]*}
  set names [dict create]
  set result ""
  set position 0
  foreach range [regexp -all -inline -indices $pattern $body] {
    lassign $range first last
    set name [string range $body $first $last]
    if {![dict exists $names $name]} {
      dict set names $name "\$n[dict size $names]"
    }
    append result [string range $body $position [expr {$first - 1}]] [dict get $names $name]
    set position [expr {$last + 1}]
  }
  append result [string range $body $position end]
  return $result
}

set repeated {}
foreach module $instances {
  set base [lindex [split $module "$"] 0]
  if {[llength [lsearch -all -glob $instances "$base\$*"]] > 1} {
    lappend repeated $module
  }
}
set snapshot [file join $::env(OBJECTS_DIR) keep_units.rtlil]
write_rtlil $snapshot
set bodies [module_bodies $snapshot $repeated]
file delete $snapshot

set merged [dict create]
for {set pass 0} {$pass < 10} {incr pass} {
  set groups [dict create]
  foreach module [lsort [dict keys $bodies]] {
    lassign [dict get $bodies $module] text children
    set types [lmap child $children {
      expr {[dict exists $merged $child] ? [dict get $merged $child] : $child}
    }]
    set base [lindex [split $module "$"] 0]
    dict lappend groups [list $base [dict exists $kept $module] $types $text] $module
  }
  set next [dict create]
  dict for {key modules} $groups {
    foreach copy [lrange $modules 1 end] {
      dict set next $copy [lindex $modules 0]
    }
  }
  if {[lsort -stride 2 $next] eq [lsort -stride 2 $merged]} {
    break
  }
  set merged $next
}

dict for {copy original} $merged {
  chtype -map $copy $original
}
hierarchy -top $::env(DESIGN_NAME)
puts "keep_units: [dict size $merged] copies merged"
