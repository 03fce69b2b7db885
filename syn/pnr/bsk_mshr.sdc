
# bsk_mshr ports

# Time the ports from the unit's own clock tree
# After clock tree synthesis the unit's own insertion delay is far above the
# 150 ps that the budget assumes for a neighbour. Under the budget the register
# outputs (fill_way, fill_line) then missed setup by up to 332 ps, and inputs
# would miss hold at the registers behind them. A neighbour hangs off the same
# tree, so every port delay is counted from the clock at a fill-buffer write
# clock pin instead, which follows the insertion delay at each corner.
#
# The s_cresp_* ports reach the write pins of the fill-buffer macros with no
# logic between, and the macros ask for 50 ps of hold, 10 ps more than the
# earliest input arrival. Counted from the macro clock they show the same
# -10 ps as the stitched netlist at both corners, so the flow's hold repair
# adds the delay cells. Note that a path from an input straight to an output
# loses the insertion delay from its budget, because the required time of a
# port-to-port maximum delay does not follow the output's clock.
set unit_clock [lindex [get_pins {u_fill_buffer.g_macros.*u_macro/wclk}] 0]
set input_reference [list -reference_pin $unit_clock]
set output_reference [list -reference_pin $unit_clock]
set input_latency 0
set output_latency 0
set_input_delay -min $register_clock_to_output -clock core_clock {*}$input_reference \
  [all_inputs -no_clocks]
set_output_delay -min [expr {-$register_hold}] -clock core_clock {*}$output_reference [all_outputs]
