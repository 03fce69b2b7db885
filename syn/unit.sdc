# Bushshrike-LSU unit budget

set clk_period 3000

# Wire margin
# Every path between units keeps this much of the period for the wires between
# them, as the stitched run of make synth requires.
set wire_margin 150

# Far-side register
# Clock-to-output and hold time of the interface port timing
set register_clock_to_output 40
set register_hold 20

# Clock
create_clock -name core_clock -period $clk_period [get_ports clk]

# Count the port delays from the unit's own clock
# After clock tree synthesis the flow propagates the clock inside the unit,
# while a port delay counts from the ideal edge unless it names a reference
# pin. A neighbour hangs off the same tree, so every port delay is counted from
# the clock pin of one of the unit's registers, which follows the insertion
# delay at each corner. A fixed insertion cannot follow the corner, and taking
# the worst corner for each side asked about 90 ps of hold delay on every
# short path at the other corner. A unit with its own constraint file may name
# another clock pin for its inputs or outputs.
set unit_clock [lindex [all_registers -clock_pins] 0]
set input_reference [list -reference_pin $unit_clock]
set output_reference $input_reference

# Default port delays
# A unit without a budget file, such as a unit synthesized before the first
# stitched run, splits every boundary at half the period.
set io_boundary [expr {$clk_period / 2}]
set_input_delay -max [expr {$io_boundary + $wire_margin}] -clock core_clock \
  {*}$input_reference [all_inputs -no_clocks]
set_input_delay -min $register_clock_to_output -clock core_clock {*}$input_reference \
  [all_inputs -no_clocks]
set_output_delay -max [expr {$clk_period - $io_boundary}] -clock core_clock \
  {*}$output_reference [all_outputs]
set_output_delay -min [expr {-$register_hold}] -clock core_clock {*}$output_reference \
  [all_outputs]

# Feedthrough paths
# The wire margin sits in the input delay, so a path from an input into a
# register ends that much before the edge. A path from an input straight to an
# output is given the margin back, because the margin belongs to the whole
# path and is taken once, where the path ends in a register. OpenSTA counts
# the input and the output delay inside a maximum delay from a port to a port,
# and it adds the clock latency of the input's reference pin to the arrival
# but not that of the output to the required time, even with
# -ignore_clock_latency. The slow-corner insertion of the units laid out so
# far (bsk_csr about 140 ps, bsk_snoop 155 ps) is therefore added back once
# the clock is propagated.
set feedthrough_latency 150
if {[info exists ::env(BSK_UNPLACED)]} {
  set feedthrough_latency 0
}
set_max_delay [expr {$clk_period + $wire_margin + $feedthrough_latency}] \
  -from [all_inputs -no_clocks] -to [all_outputs]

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
