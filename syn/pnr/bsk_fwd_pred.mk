# bsk_fwd_pred layout

# Quarter the predictor tables and halve the stamp table
# At full size (512 load and 128 store entries, 64 sets, SQ 128) the unit has
# 90,030 cells. With every table halved it still has 49,042 cells. With 128
# load and 32 store entries, 16 sets and the stamps of a 64-entry SQ, the
# smallest SQ that the RAM wrappers accept, it has 36,547 cells and 4
# fakeregfile_128x64 after synthesis of commit 8321066.
export BSK_PNR_SIZE = LD 128, ST 32, 16 sets, SQ 64
export VERILOG_DEFINES = -DBSK_LDPRED_W=7 -DBSK_STPRED_W=5 -DBSK_SSID_W=4 -DBSK_SQ_IDX_W=6
