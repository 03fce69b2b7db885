
# bsk_l1_banks inputs

# Count the input delays from a bank clock
# The clock tree of this 252 um die with 32 macros reaches the macros about
# 400 ps and the registers about 540 ps after the edge at the slow corner.
# Counted from a register, an input into a macro pin would be timed 140 ps
# late, which hides hold failures at the macros, so the inputs are counted
# from a bank macro clock pin instead.
set bank_clock [lindex [get_pins {g_data*u_macro/clk}] 0]
set input_reference [list -reference_pin $bank_clock]
set_input_delay -min $register_clock_to_output -clock core_clock {*}$input_reference \
  [all_inputs -no_clocks]
