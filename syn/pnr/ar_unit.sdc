# Unit constraints for layout, times in ps
set clock_period 2352
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays count from the clock as it arrives at a register of this unit,
# which stands in for the register of the neighbouring unit at the other end
# of the wire. That arrival follows the tree at each corner, so a hold check
# at the fast corner sees the fast tree on both sides. A virtual clock with
# one source latency for both corners left the stash outputs 58.5 ps short of
# hold at the fast corner.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

# Every port but the clock is timed, the reset too, because the layout buffers
# it like any other input.
set max_port_delay [expr {0.2 * $clock_period}]
set min_port_delay 20
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $reference_pin -max $max_port_delay $unit_inputs
set_input_delay -clock clk -reference_pin $reference_pin -min $min_port_delay $unit_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $max_port_delay [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $min_port_delay [all_outputs]
