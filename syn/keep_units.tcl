# ============================================================================
# keep_units.tcl : keeps unit boundaries through synthesis
# ============================================================================

# Every unit instance directly below an eye, the cache, the fill path or the
# top keeps its own module, so that cells and area can be reported per unit.
# Smaller modules are flattened into their unit, because each kept module
# costs one ABC run.
set unit_path {^[a-z_]+(\.u_eye[01]?)?(\.(u_cache|u_fill_path))?\.u_[a-z0-9_]+$}

foreach module [tee -q -s result.string select -list-mod =*] {
  set parts [split $module "$"]
  if {[llength $parts] != 2} {
    continue
  }
  if {[regexp $unit_path [lindex $parts 1]]} {
    puts "keeping unit $module"
    setattr -mod -set keep_hierarchy 1 $module
  }
}
