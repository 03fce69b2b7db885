
# bsk_l1_banks inputs

# Time the inputs from the unit's own clock tree
# The clock tree of this 252 um die with 32 macros is far longer than the
# 150 ps that the budget assumes for a neighbour, so 2,395 endpoints behind
# the inputs missed hold after clock tree synthesis, and the hold repair
# stopped at its buffer limit (RSZ-0060). A neighbour hangs off the
# same tree, so the input delays are counted from the clock at a bank macro
# instead, which follows the insertion delay at each corner. OpenSTA keeps one
# reference pin per port, so the maximum delay moves with it. Note that a path
# from an input straight to an output then loses the insertion delay from its
# budget, because the required time of a port-to-port maximum delay does not
# follow the output's clock.
set bank_clock [lindex [get_pins {g_data*u_macro/clk}] 0]
set input_reference [list -reference_pin $bank_clock]
set input_latency 0
set_input_delay -min $register_clock_to_output -clock core_clock {*}$input_reference \
  [all_inputs -no_clocks]
