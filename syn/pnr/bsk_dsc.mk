# bsk_dsc layout

# Reduce the load queue and the sequence numbers
# At full size the unit has 28,186 cells, which do not route in useful time on
# two cores. A 64-entry load queue with 10-bit store sequence numbers leaves
# 8,632 cells after synthesis.
export BSK_PNR_SIZE = LQ 64, SSN 10
export VERILOG_DEFINES = -DBSK_LQ_IDX_W=6 -DBSK_SSN_W=10
