# Unit constraints for layout, times in ps
set clock_period 2352
create_clock -name clk -period $clock_period [get_ports clk]

# Every port but the clock is timed, the reset too, because the layout buffers
# it like any other input.
set max_port_delay [expr {0.2 * $clock_period}]
set min_port_delay 20
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $max_port_delay $unit_inputs
set_input_delay -clock clk -min $min_port_delay $unit_inputs
set_output_delay -clock clk -max $max_port_delay [all_outputs]
set_output_delay -clock clk -min $min_port_delay [all_outputs]
