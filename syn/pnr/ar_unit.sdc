# Unit constraints for layout, times in ps
set clock_period 2352
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays count from the clock at the registers of the neighbouring unit,
# whose tree is taken to be like this one's. They are given on a virtual
# clock, which the layout aligns with the arrival of clk at the registers.
# Against the bare clk port the 20 ps minimum left 2,521 hold violations at
# the inputs of the LPM pipeline behind a 149 ps tree.
create_clock -name clk_port -period $clock_period

# Every port but the clock is timed, the reset too, because the layout buffers
# it like any other input.
set max_port_delay [expr {0.2 * $clock_period}]
set min_port_delay 20
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_port -max $max_port_delay $unit_inputs
set_input_delay -clock clk_port -min $min_port_delay $unit_inputs
set_output_delay -clock clk_port -max $max_port_delay [all_outputs]
set_output_delay -clock clk_port -min $min_port_delay [all_outputs]
