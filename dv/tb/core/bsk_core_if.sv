// Core-side port bundle

`include "bsk_defines.vh"

// The core model drives and reads these signals through a virtual interface,
// which lint does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

interface bsk_core_if (
    input logic clk,
    input logic rst_n
);

  // Dispatch
  logic [`BSK_DISP_SLOTS-1:0] s_disp_valid;
  logic [`BSK_DISP_SLOTS*`BSK_OP_W-1:0] s_disp_op;
  logic [`BSK_DISP_SLOTS*`BSK_SIZE_W-1:0] s_disp_size;
  logic [`BSK_DISP_SLOTS-1:0] s_disp_signed;
  logic [`BSK_DISP_SLOTS*`BSK_AUX_W-1:0] s_disp_aux;
  logic [`BSK_DISP_SLOTS*`BSK_PC_W-1:0] s_disp_pc;
  logic s_disp_ckpt_valid;
  logic [`BSK_SLOT_W-1:0] s_disp_ckpt_slot;
  logic s_disp_ready;
  logic s_disp_ckpt_full;
  logic [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] s_disp_lq_ptr;
  logic [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn;
  logic [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn_older;
  logic [`BSK_DISP_SLOTS-1:0] s_disp_silent;
  logic [`BSK_CKPT_W-1:0] s_disp_ckpt_id;

  // Prediction
  logic [`BSK_DISP_SLOTS-1:0] m_pred_valid;
  logic [`BSK_DISP_SLOTS-1:0] m_pred_hit;
  logic [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] m_pred_ssn;

  // Load issue
  logic [1:0] s_ld_valid;
  logic [1:0] s_ld_ready;
  logic [2*`BSK_LQ_IDX_W-1:0] s_ld_lq_idx;
  logic [2*`BSK_OP_W-1:0] s_ld_op;
  logic [2*`BSK_SIZE_W-1:0] s_ld_size;
  logic [1:0] s_ld_signed;
  logic [2*`BSK_SSN_W-1:0] s_ld_ssn_older;
  logic [1:0] s_ld_pred_hit;
  logic [2*`BSK_SSN_W-1:0] s_ld_pred_ssn;
  logic [2*`BSK_VA_W-1:0] s_ld_base;
  logic [2*`BSK_IMM_W-1:0] s_ld_imm;
  logic [2*`BSK_ASID_W-1:0] s_ld_asid;

  // Load result
  logic [1:0] m_ldr_valid;
  logic [2*`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx;
  logic [2*`BSK_RES_W-1:0] m_ldr_status;
  logic [2*`BSK_XLEN-1:0] m_ldr_data;
  logic [2*`BSK_CAUSE_W-1:0] m_ldr_cause;
  logic [2*`BSK_WAKE_W-1:0] m_ldr_wake;
  logic [2*`BSK_SSN_W-1:0] m_ldr_wake_arg;

  // Store issue
  logic s_sta_valid;
  logic s_sta_ready;
  logic [`BSK_SSN_W-1:0] s_sta_ssn;
  logic [`BSK_SIZE_W-1:0] s_sta_size;
  logic [`BSK_VA_W-1:0] s_sta_base;
  logic [`BSK_IMM_W-1:0] s_sta_imm;
  logic s_std_valid;
  logic s_std_ready;
  logic [`BSK_SSN_W-1:0] s_std_ssn;
  logic [`BSK_XLEN-1:0] s_std_data;

  // Wake
  logic [1:0] m_wake_st_valid;
  logic [2*`BSK_SSN_W-1:0] m_wake_st_ssn;
  logic m_wake_fill_valid;
  logic [`BSK_MSHR_W-1:0] m_wake_fill_mshr;
  logic m_wake_tlb;
  logic m_wake_mshr_free;

  // Replay result
  logic [1:0] m_rpl_valid;
  logic [2*`BSK_LQ_IDX_W-1:0] m_rpl_lq_idx;
  logic [2*`BSK_XLEN-1:0] m_rpl_data;

  // Checkpoints and horizon
  logic s_ckpt_rb_valid;
  logic [`BSK_CKPT_W-1:0] s_ckpt_rb_id;
  logic s_ckpt_retire;
  logic s_hzn_valid;
  logic [`BSK_LQ_PTR_W-1:0] s_hzn_lq_ptr;
  logic [`BSK_SSN_W-1:0] s_hzn_ssn;

  // Commit and rollback requests
  logic [`BSK_LQ_PTR_W-1:0] m_cmt_lq_ptr;
  logic [`BSK_SSN_W-1:0] m_cmt_ssn_verify;
  logic [`BSK_SSN_W-1:0] m_cmt_ssn_complete;
  logic m_cmt_performed;
  logic m_rbq_valid;
  logic [`BSK_RBQ_W-1:0] m_rbq_kind;
  logic [`BSK_CKPT_W-1:0] m_rbq_ckpt;
  logic [`BSK_LQ_PTR_W-1:0] m_rbq_lq_ptr;
  logic [`BSK_SSN_W-1:0] m_rbq_ssn;
  logic [`BSK_CAUSE_W-1:0] m_rbq_cause;
  logic [`BSK_XLEN-1:0] m_rbq_tval;

  // Translation state
  logic [1:0] s_priv;
  logic [`BSK_XLEN-1:0] s_satp;
  logic s_mprv;
  logic [1:0] s_mpp;
  logic s_sum;
  logic s_mxr;
  logic [`BSK_PMP_N*8-1:0] s_pmpcfg;
  logic [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] s_pmpaddr;

  // CSR port
  logic s_csr_valid;
  logic s_csr_ready;
  logic s_csr_write;
  logic [`BSK_CSR_ADDR_W-1:0] s_csr_addr;
  logic [`BSK_XLEN-1:0] s_csr_wdata;
  logic s_csr_rvalid;
  logic [`BSK_XLEN-1:0] s_csr_rdata;
  logic s_csr_error;

  // Error interrupt
  logic m_err_irq;

endinterface
