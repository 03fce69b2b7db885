# bsk_ssbf layout

# Halve the filter rows
# At full size (128 rows) the unit has 68,975 cells and 24 macros. With 64
# rows it has 38,208 cells and 12 fakeregfile_128x64 after synthesis of commit
# c703619.
export BSK_PNR_SIZE = 64 rows
export VERILOG_DEFINES = -DBSK_SSBF_ROW_W=6
