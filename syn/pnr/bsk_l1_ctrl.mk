# bsk_l1_ctrl layout

export BSK_PNR_SIZE = full

# Pad the cells for pin access
# Most first-pass router violations of the units routed so far were M2
# end-of-line conflicts between pins of abutting cells. A free site on each side
# eases them, and the density follows the lower bound that the padding raises.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export PLACE_DENSITY_LB_ADDON = 0.20
