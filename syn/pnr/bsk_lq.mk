# bsk_lq layout

export BSK_PNR_SIZE = full

# Repair hold with a margin
# Hold repair runs on global-route parasitics, and the hold slack of the units
# routed so far fell by up to 11 ps from there to sign-off, so the repair aims 20 ps high.
export HOLD_SLACK_MARGIN = 20
