# bsk_l1_banks layout

export BSK_PNR_SIZE = full

# Leave rows between the macros
# With the 2 um halo of config.mk the macro placer set the 32 macros in columns
# 4 um apart, which leaves no rows between them, and clock tree synthesis found
# no place for a leaf buffer under the bottom macro row (DPL-0036). A 4 um side
# halo gives 8 um channels with 4 um of rows.
export MACRO_PLACE_HALO = 4 2

# Pad the cells for pin access
# Most first-pass router violations of the units routed so far were M2
# end-of-line conflicts between pins of abutting cells. A free site on each side
# eases them, and the density follows the lower bound that the padding raises.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export PLACE_DENSITY_LB_ADDON = 0.20
