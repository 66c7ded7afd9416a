set clock_port i_clk
set clock_period 3200

# Port delays count from the clock at the unit's registers, as a balanced
# top-level tree gives every unit the same insertion delay. Before the clock
# tree the clock is ideal, so that is the edge itself. After it the layout
# flow sets unit_clock_reference to a register clock pin of median insertion
# delay and reads this file again, and every port delay is then counted from
# the clock's arrival at that pin, at each corner.
if {[info exists unit_clock_reference]} {
  set reference [list -reference_pin $unit_clock_reference]
} else {
  create_clock -name core_clock -period $clock_period [get_ports $clock_port]
  set reference {}
}

# block pins
# The block inputs count on their senders holding data 100 ps past the edge,
# and the block outputs give their receivers the same, so the minimum output
# delay is negative.
set block_max [expr {0.3 * $clock_period}]
set block_input_min 100
set block_output_min -100

# unit ports
# A unit output must leave a register and reach the port within unit_launch,
# and the receiving unit has the rest of the cycle. The output delay of the
# driver plus the input delay of the receiver is then exactly one period, so
# units that close alone also close together.
set unit_launch [expr {0.25 * $clock_period}]
set unit_input_max $unit_launch
set unit_output_max [expr {$clock_period - $unit_launch}]
set unit_hold 50

# A balanced top-level tree leaves up to 40 ps between the insertion delays
# of two units. Each side of a path between units takes half of it, so the
# split is tightened by 20 ps at the output and 20 ps at the input.
set unit_skew 20

# Every port faces another unit unless it is one of the block pins, which
# keep their names in the unit that owns them (XGMII receive in feed receive
# and TCP receive, XGMII transmit in MAC transmit, AXI and the interrupt in the
# host interface). The unit budgets are set first and the block pins then
# take their own.
set block_inputs [get_ports -quiet {
  i_rst_n i_feed_rxd* i_feed_rxc* i_port_rxd* i_port_rxc* i_rxd* i_rxc*
  i_axil_* i_hrx_* i_htx_*
}]
set block_outputs [get_ports -quiet {
  o_port_txd* o_port_txc* o_txd* o_txc* o_axil_* o_hrx_* o_htx_* o_irq
}]

# A unit output must not change before unit_hold after the edge, and the
# receiving unit counts on exactly that.
set_input_delay -clock core_clock {*}$reference -max [expr {$unit_input_max + $unit_skew}] \
  [all_inputs -no_clocks]
set_input_delay -clock core_clock {*}$reference -min [expr {$unit_hold - $unit_skew}] \
  [all_inputs -no_clocks]
set_output_delay -clock core_clock {*}$reference -max [expr {$unit_output_max + $unit_skew}] \
  [all_outputs]
set_output_delay -clock core_clock {*}$reference -min [expr {-$unit_hold - $unit_skew}] \
  [all_outputs]

# scheduler ports decoded within the cycle
# The scheduler encodes the arrival entry from the dedup front's entry status
# and decides the host segment ready from the enqueue valid, both in the cycle
# the inputs arrive, so these two port pairs are split later than unit_launch.
# The output delay of the scheduler plus the input delay of the receiver stays
# one period. The receivers only index a flip-flop array with the arrival
# entry and pop a FIFO with the ready, which fit in what is left.
set arrival_entry_launch 1800
set hseg_ready_launch 1400

# host segment ports of the host interface
# The staged host segment leaves through the read mux of its queue, and the
# read data of the segment store through the bank mux behind its macros.
# The scheduler and the order builder take both into registers after little
# logic, with more than 800 ps to spare under the unit budgets, so these two
# port pairs are split later as well.
set hseg_launch 1200
set split_ports [list \
  [get_ports -quiet o_arrival_entry*] [get_ports -quiet i_arrival_entry*] $arrival_entry_launch \
  [get_ports -quiet o_hseg_ready] [get_ports -quiet i_hseg_ready] $hseg_ready_launch \
  [get_ports -quiet {o_hseg o_hseg[*]}] [get_ports -quiet {i_hseg i_hseg[*]}] $hseg_launch \
  [get_ports -quiet o_hseg_rd_data*] [get_ports -quiet i_hseg_rd_data*] $hseg_launch \
]
foreach {outputs inputs launch} $split_ports {
  if {[llength $outputs]} {
    set_output_delay -clock core_clock {*}$reference -max \
      [expr {$clock_period - $launch + $unit_skew}] $outputs
  }
  if {[llength $inputs]} {
    set_input_delay -clock core_clock {*}$reference -max [expr {$launch + $unit_skew}] $inputs
  }
}

# Every reset in the design is synchronous, so i_rst_n is a data input with
# the block pin budget and no exception. Its fan-out tree is built in layout.
if {[llength $block_inputs]} {
  set_input_delay -clock core_clock {*}$reference -max $block_max $block_inputs
  set_input_delay -clock core_clock {*}$reference -min $block_input_min $block_inputs
}
if {[llength $block_outputs]} {
  set_output_delay -clock core_clock {*}$reference -max $block_max $block_outputs
  set_output_delay -clock core_clock {*}$reference -min $block_output_min $block_outputs
}

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
