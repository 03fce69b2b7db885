# bsk_ssbf layout

# Reduce the filter rows and the sequence numbers
# At full size the unit has 68,975 cells and 24 macros. With 10-bit store
# sequence numbers, 32 rows leave 13,204 cells and 16 rows leave 8,183 cells
# and 3 fakeregfile_128x64 after synthesis. It runs with 16 rows to keep its
# routing time near that of the other reduced units.
export BSK_PNR_SIZE = 16 rows, SSN 10
export VERILOG_DEFINES = -DBSK_SSBF_ROW_W=4 -DBSK_SSN_W=10
