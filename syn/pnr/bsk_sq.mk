# bsk_sq layout

# Reduce the store queue and the sequence numbers
# At full size the unit has 36,100 cells. A 64-entry queue is the smallest
# the RAM wrapper accepts, because a 32-entry verify address array has 5,280
# bits, too many for flops and too shallow for a macro. With 10-bit store
# sequence numbers the unit has 13,989 cells and 10 fakeregfile_64x64 after
# synthesis.
export BSK_PNR_SIZE = SQ 64, SSN 10
export VERILOG_DEFINES = -DBSK_SQ_IDX_W=6 -DBSK_SSN_W=10
