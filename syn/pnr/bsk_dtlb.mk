# bsk_dtlb layout

# Reduce the entries and the PMP regions
# At full size the unit has 52,387 cells. With 16 entries and 4 PMP regions it
# still has 17,269 cells after synthesis, so it runs with 8 entries and 2
# regions, which leave 9,735 cells.
export BSK_PNR_SIZE = 8 entries, 2 PMP
export VERILOG_DEFINES = -DBSK_DTLB_N=8 -DBSK_PMP_N=2
