set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# worst slack per corner, then the failing paths
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $report "slack $check $corner $worst"
  }
}
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 50 -endpoint_path_count 1 -slack_max 0]
    foreach path $paths {
      puts $report [format "path %s %s %.1f %s %s" $check $corner \
        [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# The fast-corner library of the platform gives the XOR and XNOR cells an
# unconditional arc beside the two conditional ones, and the timer keeps only
# the arcs that the slow-corner cell also has. Each input of each such cell
# type must still carry a timed path at both corners.
set xor_cells [get_cells -quiet -hierarchical -filter "ref_name =~ X*OR2x*"]
set masters {}
foreach cell $xor_cells {
  dict lappend masters [get_property $cell ref_name] $cell
}
puts $report "xor types [dict size $masters]"
dict for {master cells} $masters {
  foreach pin_name {A B} {
    set pins [get_pins -of_objects $cells -filter "lib_pin_name == $pin_name"]
    foreach corner {WC BC} {
      foreach {check delay} {setup max hold min} {
        set worst none
        foreach path [find_timing_paths -through $pins -path_delay $delay -corner $corner -group_path_count 1] {
          set slack [get_property $path slack]
          if {$worst eq "none" || $slack < $worst} {
            set worst $slack
          }
        }
        puts $report [format "through %s %s cells %d %s %s %s" $master $pin_name [llength $cells] $check $corner $worst]
      }
    }
  }
}
close $report
