foreach lib $::env(HOLD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HOLD_NETLIST)
link_design $::env(HOLD_TOP)
read_sdc $::env(HOLD_SDC)

proc worst_hold {paths} {
  set worst ""
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# macro write data
set macro_data {}
foreach pin [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*" *] \
    -filter "direction == input"] {
  if {[regexp {^(wd_in|wdata_in)} [get_property $pin lib_pin_name]]} {
    lappend macro_data $pin
  }
}

# Hold into the write data of the RAM macros is reported here and then left
# to layout. Their Liberty gives one flat hold time at the typical corner, and
# a flip-flop that drives the pins with no gate between misses it by a few ps
# at the fast corner. The layout flow places hold buffers on these paths, and
# synthesis places none.
if {![llength $macro_data]} {
  puts "error: no macro write data pin found"
  exit 1
}
set paths [find_timing_paths -path_delay min -to $macro_data -group_path_count 5 \
  -endpoint_path_count 1]
set worst [worst_hold $paths]
if {$worst eq ""} {
  puts "error: no hold path into the macro write data timed"
  exit 1
}
puts [format "macro_data_hold_slack_ps %.1f" $worst]
foreach path $paths {
  puts [format "macro_data_hold_path %.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
set_false_path -hold -to $macro_data

# The block outputs must hold 100 ps past the edge for their receivers,
# which a register that drives its pin through no gate misses under an
# ideal clock. Layout places the hold buffers, and the layouts of MAC
# transmit and the host interface sign off this hold, so it is reported
# here and left to them in the same way.
set block_outputs [get_ports {o_port_txd* o_port_txc* o_axil_* o_hrx_* o_htx_* o_irq}]
if {![llength $block_outputs]} {
  puts "error: no block output found"
  exit 1
}
set paths [find_timing_paths -path_delay min -to $block_outputs -group_path_count 5 \
  -endpoint_path_count 1]
set worst [worst_hold $paths]
if {$worst eq ""} {
  puts "error: no hold path to the block outputs timed"
  exit 1
}
puts [format "block_output_hold_slack_ps %.1f" $worst]
foreach path $paths {
  puts [format "block_output_hold_path %.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
set_false_path -hold -to $block_outputs

# ideal clocks and wires from fan-out, as in synthesis
set worst [worst_hold [find_timing_paths -path_delay min -group_path_count 1]]
if {$worst eq ""} {
  puts "error: no hold path timed"
  exit 1
}
puts [format "worst_hold_slack_ps %.1f" $worst]
foreach path [find_timing_paths -path_delay min -group_path_count 5 -endpoint_path_count 1] {
  puts [format "hold_path %.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
