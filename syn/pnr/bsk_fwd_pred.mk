# bsk_fwd_pred layout

# Reduce the predictor tables, the SSN slots and the sequence numbers
# At full size the unit has 96,869 cells. With 32 load entries, 16 store
# entries, 16 SSN slots and 10-bit store sequence numbers it has 6,503 cells
# after synthesis. The next larger step (64 and 32 entries, 32 slots) has
# 12,633.
export BSK_PNR_SIZE = LD 32, ST 16, SQ 16, SSN 10
export VERILOG_DEFINES = -DBSK_LDPRED_W=5 -DBSK_STPRED_W=4 -DBSK_SQ_IDX_W=4 -DBSK_SSN_W=10
