set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

proc section {name} {
  puts "@@ $name"
}

set_thread_count $::env(SYNTH_THREADS)

# libraries
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# design
set sources {}
set channel [open $::env(SYNTH_SOURCES)]
foreach line [split [read $channel] "\n"] {
  if {[string trim $line] ne ""} {
    lappend sources [string trim $line]
  }
}
close $channel

set defines {}
foreach define $::env(SYNTH_DEFINES) {
  lappend defines -define $define
}

read_rtl -top $top {*}$defines {*}$sources
# submodules kept for a cell count by module, logic still optimised over their borders
set hierarchy [expr {[info exists ::env(SYNTH_HIERARCHY)] && $::env(SYNTH_HIERARCHY) ne ""}]
if {$hierarchy} {
  set_keep_hierarchy -all -across
}
set_reset_inputs $::env(SYNTH_RESET)
set_design_rules -same_polarity
link_design $top
read_sdc $::env(SYNTH_SDC)

# macros as written, to compare with the netlist
set linked {}
foreach cell [get_cells -hierarchical -filter "is_macro == true"] {
  dict incr linked [get_property $cell ref_name]
}

# build
# Layout buffers every net that reaches many data pins. Counting those trees
# here keeps write data fanned out to tiled macros from showing as a miss.
set_layout_estimate -figures {pin_trees 8}
# Synthesis sizes against its own estimate of the layout and gives spare time
# back for area, but the reports time the netlist with ideal clocks and wires
# by fan-out, which can be some 200 ps slower on paths through wide nets. The
# setup margin is held during the build alone, so the reports time the
# constraints as read.
set margin $::env(SYNTH_MARGIN)
if {$margin > 0} {
  set_clock_uncertainty -setup $margin [all_clocks]
}

# inner stages guide the equivalence check
synthesize -stages $out/stages
write_netlist $out/$top.v

if {$margin > 0} {
  unset_clock_uncertainty -setup [all_clocks]
}

# reports
section results
report_results

# the paths behind the estimate that synthesis sized against
section estimate
report_estimate -path_count 4

section area
report_design_area

section cells
report_cell_usage -flat

if {$hierarchy} {
  section hierarchy
  report_cell_usage
}

section memories
report_memories

section linked
dict for {macro count} $linked {
  puts "$count $macro"
}

section timing
report_checks -path_count $::env(SYNTH_PATHS)

# the worst path into every output, to tell registered outputs from logic
section outputs
report_checks -to [all_outputs] -path_count 100000

section end
