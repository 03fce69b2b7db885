// Bushshrike-LSU top

`include "bsk_defines.vh"

module bsk_lsu (
    input wire clk,
    input wire rst_n,

    // Dispatch
    input  wire [              `BSK_DISP_SLOTS-1:0] s_disp_valid,
    input  wire [    `BSK_DISP_SLOTS*`BSK_OP_W-1:0] s_disp_op,
    input  wire [  `BSK_DISP_SLOTS*`BSK_SIZE_W-1:0] s_disp_size,
    input  wire [              `BSK_DISP_SLOTS-1:0] s_disp_signed,
    input  wire [   `BSK_DISP_SLOTS*`BSK_AUX_W-1:0] s_disp_aux,
    input  wire [    `BSK_DISP_SLOTS*`BSK_PC_W-1:0] s_disp_pc,
    input  wire                                     s_disp_ckpt_valid,
    input  wire [                  `BSK_SLOT_W-1:0] s_disp_ckpt_slot,
    output wire                                     s_disp_ready,
    output wire                                     s_disp_ckpt_full,
    output wire [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] s_disp_lq_ptr,
    output wire [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn,
    output wire [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn_older,
    output wire [              `BSK_DISP_SLOTS-1:0] s_disp_silent,
    output wire [                  `BSK_CKPT_W-1:0] s_disp_ckpt_id,

    // Prediction
    output wire [           `BSK_DISP_SLOTS-1:0] m_pred_valid,
    output wire [           `BSK_DISP_SLOTS-1:0] m_pred_hit,
    output wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] m_pred_ssn,

    // Load issue
    input  wire [                1:0] s_ld_valid,
    output wire [                1:0] s_ld_ready,
    input  wire [2*`BSK_LQ_IDX_W-1:0] s_ld_lq_idx,
    input  wire [    2*`BSK_OP_W-1:0] s_ld_op,
    input  wire [  2*`BSK_SIZE_W-1:0] s_ld_size,
    input  wire [                1:0] s_ld_signed,
    input  wire [   2*`BSK_SSN_W-1:0] s_ld_ssn_older,
    input  wire [                1:0] s_ld_pred_hit,
    input  wire [   2*`BSK_SSN_W-1:0] s_ld_pred_ssn,
    input  wire [    2*`BSK_VA_W-1:0] s_ld_base,
    input  wire [   2*`BSK_IMM_W-1:0] s_ld_imm,
    input  wire [  2*`BSK_ASID_W-1:0] s_ld_asid,

    // Load result
    output wire [                1:0] m_ldr_valid,
    output wire [2*`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx,
    output wire [   2*`BSK_RES_W-1:0] m_ldr_status,
    output wire [    2*`BSK_XLEN-1:0] m_ldr_data,
    output wire [ 2*`BSK_CAUSE_W-1:0] m_ldr_cause,
    output wire [  2*`BSK_WAKE_W-1:0] m_ldr_wake,
    output wire [   2*`BSK_SSN_W-1:0] m_ldr_wake_arg,

    // Store issue
    input  wire                   s_sta_valid,
    output wire                   s_sta_ready,
    input  wire [ `BSK_SSN_W-1:0] s_sta_ssn,
    input  wire [`BSK_SIZE_W-1:0] s_sta_size,
    input  wire [  `BSK_VA_W-1:0] s_sta_base,
    input  wire [ `BSK_IMM_W-1:0] s_sta_imm,
    input  wire                   s_std_valid,
    output wire                   s_std_ready,
    input  wire [ `BSK_SSN_W-1:0] s_std_ssn,
    input  wire [  `BSK_XLEN-1:0] s_std_data,

    // Wake
    output wire [             1:0] m_wake_st_valid,
    output wire [2*`BSK_SSN_W-1:0] m_wake_st_ssn,
    output wire                    m_wake_fill_valid,
    output wire [ `BSK_MSHR_W-1:0] m_wake_fill_mshr,
    output wire                    m_wake_tlb,
    output wire                    m_wake_mshr_free,

    // Replay result
    output wire [                1:0] m_rpl_valid,
    output wire [2*`BSK_LQ_IDX_W-1:0] m_rpl_lq_idx,
    output wire [    2*`BSK_XLEN-1:0] m_rpl_data,

    // Checkpoints
    input wire                   s_ckpt_rb_valid,
    input wire [`BSK_CKPT_W-1:0] s_ckpt_rb_id,
    input wire                   s_ckpt_retire,

    // Horizon
    input wire                     s_hzn_valid,
    input wire [`BSK_LQ_PTR_W-1:0] s_hzn_lq_ptr,
    input wire [   `BSK_SSN_W-1:0] s_hzn_ssn,

    // Commit and rollback requests
    output wire [`BSK_LQ_PTR_W-1:0] m_cmt_lq_ptr,
    output wire [   `BSK_SSN_W-1:0] m_cmt_ssn_verify,
    output wire [   `BSK_SSN_W-1:0] m_cmt_ssn_complete,
    output wire                     m_cmt_performed,
    output wire                     m_rbq_valid,
    output wire [   `BSK_RBQ_W-1:0] m_rbq_kind,
    output wire [  `BSK_CKPT_W-1:0] m_rbq_ckpt,
    output wire [`BSK_LQ_PTR_W-1:0] m_rbq_lq_ptr,
    output wire [   `BSK_SSN_W-1:0] m_rbq_ssn,
    output wire [ `BSK_CAUSE_W-1:0] m_rbq_cause,
    output wire [    `BSK_XLEN-1:0] m_rbq_tval,

    // Translation state
    input wire [                           1:0] s_priv,
    input wire [                 `BSK_XLEN-1:0] s_satp,
    input wire                                  s_mprv,
    input wire [                           1:0] s_mpp,
    input wire                                  s_sum,
    input wire                                  s_mxr,
    input wire [              `BSK_PMP_N*8-1:0] s_pmpcfg,
    input wire [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] s_pmpaddr,

    // Walker
    output wire                   m_walk_valid,
    input  wire                   m_walk_ready,
    output wire [ `BSK_VPN_W-1:0] m_walk_vpn,
    output wire [`BSK_ASID_W-1:0] m_walk_asid,
    input  wire                   s_walkr_valid,
    input  wire [  `BSK_XLEN-1:0] s_walkr_pte,
    input  wire [            1:0] s_walkr_level,
    input  wire [            1:0] s_walkr_fault,

    // CSR port
    input  wire                       s_csr_valid,
    output wire                       s_csr_ready,
    input  wire                       s_csr_write,
    input  wire [`BSK_CSR_ADDR_W-1:0] s_csr_addr,
    input  wire [      `BSK_XLEN-1:0] s_csr_wdata,
    output wire                       s_csr_rvalid,
    output wire [      `BSK_XLEN-1:0] s_csr_rdata,
    output wire                       s_csr_error,

    // Cluster request
    output wire                       m_creq_valid,
    input  wire                       m_creq_ready,
    output wire [    `BSK_CREQ_W-1:0] m_creq_op,
    output wire [   `BSK_CL_ID_W-1:0] m_creq_id,
    output wire [      `BSK_PA_W-1:0] m_creq_addr,
    output wire [    `BSK_SIZE_W-1:0] m_creq_size,
    output wire [      `BSK_XLEN-1:0] m_creq_data,
    output wire [`BSK_WORD_BYTES-1:0] m_creq_mask,

    // Cluster response
    input wire                    s_cresp_valid,
    input wire [ `BSK_CRSP_W-1:0] s_cresp_op,
    input wire [`BSK_CL_ID_W-1:0] s_cresp_id,
    input wire                    s_cresp_beat,
    input wire [`BSK_GRANT_W-1:0] s_cresp_state,
    input wire [ `BSK_BEAT_W-1:0] s_cresp_data,

    // Cluster snoop
    input  wire                     s_csnp_valid,
    output wire                     s_csnp_ready,
    input  wire [  `BSK_CSNP_W-1:0] s_csnp_op,
    input  wire [`BSK_SNP_ID_W-1:0] s_csnp_id,
    input  wire [    `BSK_PA_W-1:0] s_csnp_addr,

    // Cluster writeback
    output wire                    m_cwb_valid,
    input  wire                    m_cwb_ready,
    output wire [  `BSK_CWB_W-1:0] m_cwb_op,
    output wire [`BSK_WB_ID_W-1:0] m_cwb_id,
    output wire [   `BSK_PA_W-1:0] m_cwb_addr,
    output wire                    m_cwb_beat,
    output wire [ `BSK_BEAT_W-1:0] m_cwb_data,

    // Error interrupt
    output wire m_err_irq
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer SLOTS = `BSK_DISP_SLOTS;
  localparam integer PA = `BSK_PA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer MASK_W = `BSK_SSBF_MASK_W;
  localparam integer WORD_BYTES = `BSK_WORD_BYTES;
  localparam integer LEN_W = `BSK_ACCESS_LEN_W;
  localparam integer FUNC_W = `BSK_AMO_FUNC_W;

  // Tracker state
  wire [              SSN-1:0] ssn_dispatch;
  wire [              SSN-1:0] ssn_verify;
  wire [              SSN-1:0] ssn_complete;
  wire [              LQP-1:0] lq_tail;
  wire [              LQP-1:0] lq_commit;
  // The head pointer is a tracker output for its own testbench, no unit reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              LQP-1:0] lq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              SSN-1:0] head_ssn;
  wire                         disp_fire;
  wire [            SLOTS-1:0] disp_lq_alloc;
  wire [            SLOTS-1:0] disp_sq_alloc;
  wire [SLOTS*`BSK_CKPT_W-1:0] disp_slot_ckpt;
  wire                         ssbf_wrap_reset;

  // Rollback broadcast
  wire                         rb_valid;
  wire [              LQP-1:0] rb_lq_ptr;
  wire [              LQP-1:0] rb_old_lq_ptr;
  wire [              SSN-1:0] rb_ssn;
  wire [              SSN-1:0] rb_old_ssn;

  // Verify to tracker
  wire [                  1:0] vf_ld_commit_n;
  wire                         vf_st_commit;
  wire                         vf_performed;
  wire                         at_performed;

  // Store buffer to tracker and SSBF
  wire                         sb_cmp_valid;
  wire [              SSN-1:0] sb_cmp_ssn;
  wire                         sb_l1_ssn_valid;
  wire [              SSN-1:0] sb_l1_ssn;
  wire                         sb_full;
  wire                         sb_bus_error;
  wire [              SSN-1:0] elig_ssn;

  // Mode
  wire                         mode_ssbd;
  wire                         mode_pred_off;
  wire                         mode_pred_flush;
  wire                         mode_dsc_off;
  wire [                  1:0] mode_ssbf_size;
  wire                         mode_ssbf_hash;
  wire [     `BSK_L1_WAYS-1:0] mode_way_en;
  wire [        `BSK_MSHR_W:0] mode_mshr_cap;
  wire                         mode_ssbf_reset;
  wire                         mode_change;
  wire                         flush_busy;
  wire                         flush_done;

  // Verification wait and SPLIT decision
  wire                         vf_wait_valid;
  wire                         vf_wait_complete;
  wire                         vf_wait_load;
  wire [              SSN-1:0] vf_wait_ssn_older;
  wire [      `BSK_CKPT_W-1:0] vf_wait_ckpt;
  wire                         split_req;

  // Way flush port of the L1
  wire                         l1_fl_valid;
  wire [    `BSK_L1_SET_W-1:0] l1_fl_set;
  wire [    `BSK_L1_WAY_W-1:0] l1_fl_way;
  wire                         l1_fl_ready;
  wire                         l1_fl_done_valid;

  // SSBF event count and row events
  wire [       `BSK_EVT_W-1:0] evt_count;
  wire                         l1_ev_valid;
  wire                         l1_ev_row;
  wire [      `BSK_LINE_W-1:0] l1_ev_line;
  wire                         ssbf_reset_pulse;

  // LQ execute writes, one per load pipe
  wire [                  1:0] exe_valid;
  wire [            2*LQI-1:0] exe_lq_idx;
  wire [     2*`BSK_RES_W-1:0] exe_status;
  wire [             2*PA-1:0] exe_paddr;
  wire [             2*PA-1:0] exe_paddr2;
  wire [                  1:0] exe_split;
  wire [            2*SSN-1:0] exe_nvul_ssn;
  wire [     2*`BSK_EVT_W-1:0] exe_nvul_evt;
  wire [           2*XLEN-1:0] exe_value;
  wire [   2*`BSK_CAUSE_W-1:0] exe_cause;
  wire [                  1:0] exe_uncached;

  // LQ reads for verify
  wire [                  1:0] lqv_rd_en;
  wire [            2*LQI-1:0] lqv_rd_idx;
  wire [                  1:0] lqv_done;
  wire [      2*`BSK_OP_W-1:0] lqv_op;
  wire [    2*`BSK_SIZE_W-1:0] lqv_size;
  wire [                  1:0] lqv_signed;
  wire [     2*`BSK_AUX_W-1:0] lqv_aux;
  wire [     2*`BSK_PCH_W-1:0] lqv_pc;
  wire [    2*`BSK_CKPT_W-1:0] lqv_ckpt;
  wire [            2*SSN-1:0] lqv_ssn_older;
  wire [     2*`BSK_RES_W-1:0] lqv_status;
  wire [             2*PA-1:0] lqv_paddr;
  wire [             2*PA-1:0] lqv_paddr2;
  wire [                  1:0] lqv_split;
  wire [            2*SSN-1:0] lqv_nvul_ssn;
  wire [     2*`BSK_EVT_W-1:0] lqv_nvul_evt;
  wire [           2*XLEN-1:0] lqv_value;
  wire [   2*`BSK_CAUSE_W-1:0] lqv_cause;
  wire [                  1:0] lqv_uncached;

  // LQ reads for replay
  wire [                  1:0] lqr_rd_en;
  wire [            2*LQI-1:0] lqr_rd_idx;
  wire [                  1:0] lqr_value_valid;
  wire [           2*XLEN-1:0] lqr_value;

  // SQ writes from the store pipe
  wire                         sq_sta_wr_valid;
  wire [              SSN-1:0] sq_sta_wr_ssn;
  wire [               PA-1:0] sq_sta_wr_paddr;
  wire [               PA-1:0] sq_sta_wr_paddr2;
  wire                         sq_sta_wr_split;
  wire                         sq_sta_wr_uncached;
  wire                         sq_sta_wr_fault;
  wire [     `BSK_CAUSE_W-1:0] sq_sta_wr_cause;
  wire [             XLEN-1:0] sq_sta_wr_tval;
  wire                         sq_std_wr_valid;
  wire [              SSN-1:0] sq_std_wr_ssn;
  wire [             XLEN-1:0] sq_std_wr_data;

  // SQ forwarding reads, one per load pipe
  wire [                  1:0] fw_rd_en;
  wire [            2*SSN-1:0] fw_rd_ssn;
  wire [                  1:0] fw_ssn_match;
  wire [                  1:0] fw_addr_valid;
  wire [                  1:0] fw_data_valid;
  wire [      2*`BSK_OP_W-1:0] fw_op;
  wire [    2*`BSK_SIZE_W-1:0] fw_size;
  wire [             2*PA-1:0] fw_paddr;
  wire [                  1:0] fw_split;
  wire [           2*XLEN-1:0] fw_data;
  wire [                  1:0] fw_fault;

  // SQ read for verify
  wire                         sqv_rd_en;
  wire [              SSN-1:0] sqv_rd_ssn;
  wire                         sqv_addr_valid;
  wire                         sqv_data_valid;
  wire [        `BSK_OP_W-1:0] sqv_op;
  wire [      `BSK_SIZE_W-1:0] sqv_size;
  wire [      `BSK_CKPT_W-1:0] sqv_ckpt;
  wire [               PA-1:0] sqv_paddr;
  wire [               PA-1:0] sqv_paddr2;
  wire                         sqv_split;
  wire                         sqv_fault;
  wire [     `BSK_CAUSE_W-1:0] sqv_cause;
  wire [             XLEN-1:0] sqv_tval;

  // SQ read for the store buffer
  wire                         sbf_rd_en;
  wire [              SSN-1:0] sbf_rd_ssn;
  wire [        `BSK_OP_W-1:0] sbf_op;
  wire [      `BSK_SIZE_W-1:0] sbf_size;
  wire [               PA-1:0] sbf_paddr;
  wire [               PA-1:0] sbf_paddr2;
  wire                         sbf_split;
  wire                         sbf_uncached;
  wire [             XLEN-1:0] sbf_data;

  // Re-execution, one per load pipe
  wire [                  1:0] rx_valid;
  wire [                  1:0] rx_ready;
  wire [            2*LQI-1:0] rx_lq_idx;
  wire [    2*`BSK_SIZE_W-1:0] rx_size;
  wire [                  1:0] rx_signed;
  wire [             2*PA-1:0] rx_paddr;
  wire [             2*PA-1:0] rx_paddr2;
  wire [                  1:0] rx_split;
  wire [           2*XLEN-1:0] rx_value;
  wire [                  1:0] rxr_valid;
  wire [            2*LQI-1:0] rxr_lq_idx;
  wire [      2*`BSK_RX_W-1:0] rxr_status;
  wire [           2*XLEN-1:0] rxr_value;

  // SSBF ports
  wire [                  1:0] ssbf_rd_valid;
  wire [    2*`BSK_GRAN_W-1:0] ssbf_rd_gran;
  wire [         2*MASK_W-1:0] ssbf_rd_mask;
  wire [                  1:0] ssbf_rd_store;
  wire [           MASK_W-1:0] ssbf_gw_mask;
  wire [            2*SSN-1:0] ssbf_rd_ssn;
  wire [     2*`BSK_EVT_W-1:0] ssbf_rd_evt;
  wire                         ssbf_gw_valid;
  wire [      `BSK_GRAN_W-1:0] ssbf_gw_gran;
  wire [              SSN-1:0] ssbf_gw_ssn;

  // Predictor training
  wire                         train_valid;
  wire [       `BSK_PCH_W-1:0] train_pc;
  wire [              SSN-1:0] train_ssn;
  wire [              SSN-1:0] train_ssn_older;

  // DTLB lookups: ports 0 and 1 for the load pipes, 2 for the store pipe
  wire [                  2:0] lk_valid;
  wire [      3*`BSK_VA_W-1:0] lk_va;
  wire [                  2:0] lk_store;
  wire [                  2:0] lk_atomic;
  wire [          3*LEN_W-1:0] lk_len;
  wire [            3*SSN-1:0] lk_ssn;
  wire [            2*LQI-1:0] lk_lq_idx;
  wire [                  2:0] lk_part2;
  wire [                  2:0] lk_first;
  wire [                  2:0] lk_hit;
  wire [                  2:0] lk_miss;
  wire [      3*`BSK_PA_W-1:0] lk_pa;
  wire [                  2:0] lk_fault;
  wire [   3*`BSK_CAUSE_W-1:0] lk_cause;
  wire [                  2:0] lk_chk_fault;
  wire [   3*`BSK_CAUSE_W-1:0] lk_chk_cause;
  wire [                  2:0] lk_uncached;

  // L1 load ports
  wire [                  1:0] lp_s1_valid;
  wire [  2*`BSK_L1_SET_W-1:0] lp_s1_set;
  wire [                  1:0] lp_s2_valid;
  wire [  2*`BSK_L1_TAG_W-1:0] lp_s2_ptag;
  wire [                  1:0] lp_s2_hit;
  wire [  2*`BSK_L1_WAY_W-1:0] lp_s2_way;
  wire [                  1:0] lp_s2_mshr_hit;
  wire [    2*`BSK_MSHR_W-1:0] lp_s2_mshr_id;
  wire [                  1:0] lp_s2_err;
  wire [                  1:0] lp_s3_rd_valid;
  wire [  2*`BSK_L1_SET_W-1:0] lp_s3_set;
  wire [  2*`BSK_L1_WAY_W-1:0] lp_s3_way;
  wire [ 2*`BSK_L1_BANK_W-1:0] lp_s3_bank;
  wire [                  1:0] lp_s3_grant;
  wire [                  1:0] lp_s3_miss_valid;
  wire [    2*`BSK_LINE_W-1:0] lp_s3_miss_line;
  wire [                  1:0] lp_s3_miss_unique;
  wire [            2*LQI-1:0] lp_s3_lq_idx;
  wire [                  1:0] lp_s4_kept;
  wire [                  1:0] lp_s3_miss_ack;
  wire [    2*`BSK_MSHR_W-1:0] lp_s3_miss_id;
  wire [           2*XLEN-1:0] lp_s4_data;
  wire [                  1:0] lp_s4_cancel;

  // L1 store probe
  wire                         pf_s1_valid;
  wire [    `BSK_L1_SET_W-1:0] pf_s1_set;
  wire                         pf_s2_valid;
  wire [    `BSK_L1_TAG_W-1:0] pf_s2_ptag;
  wire                         pf_s2_hit;
  wire [      `BSK_MESI_W-1:0] pf_s2_state;
  wire                         pf_s3_valid;
  wire [      `BSK_LINE_W-1:0] pf_s3_line;
  wire                         pf_s3_upgrade;

  // L1 drain lanes
  wire [                  1:0] dr_req_valid;
  wire [    2*`BSK_LINE_W-1:0] dr_req_line;
  wire [ 2*`BSK_DR_SLOT_W-1:0] dr_req_slot;
  wire [                  1:0] dr_grant_valid;
  wire [  2*`BSK_L1_WAY_W-1:0] dr_grant_way;
  wire [                  1:0] dr_grant_error;
  wire [                  1:0] dr_wr_valid;
  wire [ 2*`BSK_DR_SLOT_W-1:0] dr_wr_slot;
  wire [ 2*`BSK_L1_BANK_W-1:0] dr_wr_bank;
  wire [           2*XLEN-1:0] dr_wr_data;
  wire [     2*WORD_BYTES-1:0] dr_wr_mask;
  wire [                  1:0] dr_wr_ready;
  wire [  2*`BSK_DR_SLOTS-1:0] dr_release;

  // L1 uncached store
  wire                         uc_valid;
  wire                         uc_ready;
  wire [               PA-1:0] uc_addr;
  wire [      `BSK_SIZE_W-1:0] uc_size;
  wire [             XLEN-1:0] uc_data;
  wire [       WORD_BYTES-1:0] uc_mask;
  wire                         uc_done_valid;
  wire                         uc_done_error;

  // Event counts
  wire [                  1:0] pred_miss;
  wire [                  1:0] ld_forward;
  wire [                  1:0] delay;
  wire [  2*`BSK_LQ_IDX_W-1:0] mark_lq_idx;
  wire [                  1:0] mark;
  wire [                  1:0] rpl_count;
  wire                         rx_started;
  wire                         vf_mismatch;
  // cnt_miss takes line requests from the cluster port, so the L1's own
  // allocation count, which runs ahead of the requests, is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  1:0] l1_miss_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Verify to the atomics unit
  wire                         at_start;
  wire [              LQP-1:0] at_start_ptr;
  wire [        `BSK_OP_W-1:0] at_start_op;
  wire [      `BSK_SIZE_W-1:0] at_start_size;
  wire                         at_start_signed;
  wire [           FUNC_W-1:0] at_start_func;
  wire [      `BSK_CKPT_W-1:0] at_start_ckpt;
  wire [              SSN-1:0] at_start_ssn_older;
  wire [               PA-1:0] at_start_paddr;
  wire [             XLEN-1:0] at_start_va;
  wire                         at_busy;
  wire                         at_commit;
  wire                         at_commit_store;
  wire                         at_stamp_valid;
  wire [      `BSK_GRAN_W-1:0] at_stamp_gran;
  wire [              SSN-1:0] at_stamp_ssn;
  wire                         at_rbq_valid;
  wire [       `BSK_RBQ_W-1:0] at_rbq_kind;
  wire [      `BSK_CKPT_W-1:0] at_rbq_ckpt;
  wire [              LQP-1:0] at_rbq_lq_ptr;
  wire [              SSN-1:0] at_rbq_ssn;
  wire [     `BSK_CAUSE_W-1:0] at_rbq_cause;
  wire [             XLEN-1:0] at_rbq_tval;
  wire                         at_cmp_valid;
  wire [              SSN-1:0] at_cmp_ssn;
  wire                         lr_commit;
  wire [      `BSK_LINE_W-1:0] lr_line;

  // Atomics unit to the load pipes and the DTLB
  wire [                  1:0] sqf_valid;
  wire [              SSN-1:0] sqf_ssn;
  wire [                  1:0] pr_valid;
  wire [                  1:0] pr_ready;
  wire [              LQI-1:0] pr_lq_idx;
  wire                         pr_fault;
  wire [     `BSK_CAUSE_W-1:0] pr_cause;
  wire [             XLEN-1:0] pr_data;
  wire                         pr_report;
  wire                         sf_valid;
  wire                         sf_use_va;
  wire                         sf_use_asid;
  wire [        `BSK_VA_W-1:0] sf_va;
  wire [      `BSK_ASID_W-1:0] sf_asid;

  // L1 atomic port
  wire                         at_valid;
  wire [   `BSK_AT_KIND_W-1:0] at_kind;
  wire [           FUNC_W-1:0] at_func;
  wire [        `BSK_PA_W-1:0] at_addr;
  wire [      `BSK_SIZE_W-1:0] at_size;
  wire [        `BSK_XLEN-1:0] at_data;
  wire                         resv_set;
  wire [      `BSK_LINE_W-1:0] resv_line;
  wire                         resv_clear;
  wire                         at_ready;
  wire                         at_done_valid;
  wire [        `BSK_XLEN-1:0] at_done_data;
  wire                         at_done_error;

  // SSN and checkpoint tracker
  bsk_ssn_tracker u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_disp_valid     (s_disp_valid),
      .s_disp_op        (s_disp_op),
      .s_disp_ckpt_valid(s_disp_ckpt_valid),
      .s_disp_ckpt_slot (s_disp_ckpt_slot),
      .s_disp_ready     (s_disp_ready),
      .s_disp_ckpt_full (s_disp_ckpt_full),
      .s_disp_lq_ptr    (s_disp_lq_ptr),
      .s_disp_ssn       (s_disp_ssn),
      .s_disp_ssn_older (s_disp_ssn_older),
      .s_disp_silent    (s_disp_silent),
      .s_disp_ckpt_id   (s_disp_ckpt_id),
      .disp_fire        (disp_fire),
      .disp_lq_alloc    (disp_lq_alloc),
      .disp_sq_alloc    (disp_sq_alloc),
      .disp_slot_ckpt   (disp_slot_ckpt),
      .s_ckpt_rb_valid  (s_ckpt_rb_valid),
      .s_ckpt_rb_id     (s_ckpt_rb_id),
      .s_ckpt_retire    (s_ckpt_retire),
      .rb_valid         (rb_valid),
      .rb_lq_ptr        (rb_lq_ptr),
      .rb_old_lq_ptr    (rb_old_lq_ptr),
      .rb_ssn           (rb_ssn),
      .rb_old_ssn       (rb_old_ssn),
      .vf_ld_commit_n   (vf_ld_commit_n),
      .vf_st_commit     (vf_st_commit),
      .vf_performed     (vf_performed),
      .sb_cmp_valid     (sb_cmp_valid),
      .sb_cmp_ssn       (sb_cmp_ssn),
      .at_cmp_valid     (at_cmp_valid),
      .at_cmp_ssn       (at_cmp_ssn),
      .ssn_dispatch     (ssn_dispatch),
      .ssn_verify       (ssn_verify),
      .ssn_complete     (ssn_complete),
      .lq_tail          (lq_tail),
      .lq_commit        (lq_commit),
      .lq_head          (lq_head),
      .head_ssn         (head_ssn),
      .ssbf_wrap_reset  (ssbf_wrap_reset)
  );

  assign m_cmt_lq_ptr       = lq_commit;
  assign m_cmt_ssn_verify   = ssn_verify;
  assign m_cmt_ssn_complete = ssn_complete;
  assign m_cmt_performed    = vf_performed;

  // Load queue
  bsk_lq u_lq (
      .clk             (clk),
      .rst_n           (rst_n),
      .disp_fire       (disp_fire),
      .disp_lq_alloc   (disp_lq_alloc),
      .disp_lq_ptr     (s_disp_lq_ptr),
      .disp_op         (s_disp_op),
      .disp_size       (s_disp_size),
      .disp_signed     (s_disp_signed),
      .disp_aux        (s_disp_aux),
      .disp_pc         (s_disp_pc),
      .disp_ckpt       (disp_slot_ckpt),
      .disp_ssn_older  (s_disp_ssn_older),
      .s_exe_valid     (exe_valid),
      .s_exe_lq_idx    (exe_lq_idx),
      .s_exe_status    (exe_status),
      .s_exe_paddr     (exe_paddr),
      .s_exe_paddr2    (exe_paddr2),
      .s_exe_split     (exe_split),
      .s_exe_nvul_ssn  (exe_nvul_ssn),
      .s_exe_nvul_evt  (exe_nvul_evt),
      .s_exe_value     (exe_value),
      .s_exe_cause     (exe_cause),
      .s_exe_uncached  (exe_uncached),
      .s_vr_rd_en      (lqv_rd_en),
      .s_vr_rd_idx     (lqv_rd_idx),
      .s_vr_done       (lqv_done),
      .s_vr_op         (lqv_op),
      .s_vr_size       (lqv_size),
      .s_vr_signed     (lqv_signed),
      .s_vr_aux        (lqv_aux),
      .s_vr_pc         (lqv_pc),
      .s_vr_ckpt       (lqv_ckpt),
      .s_vr_ssn_older  (lqv_ssn_older),
      .s_vr_status     (lqv_status),
      .s_vr_paddr      (lqv_paddr),
      .s_vr_paddr2     (lqv_paddr2),
      .s_vr_split      (lqv_split),
      .s_vr_nvul_ssn   (lqv_nvul_ssn),
      .s_vr_nvul_evt   (lqv_nvul_evt),
      .s_vr_value      (lqv_value),
      .s_vr_cause      (lqv_cause),
      .s_vr_uncached   (lqv_uncached),
      .s_rp_rd_en      (lqr_rd_en),
      .s_rp_rd_idx     (lqr_rd_idx),
      .s_rp_value_valid(lqr_value_valid),
      .s_rp_value      (lqr_value)
  );

  // Store queue
  bsk_sq u_sq (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_fire        (disp_fire),
      .disp_sq_alloc    (disp_sq_alloc),
      .disp_ssn         (s_disp_ssn),
      .disp_op          (s_disp_op),
      .disp_size        (s_disp_size),
      .disp_ckpt        (disp_slot_ckpt),
      .s_sta_wr_valid   (sq_sta_wr_valid),
      .s_sta_wr_ssn     (sq_sta_wr_ssn),
      .s_sta_wr_paddr   (sq_sta_wr_paddr),
      .s_sta_wr_paddr2  (sq_sta_wr_paddr2),
      .s_sta_wr_split   (sq_sta_wr_split),
      .s_sta_wr_uncached(sq_sta_wr_uncached),
      .s_sta_wr_fault   (sq_sta_wr_fault),
      .s_sta_wr_cause   (sq_sta_wr_cause),
      .s_sta_wr_tval    (sq_sta_wr_tval),
      .s_std_wr_valid   (sq_std_wr_valid),
      .s_std_wr_ssn     (sq_std_wr_ssn),
      .s_std_wr_data    (sq_std_wr_data),
      .m_wake_st_valid  (m_wake_st_valid),
      .m_wake_st_ssn    (m_wake_st_ssn),
      .s_fw_rd_en       (fw_rd_en),
      .s_fw_rd_ssn      (fw_rd_ssn),
      .s_fw_ssn_match   (fw_ssn_match),
      .s_fw_addr_valid  (fw_addr_valid),
      .s_fw_data_valid  (fw_data_valid),
      .s_fw_op          (fw_op),
      .s_fw_size        (fw_size),
      .s_fw_paddr       (fw_paddr),
      .s_fw_split       (fw_split),
      .s_fw_data        (fw_data),
      .s_fw_fault       (fw_fault),
      .s_vr_rd_en       (sqv_rd_en),
      .s_vr_rd_ssn      (sqv_rd_ssn),
      .s_vr_addr_valid  (sqv_addr_valid),
      .s_vr_data_valid  (sqv_data_valid),
      .s_vr_op          (sqv_op),
      .s_vr_size        (sqv_size),
      .s_vr_ckpt        (sqv_ckpt),
      .s_vr_paddr       (sqv_paddr),
      .s_vr_paddr2      (sqv_paddr2),
      .s_vr_split       (sqv_split),
      .s_vr_fault       (sqv_fault),
      .s_vr_cause       (sqv_cause),
      .s_vr_tval        (sqv_tval),
      .s_sbf_rd_en      (sbf_rd_en),
      .s_sbf_rd_ssn     (sbf_rd_ssn),
      .s_sbf_op         (sbf_op),
      .s_sbf_size       (sbf_size),
      .s_sbf_paddr      (sbf_paddr),
      .s_sbf_paddr2     (sbf_paddr2),
      .s_sbf_split      (sbf_split),
      .s_sbf_uncached   (sbf_uncached),
      .s_sbf_data       (sbf_data)
  );

  // Completion eligibility and silent replay
  bsk_dsc u_dsc (
      .clk              (clk),
      .rst_n            (rst_n),
      .mode_dsc_off     (mode_dsc_off),
      .mode_ssbd        (mode_ssbd),
      .ssn_verify       (ssn_verify),
      .ssn_complete     (ssn_complete),
      .head_ssn         (head_ssn),
      .elig_ssn         (elig_ssn),
      .wait_valid       (vf_wait_valid),
      .wait_complete    (vf_wait_complete),
      .wait_load        (vf_wait_load),
      .wait_ssn_older   (vf_wait_ssn_older),
      .wait_ckpt        (vf_wait_ckpt),
      .split_req        (split_req),
      .ldr_valid        (m_ldr_valid),
      .ldr_lq_idx       (m_ldr_lq_idx),
      .ldr_status       (m_ldr_status),
      .ldr_wake         (m_ldr_wake),
      .commit_lq_idx    (lq_commit[LQI-1:0]),
      .disp_lq_alloc    (disp_lq_alloc),
      .disp_fire        (disp_fire),
      .disp_valid       (s_disp_valid),
      .disp_op          (s_disp_op),
      .disp_silent      (s_disp_silent),
      .disp_lq_ptr      (s_disp_lq_ptr),
      .disp_ssn_older   (s_disp_ssn_older),
      .disp_ckpt_valid  (s_disp_ckpt_valid),
      .disp_ckpt_slot   (s_disp_ckpt_slot),
      .disp_ckpt_id     (s_disp_ckpt_id),
      .rb_valid         (rb_valid),
      .rb_id            (s_ckpt_rb_id),
      .rb_lq_ptr        (rb_lq_ptr),
      .rb_old_lq_ptr    (rb_old_lq_ptr),
      .m_lqr_rd_en      (lqr_rd_en),
      .m_lqr_rd_idx     (lqr_rd_idx),
      .m_lqr_value_valid(lqr_value_valid),
      .m_lqr_value      (lqr_value),
      .m_rpl_valid      (m_rpl_valid),
      .m_rpl_lq_idx     (m_rpl_lq_idx),
      .m_rpl_data       (m_rpl_data),
      .rpl_count        (rpl_count)
  );

  // Forwarding predictor
  bsk_fwd_pred u_pred (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_fire        (disp_fire),
      .disp_valid       (s_disp_valid),
      .disp_lq_alloc    (disp_lq_alloc),
      .disp_sq_alloc    (disp_sq_alloc),
      .disp_op          (s_disp_op),
      .disp_pc          (s_disp_pc),
      .disp_ssn         (s_disp_ssn),
      .disp_ssn_older   (s_disp_ssn_older),
      .disp_lq_ptr      (s_disp_lq_ptr),
      .ssn_complete     (ssn_complete),
      .mode_pred_off    (mode_pred_off),
      .mode_pred_flush  (mode_pred_flush),
      .rb_valid         (rb_valid),
      .rb_ssn           (rb_ssn),
      .rb_old_ssn       (rb_old_ssn),
      .ssn_verify       (ssn_verify),
      .ld_commit_n      (vf_ld_commit_n),
      .ssbf_reset       (ssbf_reset_pulse),
      .m_pred_valid     (m_pred_valid),
      .m_pred_hit       (m_pred_hit),
      .m_pred_ssn       (m_pred_ssn),
      .s_mark_lq_idx    (mark_lq_idx),
      .m_mark           (mark),
      .s_train_valid    (train_valid),
      .s_train_pc       (train_pc),
      .s_train_ssn_older(train_ssn_older),
      .s_train_ssn      (train_ssn)
  );

  // Load pipes
  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_load_pipe
      bsk_load_pipe #(
          .PIPE(pipe)
      ) u_load_pipe (
          .clk                (clk),
          .rst_n              (rst_n),
          .s_ld_valid         (s_ld_valid[pipe]),
          .s_ld_ready         (s_ld_ready[pipe]),
          .s_ld_lq_idx        (s_ld_lq_idx[pipe*LQI+:LQI]),
          .s_ld_op            (s_ld_op[pipe*`BSK_OP_W+:`BSK_OP_W]),
          .s_ld_size          (s_ld_size[pipe*`BSK_SIZE_W+:`BSK_SIZE_W]),
          .s_ld_signed        (s_ld_signed[pipe]),
          .s_ld_ssn_older     (s_ld_ssn_older[pipe*SSN+:SSN]),
          .s_ld_pred_hit      (s_ld_pred_hit[pipe]),
          .s_ld_pred_ssn      (s_ld_pred_ssn[pipe*SSN+:SSN]),
          .s_ld_base          (s_ld_base[pipe*`BSK_VA_W+:`BSK_VA_W]),
          .s_ld_imm           (s_ld_imm[pipe*`BSK_IMM_W+:`BSK_IMM_W]),
          .s_ld_asid          (s_ld_asid[pipe*`BSK_ASID_W+:`BSK_ASID_W]),
          .m_ldr_valid        (m_ldr_valid[pipe]),
          .m_ldr_lq_idx       (m_ldr_lq_idx[pipe*LQI+:LQI]),
          .m_ldr_status       (m_ldr_status[pipe*`BSK_RES_W+:`BSK_RES_W]),
          .m_ldr_data         (m_ldr_data[pipe*XLEN+:XLEN]),
          .m_ldr_cause        (m_ldr_cause[pipe*`BSK_CAUSE_W+:`BSK_CAUSE_W]),
          .m_ldr_wake         (m_ldr_wake[pipe*`BSK_WAKE_W+:`BSK_WAKE_W]),
          .m_ldr_wake_arg     (m_ldr_wake_arg[pipe*SSN+:SSN]),
          .s_rx_valid         (rx_valid[pipe]),
          .s_rx_ready         (rx_ready[pipe]),
          .s_rx_lq_idx        (rx_lq_idx[pipe*LQI+:LQI]),
          .s_rx_size          (rx_size[pipe*`BSK_SIZE_W+:`BSK_SIZE_W]),
          .s_rx_signed        (rx_signed[pipe]),
          .s_rx_paddr         (rx_paddr[pipe*PA+:PA]),
          .s_rx_paddr2        (rx_paddr2[pipe*PA+:PA]),
          .s_rx_split         (rx_split[pipe]),
          .s_rx_value         (rx_value[pipe*XLEN+:XLEN]),
          .m_rxr_valid        (rxr_valid[pipe]),
          .m_rxr_lq_idx       (rxr_lq_idx[pipe*LQI+:LQI]),
          .m_rxr_status       (rxr_status[pipe*`BSK_RX_W+:`BSK_RX_W]),
          .m_rxr_value        (rxr_value[pipe*XLEN+:XLEN]),
          .s_pr_valid         (pr_valid[pipe]),
          .s_pr_ready         (pr_ready[pipe]),
          .s_pr_lq_idx        (pr_lq_idx),
          .s_pr_fault         (pr_fault),
          .s_pr_cause         (pr_cause),
          .s_pr_data          (pr_data),
          .s_pr_report        (pr_report),
          .s_sqf_valid        (sqf_valid[pipe]),
          .s_sqf_ssn          (sqf_ssn),
          .m_tlb_valid        (lk_valid[pipe]),
          .m_tlb_va           (lk_va[pipe*`BSK_VA_W+:`BSK_VA_W]),
          .m_tlb_store        (lk_store[pipe]),
          .m_tlb_atomic       (lk_atomic[pipe]),
          .m_tlb_len          (lk_len[pipe*LEN_W+:LEN_W]),
          .m_tlb_ssn          (lk_ssn[pipe*SSN+:SSN]),
          .m_tlb_lq_idx       (lk_lq_idx[pipe*LQI+:LQI]),
          .m_tlb_part2        (lk_part2[pipe]),
          .m_tlb_first        (lk_first[pipe]),
          .m_tlb_hit          (lk_hit[pipe]),
          .m_tlb_miss         (lk_miss[pipe]),
          .m_tlb_pa           (lk_pa[pipe*PA+:PA]),
          .m_tlb_fault        (lk_fault[pipe]),
          .m_tlb_cause        (lk_cause[pipe*`BSK_CAUSE_W+:`BSK_CAUSE_W]),
          .m_tlb_chk_fault    (lk_chk_fault[pipe]),
          .m_tlb_chk_cause    (lk_chk_cause[pipe*`BSK_CAUSE_W+:`BSK_CAUSE_W]),
          .m_tlb_uncached     (lk_uncached[pipe]),
          .m_l1_s1_valid      (lp_s1_valid[pipe]),
          .m_l1_s1_set        (lp_s1_set[pipe*`BSK_L1_SET_W+:`BSK_L1_SET_W]),
          .m_l1_s2_valid      (lp_s2_valid[pipe]),
          .m_l1_s2_ptag       (lp_s2_ptag[pipe*`BSK_L1_TAG_W+:`BSK_L1_TAG_W]),
          .m_l1_s2_hit        (lp_s2_hit[pipe]),
          .m_l1_s2_way        (lp_s2_way[pipe*`BSK_L1_WAY_W+:`BSK_L1_WAY_W]),
          .m_l1_s2_mshr_hit   (lp_s2_mshr_hit[pipe]),
          .m_l1_s2_mshr_id    (lp_s2_mshr_id[pipe*`BSK_MSHR_W+:`BSK_MSHR_W]),
          .m_l1_s2_err        (lp_s2_err[pipe]),
          .m_l1_s3_rd_valid   (lp_s3_rd_valid[pipe]),
          .m_l1_s3_set        (lp_s3_set[pipe*`BSK_L1_SET_W+:`BSK_L1_SET_W]),
          .m_l1_s3_way        (lp_s3_way[pipe*`BSK_L1_WAY_W+:`BSK_L1_WAY_W]),
          .m_l1_s3_bank       (lp_s3_bank[pipe*`BSK_L1_BANK_W+:`BSK_L1_BANK_W]),
          .m_l1_s3_grant      (lp_s3_grant[pipe]),
          .m_l1_s3_miss_valid (lp_s3_miss_valid[pipe]),
          .m_l1_s3_miss_line  (lp_s3_miss_line[pipe*`BSK_LINE_W+:`BSK_LINE_W]),
          .m_l1_s3_miss_unique(lp_s3_miss_unique[pipe]),
          .m_l1_s3_lq_idx     (lp_s3_lq_idx[pipe*LQI+:LQI]),
          .m_l1_s4_kept       (lp_s4_kept[pipe]),
          .m_l1_s3_miss_ack   (lp_s3_miss_ack[pipe]),
          .m_l1_s3_miss_id    (lp_s3_miss_id[pipe*`BSK_MSHR_W+:`BSK_MSHR_W]),
          .m_l1_s4_data       (lp_s4_data[pipe*XLEN+:XLEN]),
          .m_l1_s4_cancel     (lp_s4_cancel[pipe]),
          .m_fw_rd_en         (fw_rd_en[pipe]),
          .m_fw_rd_ssn        (fw_rd_ssn[pipe*SSN+:SSN]),
          .m_fw_ssn_match     (fw_ssn_match[pipe]),
          .m_fw_addr_valid    (fw_addr_valid[pipe]),
          .m_fw_data_valid    (fw_data_valid[pipe]),
          .m_fw_op            (fw_op[pipe*`BSK_OP_W+:`BSK_OP_W]),
          .m_fw_size          (fw_size[pipe*`BSK_SIZE_W+:`BSK_SIZE_W]),
          .m_fw_paddr         (fw_paddr[pipe*PA+:PA]),
          .m_fw_split         (fw_split[pipe]),
          .m_fw_data          (fw_data[pipe*XLEN+:XLEN]),
          .m_fw_fault         (fw_fault[pipe]),
          .m_exe_valid        (exe_valid[pipe]),
          .m_exe_lq_idx       (exe_lq_idx[pipe*LQI+:LQI]),
          .m_exe_status       (exe_status[pipe*`BSK_RES_W+:`BSK_RES_W]),
          .m_exe_paddr        (exe_paddr[pipe*PA+:PA]),
          .m_exe_paddr2       (exe_paddr2[pipe*PA+:PA]),
          .m_exe_split        (exe_split[pipe]),
          .m_exe_nvul_ssn     (exe_nvul_ssn[pipe*SSN+:SSN]),
          .m_exe_nvul_evt     (exe_nvul_evt[pipe*`BSK_EVT_W+:`BSK_EVT_W]),
          .m_exe_value        (exe_value[pipe*XLEN+:XLEN]),
          .m_exe_cause        (exe_cause[pipe*`BSK_CAUSE_W+:`BSK_CAUSE_W]),
          .m_exe_uncached     (exe_uncached[pipe]),
          .ssn_complete       (ssn_complete),
          .evt_count          (evt_count),
          .mode_ssbd          (mode_ssbd),
          .mode_dsc_off       (mode_dsc_off),
          .rb_valid           (rb_valid),
          .rb_lq_ptr          (rb_lq_ptr),
          .rb_old_lq_ptr      (rb_old_lq_ptr),
          .lq_head            (lq_head),
          .lq_tail            (lq_tail),
          .wake_st_valid      (m_wake_st_valid),
          .wake_st_ssn        (m_wake_st_ssn),
          .wake_fill_valid    (m_wake_fill_valid),
          .wake_fill_mshr     (m_wake_fill_mshr),
          .wake_tlb           (m_wake_tlb),
          .m_mark_lq_idx      (mark_lq_idx[pipe*`BSK_LQ_IDX_W+:`BSK_LQ_IDX_W]),
          .s_mark             (mark[pipe]),
          .pred_miss          (pred_miss[pipe]),
          .forward            (ld_forward[pipe]),
          .delay              (delay[pipe])
      );
    end
  endgenerate

  // Store-address and store-data pipe
  bsk_store_pipe u_store_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_sta_valid      (s_sta_valid),
      .s_sta_ready      (s_sta_ready),
      .s_sta_ssn        (s_sta_ssn),
      .s_sta_size       (s_sta_size),
      .s_sta_base       (s_sta_base),
      .s_sta_imm        (s_sta_imm),
      .s_std_valid      (s_std_valid),
      .s_std_ready      (s_std_ready),
      .s_std_ssn        (s_std_ssn),
      .s_std_data       (s_std_data),
      .m_tlb_valid      (lk_valid[2]),
      .m_tlb_va         (lk_va[2*`BSK_VA_W+:`BSK_VA_W]),
      .m_tlb_store      (lk_store[2]),
      .m_tlb_atomic     (lk_atomic[2]),
      .m_tlb_len        (lk_len[2*LEN_W+:LEN_W]),
      .m_tlb_ssn        (lk_ssn[2*SSN+:SSN]),
      .m_tlb_part2      (lk_part2[2]),
      .m_tlb_first      (lk_first[2]),
      .m_tlb_hit        (lk_hit[2]),
      .m_tlb_miss       (lk_miss[2]),
      .m_tlb_pa         (lk_pa[2*PA+:PA]),
      .m_tlb_fault      (lk_fault[2]),
      .m_tlb_cause      (lk_cause[2*`BSK_CAUSE_W+:`BSK_CAUSE_W]),
      .m_tlb_chk_fault  (lk_chk_fault[2]),
      .m_tlb_chk_cause  (lk_chk_cause[2*`BSK_CAUSE_W+:`BSK_CAUSE_W]),
      .m_tlb_uncached   (lk_uncached[2]),
      .m_sta_wr_valid   (sq_sta_wr_valid),
      .m_sta_wr_ssn     (sq_sta_wr_ssn),
      .m_sta_wr_paddr   (sq_sta_wr_paddr),
      .m_sta_wr_paddr2  (sq_sta_wr_paddr2),
      .m_sta_wr_split   (sq_sta_wr_split),
      .m_sta_wr_uncached(sq_sta_wr_uncached),
      .m_sta_wr_fault   (sq_sta_wr_fault),
      .m_sta_wr_cause   (sq_sta_wr_cause),
      .m_sta_wr_tval    (sq_sta_wr_tval),
      .m_std_wr_valid   (sq_std_wr_valid),
      .m_std_wr_ssn     (sq_std_wr_ssn),
      .m_std_wr_data    (sq_std_wr_data),
      .m_pf_s1_valid    (pf_s1_valid),
      .m_pf_s1_set      (pf_s1_set),
      .m_pf_s2_valid    (pf_s2_valid),
      .m_pf_s2_ptag     (pf_s2_ptag),
      .m_pf_s2_hit      (pf_s2_hit),
      .m_pf_s2_state    (pf_s2_state),
      .m_pf_s3_valid    (pf_s3_valid),
      .m_pf_s3_line     (pf_s3_line),
      .m_pf_s3_upgrade  (pf_s3_upgrade),
      .wake_tlb         (m_wake_tlb),
      .rb_valid         (rb_valid),
      .rb_ssn           (rb_ssn),
      .rb_old_ssn       (rb_old_ssn),
      .ssn_dispatch     (ssn_dispatch),
      .disp_sq          (|disp_sq_alloc)
  );

  // SSN Bloom filter
  bsk_ssbf u_ssbf (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rd_valid     (ssbf_rd_valid),
      .s_rd_gran      (ssbf_rd_gran),
      .s_rd_mask      (ssbf_rd_mask),
      .s_rd_store     (ssbf_rd_store),
      .s_rd_ssn       (ssbf_rd_ssn),
      .s_rd_evt       (ssbf_rd_evt),
      .s_gw_valid     (ssbf_gw_valid),
      .s_gw_gran      (ssbf_gw_gran),
      .s_gw_mask      (ssbf_gw_mask),
      .s_gw_ssn       (ssbf_gw_ssn),
      .s_rw_valid     (l1_ev_row),
      .s_rw_line      (l1_ev_line),
      .ssn_complete   (ssn_complete),
      .ssn_verify     (ssn_verify),
      .sb_l1_ssn_valid(sb_l1_ssn_valid),
      .sb_l1_ssn      (sb_l1_ssn),
      .wrap_reset     (ssbf_wrap_reset),
      .mode_reset     (mode_ssbf_reset),
      .mode_size      (mode_ssbf_size),
      .mode_hash      (mode_ssbf_hash),
      .evt_count      (evt_count),
      .reset_pulse    (ssbf_reset_pulse)
  );

  // In-order verification and commit
  bsk_verify u_verify (
      .clk               (clk),
      .rst_n             (rst_n),
      .lq_tail           (lq_tail),
      .lq_commit         (lq_commit),
      .ssn_dispatch      (ssn_dispatch),
      .ssn_verify        (ssn_verify),
      .ssn_complete      (ssn_complete),
      .s_hzn_valid       (s_hzn_valid),
      .s_hzn_lq_ptr      (s_hzn_lq_ptr),
      .s_hzn_ssn         (s_hzn_ssn),
      .rb_valid          (rb_valid),
      .rb_lq_ptr         (rb_lq_ptr),
      .rb_old_lq_ptr     (rb_old_lq_ptr),
      .rb_ssn            (rb_ssn),
      .ckpt_rb_valid     (s_ckpt_rb_valid),
      .ckpt_rb_id        (s_ckpt_rb_id),
      .disp_lq_alloc     (disp_lq_alloc),
      .disp_lq_ptr       (s_disp_lq_ptr),
      .disp_ssn_older    (s_disp_ssn_older),
      .disp_ckpt         (disp_slot_ckpt),
      .disp_op           (s_disp_op),
      .disp_aux          (s_disp_aux),
      .m_lqv_rd_en       (lqv_rd_en),
      .m_lqv_rd_idx      (lqv_rd_idx),
      .m_lqv_done        (lqv_done),
      .m_lqv_op          (lqv_op),
      .m_lqv_size        (lqv_size),
      .m_lqv_signed      (lqv_signed),
      .m_lqv_aux         (lqv_aux),
      .m_lqv_pc          (lqv_pc),
      .m_lqv_ckpt        (lqv_ckpt),
      .m_lqv_ssn_older   (lqv_ssn_older),
      .m_lqv_status      (lqv_status),
      .m_lqv_paddr       (lqv_paddr),
      .m_lqv_paddr2      (lqv_paddr2),
      .m_lqv_split       (lqv_split),
      .m_lqv_nvul_ssn    (lqv_nvul_ssn),
      .m_lqv_nvul_evt    (lqv_nvul_evt),
      .m_lqv_value       (lqv_value),
      .m_lqv_cause       (lqv_cause),
      .m_lqv_uncached    (lqv_uncached),
      .m_sqv_rd_en       (sqv_rd_en),
      .m_sqv_rd_ssn      (sqv_rd_ssn),
      .m_sqv_addr_valid  (sqv_addr_valid),
      .m_sqv_data_valid  (sqv_data_valid),
      .m_sqv_op          (sqv_op),
      .m_sqv_size        (sqv_size),
      .m_sqv_ckpt        (sqv_ckpt),
      .m_sqv_paddr       (sqv_paddr),
      .m_sqv_paddr2      (sqv_paddr2),
      .m_sqv_split       (sqv_split),
      .m_sqv_fault       (sqv_fault),
      .m_sqv_cause       (sqv_cause),
      .m_sqv_tval        (sqv_tval),
      .m_ssbf_rd_valid   (ssbf_rd_valid),
      .m_ssbf_rd_gran    (ssbf_rd_gran),
      .m_ssbf_rd_mask    (ssbf_rd_mask),
      .m_ssbf_rd_store   (ssbf_rd_store),
      .m_ssbf_rd_ssn     (ssbf_rd_ssn),
      .m_ssbf_rd_evt     (ssbf_rd_evt),
      .m_ssbf_gw_valid   (ssbf_gw_valid),
      .m_ssbf_gw_gran    (ssbf_gw_gran),
      .m_ssbf_gw_mask    (ssbf_gw_mask),
      .m_ssbf_gw_ssn     (ssbf_gw_ssn),
      .m_rx_valid        (rx_valid),
      .m_rx_ready        (rx_ready),
      .m_rx_lq_idx       (rx_lq_idx),
      .m_rx_size         (rx_size),
      .m_rx_signed       (rx_signed),
      .m_rx_paddr        (rx_paddr),
      .m_rx_paddr2       (rx_paddr2),
      .m_rx_split        (rx_split),
      .m_rx_value        (rx_value),
      .s_rxr_valid       (rxr_valid),
      .s_rxr_lq_idx      (rxr_lq_idx),
      .s_rxr_status      (rxr_status),
      .s_rxr_wake        (m_ldr_wake),
      .s_rxr_mshr        ({m_ldr_wake_arg[SSN+:`BSK_MSHR_W], m_ldr_wake_arg[0+:`BSK_MSHR_W]}),
      .s_rxr_value       (rxr_value),
      .wake_fill_valid   (m_wake_fill_valid),
      .wake_fill_mshr    (m_wake_fill_mshr),
      .wake_mshr_free    (m_wake_mshr_free),
      .m_train_valid     (train_valid),
      .m_train_pc        (train_pc),
      .m_train_ssn_older (train_ssn_older),
      .m_train_ssn       (train_ssn),
      .at_start          (at_start),
      .at_start_ptr      (at_start_ptr),
      .at_start_op       (at_start_op),
      .at_start_size     (at_start_size),
      .at_start_signed   (at_start_signed),
      .at_start_func     (at_start_func),
      .at_start_ckpt     (at_start_ckpt),
      .at_start_ssn_older(at_start_ssn_older),
      .at_start_paddr    (at_start_paddr),
      .at_start_va       (at_start_va),
      .at_busy           (at_busy),
      .at_commit         (at_commit),
      .at_commit_store   (at_commit_store),
      .at_performed      (at_performed),
      .at_stamp_valid    (at_stamp_valid),
      .at_stamp_gran     (at_stamp_gran),
      .at_stamp_ssn      (at_stamp_ssn),
      .at_rbq_valid      (at_rbq_valid),
      .at_rbq_kind       (at_rbq_kind),
      .at_rbq_ckpt       (at_rbq_ckpt),
      .at_rbq_lq_ptr     (at_rbq_lq_ptr),
      .at_rbq_ssn        (at_rbq_ssn),
      .at_rbq_cause      (at_rbq_cause),
      .at_rbq_tval       (at_rbq_tval),
      .lr_commit         (lr_commit),
      .lr_line           (lr_line),
      .ld_commit_n       (vf_ld_commit_n),
      .st_commit         (vf_st_commit),
      .performed         (vf_performed),
      .m_rbq_valid       (m_rbq_valid),
      .m_rbq_kind        (m_rbq_kind),
      .m_rbq_ckpt        (m_rbq_ckpt),
      .m_rbq_lq_ptr      (m_rbq_lq_ptr),
      .m_rbq_ssn         (m_rbq_ssn),
      .m_rbq_cause       (m_rbq_cause),
      .m_rbq_tval        (m_rbq_tval),
      .rx_started        (rx_started),
      .mismatch          (vf_mismatch),
      .mode_hold         (mode_change),
      .wait_valid        (vf_wait_valid),
      .wait_complete     (vf_wait_complete),
      .wait_load         (vf_wait_load),
      .wait_ssn_older    (vf_wait_ssn_older),
      .wait_ckpt         (vf_wait_ckpt),
      .split_req         (split_req)
  );

  // Atomics and ordering unit
  // Verify drives the same re-execution address to both pipes, so pipe 0's copy
  // gives the line.
  wire [`BSK_LINE_W-1:0] rx_line = rx_paddr[`BSK_AT_LINE_LSB+:`BSK_LINE_W];

  bsk_atomics u_atomics (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (at_start),
      .start_ptr       (at_start_ptr),
      .start_op        (at_start_op),
      .start_size      (at_start_size),
      .start_signed    (at_start_signed),
      .start_func      (at_start_func),
      .start_ckpt      (at_start_ckpt),
      .start_ssn_older (at_start_ssn_older),
      .start_paddr     (at_start_paddr),
      .start_va        (at_start_va),
      .busy            (at_busy),
      .ssn_complete    (ssn_complete),
      .rb_valid        (rb_valid),
      .rb_lq_ptr       (rb_lq_ptr),
      .rb_old_lq_ptr   (rb_old_lq_ptr),
      .rbq_held        (m_rbq_valid),
      .rbq_held_kind   (m_rbq_kind),
      .disp_fire       (disp_fire),
      .disp_valid      (s_disp_valid),
      .disp_op         (s_disp_op),
      .disp_silent     (s_disp_silent),
      .disp_lq_ptr     (s_disp_lq_ptr),
      .disp_slot_ckpt  (disp_slot_ckpt),
      .lr_commit       (lr_commit),
      .lr_line         (lr_line),
      .ev_valid        (l1_ev_valid),
      .ev_line         (l1_ev_line),
      .lookup_valid    (ssbf_rd_valid),
      .lookup_gran     (ssbf_rd_gran),
      .rx_issue        (rx_started),
      .rx_line         (rx_line),
      .commit          (at_commit),
      .commit_store    (at_commit_store),
      .performed       (at_performed),
      .cmp_valid       (at_cmp_valid),
      .cmp_ssn         (at_cmp_ssn),
      .stamp_valid     (at_stamp_valid),
      .stamp_gran      (at_stamp_gran),
      .stamp_ssn       (at_stamp_ssn),
      .rbq_valid       (at_rbq_valid),
      .rbq_kind        (at_rbq_kind),
      .rbq_ckpt        (at_rbq_ckpt),
      .rbq_lq_ptr      (at_rbq_lq_ptr),
      .rbq_ssn         (at_rbq_ssn),
      .rbq_cause       (at_rbq_cause),
      .rbq_tval        (at_rbq_tval),
      .m_sqf_valid     (sqf_valid),
      .m_sqf_ssn       (sqf_ssn),
      .s_sqf_match     (fw_ssn_match),
      .s_sqf_data_valid(fw_data_valid),
      .s_sqf_data      (fw_data),
      .m_pr_valid      (pr_valid),
      .m_pr_ready      (pr_ready),
      .m_pr_lq_idx     (pr_lq_idx),
      .m_pr_fault      (pr_fault),
      .m_pr_cause      (pr_cause),
      .m_pr_data       (pr_data),
      .m_pr_report     (pr_report),
      .exe_valid       (exe_valid),
      .exe_lq_idx      (exe_lq_idx),
      .rpl_valid       (m_rpl_valid),
      .rpl_lq_idx      (m_rpl_lq_idx),
      .m_at_valid      (at_valid),
      .m_at_ready      (at_ready),
      .m_at_kind       (at_kind),
      .m_at_func       (at_func),
      .m_at_addr       (at_addr),
      .m_at_size       (at_size),
      .m_at_data       (at_data),
      .s_atd_valid     (at_done_valid),
      .s_atd_data      (at_done_data),
      .s_atd_error     (at_done_error),
      .m_resv_set      (resv_set),
      .m_resv_line     (resv_line),
      .m_resv_clear    (resv_clear),
      .m_sf_valid      (sf_valid),
      .m_sf_use_va     (sf_use_va),
      .m_sf_use_asid   (sf_use_asid),
      .m_sf_va         (sf_va),
      .m_sf_asid       (sf_asid)
  );

  // Store buffer
  bsk_sb u_sb (
      .clk             (clk),
      .rst_n           (rst_n),
      .elig_ssn        (elig_ssn),
      .ssn_complete    (ssn_complete),
      .m_sbf_rd_en     (sbf_rd_en),
      .m_sbf_rd_ssn    (sbf_rd_ssn),
      .m_sbf_op        (sbf_op),
      .m_sbf_size      (sbf_size),
      .m_sbf_paddr     (sbf_paddr),
      .m_sbf_paddr2    (sbf_paddr2),
      .m_sbf_split     (sbf_split),
      .m_sbf_uncached  (sbf_uncached),
      .m_sbf_data      (sbf_data),
      .m_dr_req_valid  (dr_req_valid),
      .m_dr_req_line   (dr_req_line),
      .m_dr_req_slot   (dr_req_slot),
      .m_dr_grant_valid(dr_grant_valid),
      .m_dr_grant_way  (dr_grant_way),
      .m_dr_grant_error(dr_grant_error),
      .m_dr_wr_valid   (dr_wr_valid),
      .m_dr_wr_slot    (dr_wr_slot),
      .m_dr_wr_bank    (dr_wr_bank),
      .m_dr_wr_data    (dr_wr_data),
      .m_dr_wr_mask    (dr_wr_mask),
      .m_dr_wr_ready   (dr_wr_ready),
      .m_dr_release    (dr_release),
      .m_uc_valid      (uc_valid),
      .m_uc_ready      (uc_ready),
      .m_uc_addr       (uc_addr),
      .m_uc_size       (uc_size),
      .m_uc_data       (uc_data),
      .m_uc_mask       (uc_mask),
      .m_uc_done_valid (uc_done_valid),
      .m_uc_done_error (uc_done_error),
      .cmp_valid       (sb_cmp_valid),
      .cmp_ssn         (sb_cmp_ssn),
      .l1_ssn_valid    (sb_l1_ssn_valid),
      .l1_ssn          (sb_l1_ssn),
      .full            (sb_full),
      .bus_error       (sb_bus_error)
  );

  // L1 data cache with snoop unit
  bsk_l1d u_l1d (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_lp_s1_valid      (lp_s1_valid),
      .s_lp_s1_set        (lp_s1_set),
      .s_lp_s2_valid      (lp_s2_valid),
      .s_lp_s2_ptag       (lp_s2_ptag),
      .s_lp_s2_hit        (lp_s2_hit),
      .s_lp_s2_way        (lp_s2_way),
      .s_lp_s2_mshr_hit   (lp_s2_mshr_hit),
      .s_lp_s2_mshr_id    (lp_s2_mshr_id),
      .s_lp_s2_err        (lp_s2_err),
      .s_lp_s3_rd_valid   (lp_s3_rd_valid),
      .s_lp_s3_set        (lp_s3_set),
      .s_lp_s3_way        (lp_s3_way),
      .s_lp_s3_bank       (lp_s3_bank),
      .s_lp_s3_grant      (lp_s3_grant),
      .s_lp_s3_miss_valid (lp_s3_miss_valid),
      .s_lp_s3_miss_line  (lp_s3_miss_line),
      .s_lp_s3_miss_unique(lp_s3_miss_unique),
      .s_lp_s3_lq_idx     (lp_s3_lq_idx),
      .s_lp_s4_kept       (lp_s4_kept),
      .s_lp_s3_miss_ack   (lp_s3_miss_ack),
      .s_lp_s3_miss_id    (lp_s3_miss_id),
      .s_lp_s4_data       (lp_s4_data),
      .s_lp_s4_cancel     (lp_s4_cancel),
      .s_pf_s1_valid      (pf_s1_valid),
      .s_pf_s1_set        (pf_s1_set),
      .s_pf_s2_valid      (pf_s2_valid),
      .s_pf_s2_ptag       (pf_s2_ptag),
      .s_pf_s2_hit        (pf_s2_hit),
      .s_pf_s2_state      (pf_s2_state),
      .s_pf_s3_valid      (pf_s3_valid),
      .s_pf_s3_line       (pf_s3_line),
      .s_pf_s3_upgrade    (pf_s3_upgrade),
      .s_dr_req_valid     (dr_req_valid),
      .s_dr_req_line      (dr_req_line),
      .s_dr_req_slot      (dr_req_slot),
      .s_dr_grant_valid   (dr_grant_valid),
      .s_dr_grant_way     (dr_grant_way),
      .s_dr_grant_error   (dr_grant_error),
      .s_dr_wr_valid      (dr_wr_valid),
      .s_dr_wr_slot       (dr_wr_slot),
      .s_dr_wr_bank       (dr_wr_bank),
      .s_dr_wr_data       (dr_wr_data),
      .s_dr_wr_mask       (dr_wr_mask),
      .s_dr_wr_ready      (dr_wr_ready),
      .s_dr_release       (dr_release),
      .sb_full            (sb_full),
      .s_uc_valid         (uc_valid),
      .s_uc_ready         (uc_ready),
      .s_uc_addr          (uc_addr),
      .s_uc_size          (uc_size),
      .s_uc_data          (uc_data),
      .s_uc_mask          (uc_mask),
      .s_uc_done_valid    (uc_done_valid),
      .s_uc_done_error    (uc_done_error),
      .s_at_valid         (at_valid),
      .s_at_ready         (at_ready),
      .s_at_kind          (at_kind),
      .s_at_func          (at_func),
      .s_at_addr          (at_addr),
      .s_at_size          (at_size),
      .s_at_data          (at_data),
      .m_at_done_valid    (at_done_valid),
      .m_at_done_data     (at_done_data),
      .m_at_done_error    (at_done_error),
      .s_resv_set         (resv_set),
      .s_resv_line        (resv_line),
      .s_resv_clear       (resv_clear),
      .m_ev_valid         (l1_ev_valid),
      .m_ev_row           (l1_ev_row),
      .m_ev_line          (l1_ev_line),
      .lq_tail            (lq_tail),
      .lq_commit          (lq_commit),
      .sb_l1_ahead        (sb_l1_ssn_valid),
      .ld_forward         (ld_forward),
      .m_wake_fill_valid  (m_wake_fill_valid),
      .m_wake_fill_mshr   (m_wake_fill_mshr),
      .m_wake_mshr_free   (m_wake_mshr_free),
      .mode_way_en        (mode_way_en),
      .mode_mshr_cap      (mode_mshr_cap),
      .s_fl_valid         (l1_fl_valid),
      .s_fl_ready         (l1_fl_ready),
      .s_fl_set           (l1_fl_set),
      .s_fl_way           (l1_fl_way),
      .m_fl_done_valid    (l1_fl_done_valid),
      .m_creq_valid       (m_creq_valid),
      .m_creq_ready       (m_creq_ready),
      .m_creq_op          (m_creq_op),
      .m_creq_id          (m_creq_id),
      .m_creq_addr        (m_creq_addr),
      .m_creq_size        (m_creq_size),
      .m_creq_data        (m_creq_data),
      .m_creq_mask        (m_creq_mask),
      .s_cresp_valid      (s_cresp_valid),
      .s_cresp_op         (s_cresp_op),
      .s_cresp_id         (s_cresp_id),
      .s_cresp_beat       (s_cresp_beat),
      .s_cresp_state      (s_cresp_state),
      .s_cresp_data       (s_cresp_data),
      .s_csnp_valid       (s_csnp_valid),
      .s_csnp_ready       (s_csnp_ready),
      .s_csnp_op          (s_csnp_op),
      .s_csnp_id          (s_csnp_id),
      .s_csnp_addr        (s_csnp_addr),
      .m_cwb_valid        (m_cwb_valid),
      .m_cwb_ready        (m_cwb_ready),
      .m_cwb_op           (m_cwb_op),
      .m_cwb_id           (m_cwb_id),
      .m_cwb_addr         (m_cwb_addr),
      .m_cwb_beat         (m_cwb_beat),
      .m_cwb_data         (m_cwb_data),
      .l1_miss_count      (l1_miss_count)
  );

  // Register the PMP state for the access check
  // The core keeps pmpcfg and pmpaddr constant while an access that depends on
  // them is in flight, and the check runs two cycles after issue, so a copy one
  // cycle old gives the same answers. It takes the port delay off the PMP
  // compare, which feeds the S3 miss valids of both load pipes.
  reg [`BSK_PMP_N*8-1:0] pmpcfg_reg;
  reg [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] pmpaddr_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      pmpcfg_reg  <= {(`BSK_PMP_N * 8) {1'b0}};
      pmpaddr_reg <= {(`BSK_PMP_N * `BSK_PMP_ADDR_W) {1'b0}};
    end else begin
      pmpcfg_reg  <= s_pmpcfg;
      pmpaddr_reg <= s_pmpaddr;
    end
  end

  // DTLB, PMP and PMA
  bsk_dtlb u_dtlb (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lk_valid    (lk_valid),
      .s_lk_va       (lk_va),
      .s_lk_store    (lk_store),
      .s_lk_atomic   (lk_atomic),
      .s_lk_len      (lk_len),
      .s_lk_ssn      (lk_ssn),
      .s_lk_lq_idx   (lk_lq_idx),
      .s_lk_part2    (lk_part2),
      .s_lk_first    (lk_first),
      .lq_commit_idx (lq_commit[LQI-1:0]),
      .exe_valid     (exe_valid),
      .exe_lq_idx    (exe_lq_idx),
      .sta_wr_valid  (sq_sta_wr_valid),
      .sta_wr_ssn    (sq_sta_wr_ssn),
      .s_lk_hit      (lk_hit),
      .s_lk_miss     (lk_miss),
      .s_lk_pa       (lk_pa),
      .s_lk_fault    (lk_fault),
      .s_lk_cause    (lk_cause),
      .s_lk_chk_fault(lk_chk_fault),
      .s_lk_chk_cause(lk_chk_cause),
      .s_lk_uncached (lk_uncached),
      .s_sf_valid    (sf_valid),
      .s_sf_use_va   (sf_use_va),
      .s_sf_use_asid (sf_use_asid),
      .s_sf_va       (sf_va),
      .s_sf_asid     (sf_asid),
      .rb_valid      (rb_valid),
      .rb_lq_ptr     (rb_lq_ptr),
      .rb_old_lq_ptr (rb_old_lq_ptr),
      .rb_ssn        (rb_ssn),
      .rb_old_ssn    (rb_old_ssn),
      .priv          (s_priv),
      .satp          (s_satp),
      .mprv          (s_mprv),
      .mpp           (s_mpp),
      .sum           (s_sum),
      .mxr           (s_mxr),
      .pmpcfg        (pmpcfg_reg),
      .pmpaddr       (pmpaddr_reg),
      .m_walk_valid  (m_walk_valid),
      .m_walk_ready  (m_walk_ready),
      .m_walk_vpn    (m_walk_vpn),
      .m_walk_asid   (m_walk_asid),
      .s_walkr_valid (s_walkr_valid),
      .s_walkr_pte   (s_walkr_pte),
      .s_walkr_level (s_walkr_level),
      .s_walkr_fault (s_walkr_fault),
      .m_wake_tlb    (m_wake_tlb)
  );

  // Way-disable flush walker
  bsk_l1_flush u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .mode_way_en    (mode_way_en),
      .m_fl_valid     (l1_fl_valid),
      .m_fl_ready     (l1_fl_ready),
      .m_fl_set       (l1_fl_set),
      .m_fl_way       (l1_fl_way),
      .s_fl_done_valid(l1_fl_done_valid),
      .busy           (flush_busy)
  );

  assign flush_done = l1_fl_done_valid;

  // CSRs, mode changes and event counters
  wire [1:0] ldr_replay = m_ldr_valid & {
    m_ldr_status[`BSK_RES_W+:`BSK_RES_W] == `BSK_RES_REPLAY,
    m_ldr_status[0+:`BSK_RES_W] ==
  `BSK_RES_REPLAY
  };

  wire creq_line = m_creq_valid && m_creq_ready && (m_creq_op == `BSK_CREQ_READ_SHARED ||
      m_creq_op == `BSK_CREQ_READ_UNIQUE || m_creq_op == `BSK_CREQ_CLEAN_UNIQUE);

  bsk_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_csr_valid    (s_csr_valid),
      .s_csr_ready    (s_csr_ready),
      .s_csr_write    (s_csr_write),
      .s_csr_addr     (s_csr_addr),
      .s_csr_wdata    (s_csr_wdata),
      .s_csr_rvalid   (s_csr_rvalid),
      .s_csr_rdata    (s_csr_rdata),
      .s_csr_error    (s_csr_error),
      .mode_ssbd      (mode_ssbd),
      .mode_pred_off  (mode_pred_off),
      .mode_pred_flush(mode_pred_flush),
      .mode_dsc_off   (mode_dsc_off),
      .mode_ssbf_size (mode_ssbf_size),
      .mode_ssbf_hash (mode_ssbf_hash),
      .mode_way_en    (mode_way_en),
      .mode_mshr_cap  (mode_mshr_cap),
      .mode_ssbf_reset(mode_ssbf_reset),
      .mode_change    (mode_change),
      .flush_busy     (flush_busy),
      .ev_commit_ld   (vf_ld_commit_n),
      .ev_commit_st   (vf_st_commit),
      .ev_replay      (ldr_replay),
      .ev_reexec      (rx_started),
      .ev_mismatch    (vf_mismatch),
      .ev_silent      (rpl_count),
      .ev_pred_miss   (pred_miss),
      .ev_ssbf_reset  (ssbf_reset_pulse),
      .ev_l1_miss     ({1'b0, creq_line}),
      .ev_rbq_valid   (m_rbq_valid),
      .ev_rbq_kind    (m_rbq_kind),
      .ev_rollback    (rb_valid),
      .ev_flush_done  (flush_done),
      .ev_delay       (delay),
      .bus_error      (sb_bus_error),
      .m_err_irq      (m_err_irq)
  );

endmodule
