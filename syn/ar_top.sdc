# 425 MHz on clk, times in ps (the unit of the first Liberty file)
set clock_period 2352
create_clock -name clk -period $clock_period [get_ports clk]

# Every input but the clock, rst_n included
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.2 * $clock_period}] $inputs
set_input_delay -clock clk -min 20 $inputs
set_output_delay -clock clk -max [expr {0.2 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]
