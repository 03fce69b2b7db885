# bsk_store_pipe layout

export BSK_PNR_SIZE = full

# Repair hold with a margin
# The last layout of this unit kept less than 2 ps of hold slack at sign-off,
# and the hold slack of the units routed so far fell by up to 11 ps between
# global routing, where the last repair runs, and sign-off.
export HOLD_SLACK_MARGIN = 20
