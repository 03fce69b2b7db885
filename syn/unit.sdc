# Bushshrike-LSU unit budget

set clk_period 3000

# Port budget
# A unit timed alone sees its neighbours only through this budget. Every input
# arrives and every output is taken 40% of the period away from the unit edge.
# The stitched netlist under bsk_lsu is timed with the top's own port delays.
set io_max_delay [expr {0.4 * $clk_period}]

# Neighbour clock
# After clock tree synthesis the flow propagates the clock inside the unit,
# while a port delay is counted from the ideal edge. A neighbouring unit hangs
# off the same tree, so its flops see about the same insertion delay as this
# unit's own. The figure cannot follow the corner, so each side takes the
# corner where its hold check is tightest: inputs the slow-corner insertion
# (capture clock latest) and outputs the fast-corner insertion (launch clock
# earliest). Both come from the clock trees of the units laid out so far.
set insertion_slow 150
set insertion_fast 60

# Minimum delays
# The 40 ps clock-to-output and the 20 ps hold time of a far-side register
# are those of the interface port timing, moved to the neighbour's clock.
set io_min_input [expr {$insertion_slow + 40}]
set io_min_output [expr {-($insertion_fast + 20)}]

# Feedthrough budget
# A path from an input straight to an output has no register at either unit
# edge, so the two 40% budgets would leave it 600 ps. It gets the 1.8 ns that
# the interface port timing leaves inside a block between two registers, and
# the stitched run of make synth times it end to end with its real neighbours.
set feedthrough_inside [expr {$clk_period - 2 * 0.2 * $clk_period}]

# Clock
create_clock -name core_clock -period $clk_period [get_ports clk]

# Port delays
set_input_delay -max $io_max_delay -clock core_clock [all_inputs -no_clocks]
set_input_delay -min $io_min_input -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock core_clock [all_outputs]
set_output_delay -min $io_min_output -clock core_clock [all_outputs]

# Feedthrough paths
# OpenSTA counts the input and the output delay inside a set_max_delay from a
# port to a port, so both are added back to the figure.
set_max_delay [expr {$io_max_delay + $feedthrough_inside + $io_max_delay}] \
  -from [all_inputs -no_clocks] -to [all_outputs]

# Reset before placement
# The reset net has no buffer tree before placement, so its fan-out to every
# register is left out of timing until layout builds the tree.
if {[info exists ::env(BSK_UNPLACED)]} {
  set_false_path -from [get_ports rst_n] -to [all_registers -data_pins]
}
