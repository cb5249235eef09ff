# Merenguix-PTR timing constraints

# Clock, 390.625 MHz
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

# Port budget
# The neighbours get 30% of the period on each side. The minimum delays are
# small but positive, so hold is checked against a fast neighbour.
set io_max [expr {0.30 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Reset
# rst_n clears only the two flops of the reset synchronizer, which release
# on the clock, so the port itself is asynchronous and has no timed path.
set_false_path -from [get_ports rst_n]

# The synchronized reset reaches every register through one unbuffered net
# until placement builds its tree, so recovery and removal are left out here
# and are added back before clock tree synthesis by syn/reset_timing.tcl.
set_false_path -to [all_registers -async_pins]
