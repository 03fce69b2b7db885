# bsk_l1_probe layout

export BSK_PNR_SIZE = full
export IO_CONSTRAINTS = $(BSK_ROOT)/syn/pnr/clock_pin.tcl

# Repair hold with a margin
# The tag write inputs reach the macro pins with no logic between, and their
# hold slack fell by 18 ps between global routing, where the last repair runs,
# and sign-off.
export HOLD_SLACK_MARGIN = 30
