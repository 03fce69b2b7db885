# bsk_l1_lookup layout

# Leave room beside the 16 tag macros
# At 40% utilization clock tree synthesis could not place a clock buffer
# between the macros (DPL-0036).
export BSK_PNR_SIZE = full
export CORE_UTILIZATION = 30
