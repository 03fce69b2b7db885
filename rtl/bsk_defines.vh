// Bushshrike-LSU shared definitions

`ifndef BSK_DEFINES_VH
`define BSK_DEFINES_VH

// Store sequence numbers
`ifndef BSK_SSN_W
`define BSK_SSN_W 20
`endif

// Data and address widths
`define BSK_XLEN 64
`define BSK_VA_W 64
`define BSK_PA_W 48
`define BSK_PC_W 64
`define BSK_IMM_W 12
`define BSK_ASID_W 16
`define BSK_LINE_W 42
`define BSK_GRAN_W 45
`define BSK_PAGE_OFF_W 12
`define BSK_VPN_W 52
`define BSK_PPN_W 44

// Load queue
`ifndef BSK_LQ_IDX_W
`define BSK_LQ_IDX_W 8
`endif
`define BSK_LQ_N (1 << `BSK_LQ_IDX_W)
`define BSK_LQ_PTR_W (`BSK_LQ_IDX_W + 1)

// Store queue
`ifndef BSK_SQ_IDX_W
`define BSK_SQ_IDX_W 7
`endif
`define BSK_SQ_N (1 << `BSK_SQ_IDX_W)

// Checkpoints
`define BSK_CKPT_N 16
`define BSK_CKPT_W 4
`ifndef BSK_CKPT_MAX_LD
`define BSK_CKPT_MAX_LD 128
`endif
`ifndef BSK_CKPT_MAX_ST
`define BSK_CKPT_MAX_ST 64
`endif

// Dispatch group
`define BSK_DISP_SLOTS 3
`define BSK_SLOT_W 2

// SSBF
`define BSK_EVT_W 3
`ifndef BSK_SSBF_ROW_W
`define BSK_SSBF_ROW_W 7
`endif
`define BSK_SSBF_ROWS (1 << `BSK_SSBF_ROW_W)
`define BSK_SSBF_GRANS 8
`define BSK_STAMP_W (`BSK_SSN_W + `BSK_EVT_W)

// SSBF entry word
// A granule index is the line number above the 3-bit granule select. The entry
// holds a partial line tag, the youngest store with its byte mask, and the prior
// stamp that covers the other bytes.
`define BSK_SSBF_SEL_W 3
`define BSK_SSBF_MASK_W 8
`define BSK_SSBF_TAG_W 6
`define BSK_SSBF_PRIOR_LSB 0
`define BSK_SSBF_MASK_LSB (`BSK_SSBF_PRIOR_LSB + `BSK_SSN_W)
`define BSK_SSBF_SSN_LSB (`BSK_SSBF_MASK_LSB + `BSK_SSBF_MASK_W)
`define BSK_SSBF_TAG_LSB (`BSK_SSBF_SSN_LSB + `BSK_SSN_W)
`define BSK_SSBF_ENTRY_W (`BSK_SSBF_TAG_LSB + `BSK_SSBF_TAG_W)

// L1 data cache
`define BSK_L1_WAY_W 3
`define BSK_L1_WAYS 8
`define BSK_L1_SET_W 6
`define BSK_L1_SETS 64
`define BSK_L1_BANK_W 3
`define BSK_L1_BANKS 8
`define BSK_L1_TAG_W 36
`define BSK_L1_WORD_IDX_W 9
`ifndef BSK_MSHR_W
`define BSK_MSHR_W 5
`endif
`define BSK_MSHR_N (1 << `BSK_MSHR_W)
`define BSK_MSHR_KEEP_LIMIT 16
`define BSK_MSHR_KEEP_CNT_W 4
`define BSK_WBB_W 3
`define BSK_WBB_N 8
`ifndef BSK_SB_W
`define BSK_SB_W 3
`endif
`define BSK_SB_N (1 << `BSK_SB_W)
`define BSK_DR_SLOT_W 2
`define BSK_DR_SLOTS (1 << `BSK_DR_SLOT_W)

// L1 and coherence field positions
// The pseudo-LRU tree of a set keeps its root at bit 0, then the two level-1
// nodes, then the four level-2 nodes. The top way bit picks the root's side.
`define BSK_L1_LINE_LSB 6
`define BSK_L1_MASK_W 8
`define BSK_PLRU_ROOT 0
`define BSK_PLRU_LEVEL1 1
`define BSK_PLRU_LEVEL2 3
`define BSK_WAY_HALF_BIT 2
`define BSK_WAY_PAIR_BIT 1
`define BSK_WAY_ODD_BIT 0

// Cluster port
`define BSK_BEAT_W 256
`define BSK_CL_ID_W 5
`define BSK_SNP_ID_W 4
`define BSK_WB_ID_W 5

// Forwarding predictor
`ifndef BSK_LDPRED_W
`define BSK_LDPRED_W 9
`endif
`ifndef BSK_STPRED_W
`define BSK_STPRED_W 7
`endif
`define BSK_PCH_W 16
`ifndef BSK_SSID_W
`define BSK_SSID_W 6
`endif
`ifndef BSK_PRED_DECAY_W
`define BSK_PRED_DECAY_W 13
`endif
`define BSK_PRED_WAIT_MIN 1

// Re-execution result
`define BSK_RX_W 2
`define BSK_RX_MATCH 2'd0
`define BSK_RX_MISMATCH 2'd1
`define BSK_RX_RETRY 2'd2

// Ordering bits of LR, SC and AMO in the aux field
`define BSK_AUX_AQ 5
`define BSK_AUX_RL 4

// Verify pipe classes and items
`define BSK_VLD_W 3
`define BSK_VLD_CHECK 3'd0
`define BSK_VLD_PASS 3'd1
`define BSK_VLD_FENCE_WAIT 3'd2
`define BSK_VLD_FAULT 3'd3
`define BSK_VLD_WAIT 3'd4
`define BSK_VLD_PERFORM 3'd5
`define BSK_VST_W 2
`define BSK_VST_READY 2'd0
`define BSK_VST_FAULT 2'd1
`define BSK_VST_WAIT 2'd2
`define BSK_VITEM_W 2
`define BSK_VITEM_L0 2'd0
`define BSK_VITEM_L1 2'd1
`define BSK_VITEM_S 2'd2
`define BSK_VITEM_NONE 2'd3

// DTLB and PMP
`ifndef BSK_DTLB_N
`define BSK_DTLB_N 48
`endif
`define BSK_DTLB_W 6
`ifndef BSK_DTLB_WAIT_N
`define BSK_DTLB_WAIT_N 8
`endif
`ifndef BSK_PMP_N
`define BSK_PMP_N 16
`endif
`define BSK_PMP_ADDR_W 54

// Operation classes at dispatch and issue
`define BSK_OP_W 3
`define BSK_OP_LOAD 3'd0
`define BSK_OP_STORE 3'd1
`define BSK_OP_LR 3'd2
`define BSK_OP_SC 3'd3
`define BSK_OP_AMO 3'd4
`define BSK_OP_FENCE 3'd5
`define BSK_OP_SFENCE 3'd6

// Auxiliary operation field
`define BSK_AUX_W 8
`define BSK_AMO_SWAP 4'd0
`define BSK_AMO_ADD 4'd1
`define BSK_AMO_XOR 4'd2
`define BSK_AMO_AND 4'd3
`define BSK_AMO_OR 4'd4
`define BSK_AMO_MIN 4'd5
`define BSK_AMO_MAX 4'd6
`define BSK_AMO_MINU 4'd7
`define BSK_AMO_MAXU 4'd8

// L1 atomic port request kinds
`define BSK_AT_KIND_W 2
`define BSK_AT_AMO 2'd0
`define BSK_AT_SC 2'd1
`define BSK_AT_UCLD 2'd2

// Cycles a reserved line holds off snoops after the reservation is set
`define BSK_RESV_HOLD 64

// Atomics field positions
// Address bits are of the PA, the SFENCE.VMA bits of aux[3:0]
`define BSK_AT_LINE_LSB 6
`define BSK_AT_BANK_LSB 3
`define BSK_AT_GRAN_LSB 3
`define BSK_AT_HALF_BIT 2
`define BSK_AT_GRAN_LINE_LSB 3
`define BSK_AT_PARITY_BIT 0
`define BSK_AT_SF_VA_BIT 0
`define BSK_AT_SF_ASID_BIT 1

// Access size, log2 of bytes
`define BSK_SIZE_W 2
`define BSK_SIZE_B 2'd0
`define BSK_SIZE_H 2'd1
`define BSK_SIZE_W4 2'd2
`define BSK_SIZE_D 2'd3

// Load result status
`define BSK_RES_W 2
`define BSK_RES_DATA 2'd0
`define BSK_RES_REPLAY 2'd1
`define BSK_RES_FAULT 2'd2
`define BSK_RES_DEFER 2'd3

// Wake conditions of a replayed load
`define BSK_WAKE_W 3
`define BSK_WAKE_NOW 3'd0
`define BSK_WAKE_STORE 3'd1
`define BSK_WAKE_COMPLETE 3'd2
`define BSK_WAKE_FILL 3'd3
`define BSK_WAKE_TLB 3'd4
`define BSK_WAKE_MSHR 3'd5

// Exception causes
`define BSK_CAUSE_W 4
`define BSK_CAUSE_LD_MISALIGN 4'd4
`define BSK_CAUSE_LD_ACCESS 4'd5
`define BSK_CAUSE_ST_MISALIGN 4'd6
`define BSK_CAUSE_ST_ACCESS 4'd7
`define BSK_CAUSE_LD_PAGE 4'd13
`define BSK_CAUSE_ST_PAGE 4'd15

// Rollback request kinds
`define BSK_RBQ_W 2
`define BSK_RBQ_MISMATCH 2'd0
`define BSK_RBQ_SPLIT 2'd1
`define BSK_RBQ_FAULT 2'd2
`define BSK_RBQ_REFETCH 2'd3

// Privilege levels
`define BSK_PRIV_U 2'd0
`define BSK_PRIV_S 2'd1
`define BSK_PRIV_M 2'd3

// Walker reply
`define BSK_WALK_OK 2'd0
`define BSK_WALK_PAGE_FAULT 2'd1
`define BSK_WALK_ACCESS_FAULT 2'd2
`define BSK_WALK_RESERVED 2'd3

// Cluster request opcodes
`define BSK_CREQ_W 3
`define BSK_CREQ_READ_SHARED 3'd0
`define BSK_CREQ_READ_UNIQUE 3'd1
`define BSK_CREQ_CLEAN_UNIQUE 3'd2
`define BSK_CREQ_READ_NOSNOOP 3'd3
`define BSK_CREQ_WRITE_NOSNOOP 3'd4

// Cluster response opcodes
`define BSK_CRSP_W 3
`define BSK_CRSP_DATA 3'd0
`define BSK_CRSP_UPG_ACK 3'd1
`define BSK_CRSP_UNC_DATA 3'd2
`define BSK_CRSP_WR_ACK 3'd3
`define BSK_CRSP_WB_ACK 3'd4
`define BSK_CRSP_ERROR 3'd5

// Granted line states
`define BSK_GRANT_W 2
`define BSK_GRANT_S 2'd1
`define BSK_GRANT_E 2'd2
`define BSK_GRANT_M 2'd3

// Snoop opcodes
`define BSK_CSNP_W 1
`define BSK_CSNP_INVALIDATE 1'd0
`define BSK_CSNP_DOWNGRADE 1'd1

// Writeback channel opcodes
`define BSK_CWB_W 2
`define BSK_CWB_WRITEBACK 2'd0
`define BSK_CWB_SNP_DATA 2'd1
`define BSK_CWB_SNP_ACK 2'd2

// L1 line states
`define BSK_MESI_W 2
`define BSK_MESI_I 2'd0
`define BSK_MESI_S 2'd1
`define BSK_MESI_E 2'd2
`define BSK_MESI_M 2'd3

// Mode register fields
`define BSK_MODE_W 22
`define BSK_MODE_SSBD 0
`define BSK_MODE_PRED_OFF 1
`define BSK_MODE_PRED_FLUSH 2
`define BSK_MODE_DSC_OFF 3
`define BSK_MODE_SSBF_SIZE 5:4
`define BSK_MODE_SSBF_HASH 6
`define BSK_MODE_WAY_EN 15:8
`define BSK_MODE_MSHR_CAP 21:16
`define BSK_MODE_RESET 22'h20FF00

// CSR addresses
`define BSK_CSR_ADDR_W 12
`define BSK_CSR_MODE 12'h7C0
`define BSK_CSR_STATUS 12'h7C1
`define BSK_CSR_CNT_BASE 12'h7D0
`define BSK_CNT_N 16
// The delayed-load counter lies outside the block of sixteen
`define BSK_CSR_CNT_DLAY 12'h7E1

// Commit, verify and mode fields
// LQ index: the parity bit picks the bank and the load pipe, the rest the row
`define BSK_LQ_PARITY 0
`define BSK_LQ_ROW_LSB 1
// Physical address: granule and line numbers
`define BSK_PA_GRAN_LSB 3
`define BSK_PA_LINE_LSB 6
// PC bit where the stored PC hash starts
`define BSK_PCH_LSB 1
// FENCE sets in the aux field
`define BSK_AUX_FENCE_PO 6
`define BSK_AUX_FENCE_PW 4
`define BSK_AUX_FENCE_SR 1
// AMO function in the aux field
`define BSK_AMO_FUNC_W 4
`define BSK_AUX_AMO_FUNC_LSB 0
// Mode bits below WAY_EN, stored as written apart from PRED_FLUSH and bit 7
`define BSK_MODE_LOW 7:0
`define BSK_MODE_LOW_STORED 8'h7B
// Status bits above the mode copy
`define BSK_STATUS_CHANGE_BUSY 32
`define BSK_STATUS_FLUSH_BUSY 33
`define BSK_STATUS_BUS_ERROR 34
// Event counters by address offset
`define BSK_CNT_SEL_W 5
`define BSK_CNT_LOAD 0
`define BSK_CNT_RPLY 1
`define BSK_CNT_REXE 2
`define BSK_CNT_MISM 3
`define BSK_CNT_SLNT 4
`define BSK_CNT_PMIS 5
`define BSK_CNT_SPLT 6
`define BSK_CNT_SRST 7
`define BSK_CNT_MISS 8
`define BSK_CNT_MODE 9
`define BSK_CNT_STOR 10
`define BSK_CNT_RMIS 11
`define BSK_CNT_RFLT 12
`define BSK_CNT_RREF 13
`define BSK_CNT_ROLL 14
`define BSK_CNT_FLSH 15
`define BSK_CNT_DLAY 16
// SQ address words: forwarding copies, verify copy and store buffer copy
`define BSK_SQW_PADDR 0
`define BSK_SQW_PADDR2 `BSK_PA_W
`define BSK_SQW_SPLIT (2 * `BSK_PA_W)
`define BSK_SQW_FW_SPLIT `BSK_PA_W
`define BSK_SQW_CAUSE (2 * `BSK_PA_W + 1)
`define BSK_SQW_TVAL (2 * `BSK_PA_W + 1 + `BSK_CAUSE_W)
`define BSK_SQW_UNCACHED (2 * `BSK_PA_W + 1)

// DTLB fields
`define BSK_SATP_MODE 63:60
`define BSK_SATP_ASID 59:44
`define BSK_PTE_V 0
`define BSK_PTE_R 1
`define BSK_PTE_W 2
`define BSK_PTE_X 3
`define BSK_PTE_U 4
`define BSK_PTE_G 5
`define BSK_PTE_A 6
`define BSK_PTE_D 7
`define BSK_PTE_PPN 53:10
// Sign bits of canonical Sv39 and Sv48 addresses
`define BSK_SV39_SIGN 38
`define BSK_SV48_SIGN 47
// VPN bits per page-table level
`define BSK_VPN_LEVEL_W 9

// PMP configuration byte
`define BSK_PMPCFG_W 8
`define BSK_PMPCFG_READ 0
`define BSK_PMPCFG_WRITE 1
`define BSK_PMPCFG_MODE_LSB 3
`define BSK_PMPCFG_MODE_W 2
`define BSK_PMPCFG_LOCK 7
// PMP addresses count 4-byte words
`define BSK_PMP_WORD_LSB 2

// Pipe and store buffer address fields
`define BSK_ADDR_BYTE 2:0
`define BSK_ADDR_BANK 5:3
`define BSK_ADDR_LINE_OFF 5:0
`define BSK_ADDR_SET 11:6
`define BSK_ADDR_WORD_LSB 3
`define BSK_ADDR_LINE_LSB 6
`define BSK_ADDR_TAG_LSB 12
`define BSK_WORD_BYTES 8
`define BSK_ACCESS_LEN_W 4

// Byte masks of an access over its two granules, the second granule above
`define BSK_SPAN_W (2 * `BSK_SSBF_MASK_W)

// Load data bits by access size, for sign extension
`define BSK_BITS_B 8
`define BSK_BITS_H 16
`define BSK_BITS_W4 32

// Store buffer line data
`define BSK_BYTE_W 8
`define BSK_LINE_BYTES 64

// PMA region bounds as PA bit positions
// I/O lies below 2^28, cacheable memory from 2^31 up to 2^39.
`define BSK_PMA_IO_TOP 28
`define BSK_PMA_MEM_BASE 31
`define BSK_PMA_MEM_TOP 39

// Verify pipe records
// A load record holds one LQ entry, a store record one SQ entry, both packed
// from bit 0 in the order below.
`define BSK_VREC_CLASS 0
`define BSK_VREC_PTR (`BSK_VREC_CLASS + `BSK_VLD_W)
`define BSK_VREC_OLDER (`BSK_VREC_PTR + `BSK_LQ_PTR_W)
`define BSK_VREC_NVUL_SSN (`BSK_VREC_OLDER + `BSK_SSN_W)
`define BSK_VREC_NVUL_EVT (`BSK_VREC_NVUL_SSN + `BSK_SSN_W)
`define BSK_VREC_SPLIT (`BSK_VREC_NVUL_EVT + `BSK_EVT_W)
`define BSK_VREC_CKPT (`BSK_VREC_SPLIT + 1)
`define BSK_VREC_PC (`BSK_VREC_CKPT + `BSK_CKPT_W)
`define BSK_VREC_SIZE (`BSK_VREC_PC + `BSK_PCH_W)
`define BSK_VREC_SIGNED (`BSK_VREC_SIZE + `BSK_SIZE_W)
`define BSK_VREC_PADDR (`BSK_VREC_SIGNED + 1)
`define BSK_VREC_PADDR2 (`BSK_VREC_PADDR + `BSK_PA_W)
`define BSK_VREC_VALUE (`BSK_VREC_PADDR2 + `BSK_PA_W)
`define BSK_VREC_CAUSE (`BSK_VREC_VALUE + `BSK_XLEN)
`define BSK_VREC_OP (`BSK_VREC_CAUSE + `BSK_CAUSE_W)
`define BSK_VREC_AUX (`BSK_VREC_OP + `BSK_OP_W)
`define BSK_VREC_W (`BSK_VREC_AUX + `BSK_AUX_W)
`define BSK_VSREC_CLASS 0
`define BSK_VSREC_SSN (`BSK_VSREC_CLASS + `BSK_VST_W)
`define BSK_VSREC_SPLIT (`BSK_VSREC_SSN + `BSK_SSN_W)
`define BSK_VSREC_GRAN (`BSK_VSREC_SPLIT + 1)
`define BSK_VSREC_GRAN2 (`BSK_VSREC_GRAN + `BSK_GRAN_W)
`define BSK_VSREC_CKPT (`BSK_VSREC_GRAN2 + `BSK_GRAN_W)
`define BSK_VSREC_CAUSE (`BSK_VSREC_CKPT + `BSK_CKPT_W)
`define BSK_VSREC_TVAL (`BSK_VSREC_CAUSE + `BSK_CAUSE_W)
`define BSK_VSREC_BYTES (`BSK_VSREC_TVAL + `BSK_XLEN)
`define BSK_VSREC_W (`BSK_VSREC_BYTES + 16)

`endif
