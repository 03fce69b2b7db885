
# bsk_mshr ports

# Count the port delays from a fill-buffer clock
# The s_cresp_* ports reach the write pins of the fill-buffer macros with no
# logic between, and the macros ask for 50 ps of hold, 10 ps more than the
# earliest input arrival. Counted from a fill-buffer write clock pin they show
# the same -10 ps as the stitched netlist at both corners, so the flow's hold
# repair adds the delay cells. Counted from a register whose clock arrives
# earlier they would pass without them.
set unit_clock [lindex [get_pins {u_fill_buffer.g_macros.*u_macro/wclk}] 0]
set input_reference [list -reference_pin $unit_clock]
set output_reference $input_reference
set_input_delay -min $register_clock_to_output -clock core_clock {*}$input_reference \
  [all_inputs -no_clocks]
set_output_delay -min [expr {-$register_hold}] -clock core_clock {*}$output_reference \
  [all_outputs]
