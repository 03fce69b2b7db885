# Bushshrike-LSU unit budget

set clk_period 3000

# Wire margin
# Every path between units keeps this much of the period for the wires between
# them, as the stitched run of make synth requires.
set wire_margin 150

# Neighbour clock
# After clock tree synthesis the flow propagates the clock inside the unit,
# while a port delay is counted from the ideal edge. A neighbouring unit hangs
# off the same tree, so its flops see about the same insertion delay as this
# unit's own. Both figures come from the clock trees of the units laid out so
# far (bsk_csr reached about 140 ps at WC and 75 ps at BC).
set insertion_slow 150
set insertion_fast 60

# Minimum delays
# A neighbour launches an input earliest with the fast-corner insertion and
# captures an output latest with the slow-corner insertion. The clock-to-output
# and the hold time of a far-side register are those of the interface port
# timing.
set register_clock_to_output 40
set register_hold 20
set io_min_input [expr {$insertion_fast + $register_clock_to_output}]
set io_min_output [expr {-($insertion_slow + $register_hold)}]

# Maximum delays
# Setup binds at the slow corner, so the budget file adds the slow-corner
# insertion of the neighbour to every maximum delay once the clock is
# propagated. Before placement the clock is ideal and nothing is added. A unit
# with its own constraint file may count its input or output delays from one
# of its own clock pins instead, with nothing added.
set input_latency $insertion_slow
if {[info exists ::env(BSK_UNPLACED)]} {
  set input_latency 0
}
set output_latency $input_latency
set input_reference {}
set output_reference {}

# Clock
create_clock -name core_clock -period $clk_period [get_ports clk]

# Default port delays
# A unit without a budget file, such as a unit synthesized before the first
# stitched run, splits every boundary at half the period.
set io_boundary [expr {$clk_period / 2}]
set_input_delay -max [expr {$io_boundary + $input_latency + $wire_margin}] -clock core_clock \
  [all_inputs -no_clocks]
set_input_delay -min $io_min_input -clock core_clock [all_inputs -no_clocks]
set_output_delay -max [expr {$clk_period - $io_boundary - $output_latency}] -clock core_clock \
  [all_outputs]
set_output_delay -min $io_min_output -clock core_clock [all_outputs]

# Feedthrough paths
# The wire margin sits in the input delay, so a path from an input into a
# register ends that much before the edge. A path from an input straight to an
# output is given the margin back, because the margin belongs to the whole
# path and the unit at its end has already paid it. OpenSTA counts the input
# and the output delay inside a maximum delay from a port to a port.
set_max_delay [expr {$clk_period + $wire_margin}] -from [all_inputs -no_clocks] -to [all_outputs]

# Reset to outputs
# The budget file takes its boundary times from the data paths with the reset
# held inactive, so they do not bound a path from rst_n to an output. These
# paths are timed with the top's port delays in the stitched run of make synth
# and when the routed units are timed together.
set_false_path -from [get_ports rst_n] -to [all_outputs]

# Select the bits of a port named in the budget file
proc budget_ports {port first last} {
  if {$first eq "-"} {
    return [get_ports $port]
  }
  set names {}
  for {set bit $first} {$bit <= $last} {incr bit} {
    lappend names "$port\[$bit\]"
  }
  return [get_ports $names]
}

# Reset before placement
# The reset net has no buffer tree before placement, so its fan-out to every
# register is left out of timing until layout builds the tree.
if {[info exists ::env(BSK_UNPLACED)]} {
  set_false_path -from [get_ports rst_n] -to [all_registers -data_pins]
}
