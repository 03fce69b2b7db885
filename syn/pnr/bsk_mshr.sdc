
# bsk_mshr fill-buffer inputs

# Time the fill-buffer inputs from the macro clock
# The s_cresp_* ports reach the write pins of the fill-buffer macros with no
# logic between, and the macros ask for 50 ps of hold, 10 ps more than the
# earliest input arrival after the launching clock edge. The budget's 190 ps
# minimum assumes the slow-corner insertion delay, which hides this at the
# fast corner. These ports are timed from the clock at a fill-buffer write
# clock pin instead, which follows the corner, so the flow's hold repair sees
# the same -10 ps as the stitched netlist at both corners and adds the delay.
# OpenSTA keeps one reference pin per port for both delays, so the maximum
# delay moves to the macro clock too.
set fill_clock [lindex [get_pins {u_fill_buffer.g_macros.*u_macro/wclk}] 0]
set fill_ports [get_ports s_cresp_*]
set_input_delay -max $io_max_delay -clock core_clock -reference_pin $fill_clock $fill_ports
set_input_delay -min [expr {$io_min_input - $insertion_slow}] -clock core_clock \
  -reference_pin $fill_clock $fill_ports
