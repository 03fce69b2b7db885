# bsk_mshr layout

export BSK_PNR_SIZE = full

# Repair hold with a margin
# The s_cresp_* inputs of the fill buffer are timed from the macro clock in
# bsk_mshr.sdc and need delay cells. Hold repair runs on global-route
# parasitics, and the hold slack of the units routed so far fell by up to
# 11 ps from there to sign-off (bsk_ssn_tracker), so the repair aims 20 ps high.
export HOLD_SLACK_MARGIN = 20
export BSK_PNR_HOLD_PORTS = s_cresp_*

# Pad the cells for pin access
# Most first-pass router violations of the units routed so far were M2
# end-of-line conflicts between pins of abutting cells. A free site on each side
# eases them, and the density follows the lower bound that the padding raises.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export PLACE_DENSITY_LB_ADDON = 0.20
