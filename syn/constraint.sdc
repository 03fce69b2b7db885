# Bushshrike-LSU constraints

set clock_period 3000
set io_max_delay 600
set io_min_delay 50

# Clock
create_clock -name core_clock -period $clock_period [get_ports clk]

# Port delays
set_input_delay -max $io_max_delay -clock core_clock [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock core_clock [all_outputs]
set_output_delay -min $io_min_delay -clock core_clock [all_outputs]
