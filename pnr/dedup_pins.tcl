# The clock enters at the middle of the bottom edge, below the cells, so the
# trunk of the tree is short. Every other pin is left to the pin placer.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr { ([$die xMin] + [$die xMax]) / 2.0 / $dbu }]
place_pin -pin_name i_clk -layer M5 -location [list $middle 0] -force_to_die_boundary
