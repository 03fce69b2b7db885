# Bushshrike-LSU constraints

set clk_period 3000

# Port budget
# Every unit is timed on its own, so each input arrives and each output is
# taken 40% of the period away from the unit edge. A path that crosses units is
# covered only by these budgets and is never timed whole.
set io_max_delay [expr {0.4 * $clk_period}]
set io_min_delay 50

# Clock
create_clock -name core_clock -period $clk_period [get_ports clk]

# Port delays
set_input_delay -max $io_max_delay -clock core_clock [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock core_clock [all_outputs]
set_output_delay -min $io_min_delay -clock core_clock [all_outputs]
