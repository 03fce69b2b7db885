# Clock pin placement

# Place the clock pin at the middle of the bottom edge
# The ports are left unbuffered, so the wire from a corner pin to the root
# buffer of the clock tree added about 55 ps of insertion delay.
set die_area [ord::get_die_area]
set middle [expr {([lindex $die_area 0] + [lindex $die_area 2]) / 2.0}]
set_io_pin_constraint -pin_names {clk} \
  -region "bottom:[expr {$middle - 2.0}]-[expr {$middle + 2.0}]"
