# bsk_sb layout

# Halve the store buffer
# At full size (8 entries) the unit has 49,637 cells. With 4 entries it has
# 28,496 cells after synthesis of commit 271e81a.
export BSK_PNR_SIZE = 4 entries
export VERILOG_DEFINES = -DBSK_SB_W=2
