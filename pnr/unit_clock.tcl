# Runs after the clock tree, in place of the flow's own repair in that step
# (SKIP_CTS_REPAIR_TIMING), so that the repair sees the port delays counted
# from the unit's clock.

# register clock pin of median insertion delay at the slow corner
set sinks {}
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock"] {
  lappend sinks [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
if {![llength $sinks]} {
  error "unit clock: no register clock pin found"
}
set sinks [lsort -real -index 0 $sinks]
set median [lindex $sinks [expr {[llength $sinks] / 2}]]
puts [format "unit clock reference %s at %.1f ps, registers from %.1f to %.1f ps" \
  [lindex $median 1] [lindex $median 0] [lindex $sinks 0 0] [lindex $sinks end 0]]

# port delays again, from the reference pin
set unit_clock_reference [get_pins [lindex $median 1]]
source $::env(PNR_SDC)
set_propagated_clock [all_clocks]

estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
