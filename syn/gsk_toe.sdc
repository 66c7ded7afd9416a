set clock_port i_clk
set clock_period 3200

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# port budgets
set input_max [expr {0.3 * $clock_period}]
set input_min 100
set output_max [expr {0.3 * $clock_period}]
set output_min 100

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Every reset in the design is synchronous, so i_rst_n is constrained as a data
# input with the same budget as the other ports and no exception. It reaches
# data pins only, and its fan-out tree is left to placement, so synthesis
# counts it as buffered.
set_input_delay -clock core_clock -max $input_max $data_inputs
set_input_delay -clock core_clock -min $input_min $data_inputs
set_output_delay -clock core_clock -max $output_max $data_outputs
set_output_delay -clock core_clock -min $output_min $data_outputs

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
