# bsk_ssbf layout

# Halve the filter rows
# At full size (128 rows) the unit has 68,975 cells and 24 macros. With 64
# rows it has 38,208 cells and 12 fakeregfile_128x64 after synthesis of commit
# c703619.
export BSK_PNR_SIZE = 64 rows
export VERILOG_DEFINES = -DBSK_SSBF_ROW_W=6

# Repair hold with a margin
# The s_rd_gran and s_gw_gran inputs reach the read address pins of the entry
# copies with little logic between, and the macros ask for 10 ps more hold than
# the earliest input arrival. The hold slack of the units routed so far fell by
# up to 11 ps from global routing, where the last repair runs, to sign-off, so
# the repair aims 20 ps high.
export HOLD_SLACK_MARGIN = 20
