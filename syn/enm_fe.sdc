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

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]

# The layout flow leaves the asynchronous reset pins of the registers untimed
# during floorplanning only, with set_false_path -to [all_registers -async_pins]
# in its floorplan hooks. Until placement buffers it, that net runs from one
# driver to every register, so its delay says nothing of the design.
