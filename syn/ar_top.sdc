# 425 MHz on clk, times in ps (the unit of the first Liberty file)
set clock_period 2352
create_clock -name clk -period $clock_period [get_ports clk]

# Data ports only: the reset is unbuffered before placement
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.2 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.2 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]
