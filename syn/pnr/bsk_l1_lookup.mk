# bsk_l1_lookup layout

export BSK_PNR_SIZE = full

# Leave room beside the 16 tag macros
# With a 2 um side halo at 40% utilization, clock tree synthesis found no place
# for a clock buffer between the macros (DPL-0036). A 4 um side halo keeps
# rows between them at the default utilization.
export MACRO_PLACE_HALO = 4 2

export IO_CONSTRAINTS = $(BSK_ROOT)/syn/pnr/clock_pin.tcl

# Repair hold with a margin
# The tag write inputs reach the macro pins with no logic between, and their
# hold slack fell by 18 ps between global routing, where the last repair runs,
# and sign-off.
export HOLD_SLACK_MARGIN = 30
