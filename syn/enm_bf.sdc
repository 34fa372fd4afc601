set clk_period 10.417

# port budgets as shares of the period
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.20 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# rst_n is synchronous, so it is timed as a data input
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The APB response is decoded from paddr, psel and penable in the access cycle,
# through the meter result select, and is timed as a single-cycle feedthrough in
# the 40 % of the period that the port budgets leave.

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]
