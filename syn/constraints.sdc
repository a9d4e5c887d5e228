# ============================================================================
# constraints.sdc : clocks and port delays, ASAP7 units (ps, fF)
# ============================================================================

# ============================================================================
# Clocks
# ============================================================================
create_clock -name clk_core -period 3125 [get_ports clk_core]
create_clock -name clk_disp -period 4310 [get_ports clk_disp]

set core_period [get_property [get_clocks clk_core] period]
set disp_period [get_property [get_clocks clk_disp] period]

# ============================================================================
# Crossings
# ============================================================================
# Control bits, the gray-coded FIFO pointers and the substituted-quad count
# cross through two-flop synchronizers. Data words (the FIFO RAM read data,
# the display timing bus and FALLBACK_COLOR) are sampled only while a
# synchronized control says that they are stable. Both rules hold only while
# every crossing path is shorter than one clock of the faster domain, so that
# the bits of a gray count land within one capture clock of each other and a
# data word settles before its control has passed the synchronizer. Every
# path between the clocks is therefore held to the core period, datapath
# only, because the two clock trees are unrelated. Hold is not checked
# between the clocks, which have no phase relation.
set crossing_max_delay $core_period

set_max_delay -ignore_clock_latency $crossing_max_delay \
  -from [get_clocks clk_core] -to [get_clocks clk_disp]
set_max_delay -ignore_clock_latency $crossing_max_delay \
  -from [get_clocks clk_disp] -to [get_clocks clk_core]
set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_disp]
set_false_path -hold -from [get_clocks clk_disp] -to [get_clocks clk_core]

# ============================================================================
# Port delays
# ============================================================================
# Display-domain ports are the pixel streams (pix0_* and pix1_* at the top,
# the pix_ stream outputs of the output FIFO), the display reset and, on the
# synthesis wrappers, the display timing signals (disp_*). Every other data
# port is in the core domain. The stream names are listed in full, because
# core ports of other unit wrappers also begin with pix (pixel, pix_out).
set disp_inputs  {}
set disp_outputs {}
foreach port [get_ports -quiet {disp_* pix0_* pix1_* pix_valid pix_data* pix_sof pix_sol pix_eol
  rst_disp_n}] {
  if {[get_property $port direction] eq "input"} {
    lappend disp_inputs $port
  } else {
    lappend disp_outputs $port
  }
}
set core_inputs  [delete_from_list [all_inputs -no_clocks] $disp_inputs]
set core_outputs [delete_from_list [all_outputs] $disp_outputs]

set input_max_fraction  0.30
set input_min_fraction  0.02
set output_max_fraction 0.30
set output_min_fraction 0.01

# The flops outside a unit that launch its inputs sit behind a clock tree
# like the unit's own, whose insertion delay is about 200 ps on the unit
# layouts. Inputs are timed from the ideal edge, so their minimum delay
# carries 150 ps of that latency. Without it, hold repair adds several
# buffers to every RAM input bit that a port drives, because the RAM clock
# pin sits at the end of the unit's tree. The value stays below the measured
# tree so that a launching flop early in its tree is still covered. Outputs
# need no such term, because the unit's own tree delays them by as much as
# the capturing flop's tree delays its clock.
set port_clock_latency 150
if {[info exists ::env(PA_PNR_PORT_LATENCY)]} {
  set port_clock_latency $::env(PA_PNR_PORT_LATENCY)
}

set_input_delay  -clock clk_core -max [expr {$core_period * $input_max_fraction}]  $core_inputs
set_input_delay  -clock clk_core -min [expr {$core_period * $input_min_fraction + $port_clock_latency}] \
  $core_inputs
set_output_delay -clock clk_core -max [expr {$core_period * $output_max_fraction}] $core_outputs
set_output_delay -clock clk_core -min [expr {-$core_period * $output_min_fraction}] $core_outputs

if {[llength $disp_inputs] > 0} {
  set_input_delay -clock clk_disp -max [expr {$disp_period * $input_max_fraction}] $disp_inputs
  set_input_delay -clock clk_disp -min \
    [expr {$disp_period * $input_min_fraction + $port_clock_latency}] $disp_inputs
}
if {[llength $disp_outputs] > 0} {
  set_output_delay -clock clk_disp -max [expr {$disp_period * $output_max_fraction}] $disp_outputs
  set_output_delay -clock clk_disp -min [expr {-$disp_period * $output_min_fraction}] $disp_outputs
}

# ============================================================================
# Port drive and load
# ============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
