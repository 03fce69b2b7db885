# bsk_dtlb layout

# Reduce the entries and the wait table
# At full size (48 entries, 8 wait slots) the unit has 74,371 cells, and with 24
# entries it still has 54,689. Each wait slot pins at most one entry, so the
# DTLB needs more entries than slots, and the unit test misses six parts at
# once, which needs six slots. With 12 entries and 6 slots it has 38,446 cells
# after synthesis of commit 68a5cb6. With 13 entries it has 40,023.
export BSK_PNR_SIZE = 12 entries, 6 wait slots
export VERILOG_DEFINES = -DBSK_DTLB_N=12 -DBSK_DTLB_WAIT_N=6
