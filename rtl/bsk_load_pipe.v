// Load pipe

`include "bsk_defines.vh"

module bsk_load_pipe #(
    // The pipe number only names the instance, both pipes are the same logic.
    /* verilator lint_off UNUSEDPARAM */
    parameter PIPE = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // Load issue
    input  wire                     s_ld_valid,
    output wire                     s_ld_ready,
    input  wire [`BSK_LQ_IDX_W-1:0] s_ld_lq_idx,
    input  wire [    `BSK_OP_W-1:0] s_ld_op,
    input  wire [  `BSK_SIZE_W-1:0] s_ld_size,
    input  wire                     s_ld_signed,
    input  wire [   `BSK_SSN_W-1:0] s_ld_ssn_older,
    input  wire                     s_ld_pred_hit,
    input  wire [   `BSK_SSN_W-1:0] s_ld_pred_ssn,
    input  wire [    `BSK_VA_W-1:0] s_ld_base,
    input  wire [   `BSK_IMM_W-1:0] s_ld_imm,
    input  wire [  `BSK_ASID_W-1:0] s_ld_asid,

    // Load result
    output wire                     m_ldr_valid,
    output wire [`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx,
    output wire [   `BSK_RES_W-1:0] m_ldr_status,
    output wire [    `BSK_XLEN-1:0] m_ldr_data,
    output wire [ `BSK_CAUSE_W-1:0] m_ldr_cause,
    output wire [  `BSK_WAKE_W-1:0] m_ldr_wake,
    output wire [   `BSK_SSN_W-1:0] m_ldr_wake_arg,

    // Re-execution from verify
    input  wire                     s_rx_valid,
    output wire                     s_rx_ready,
    input  wire [`BSK_LQ_IDX_W-1:0] s_rx_lq_idx,
    input  wire [  `BSK_SIZE_W-1:0] s_rx_size,
    input  wire                     s_rx_signed,
    input  wire [    `BSK_PA_W-1:0] s_rx_paddr,
    input  wire [    `BSK_PA_W-1:0] s_rx_paddr2,
    input  wire                     s_rx_split,
    input  wire [    `BSK_XLEN-1:0] s_rx_value,
    output wire                     m_rxr_valid,
    output wire [`BSK_LQ_IDX_W-1:0] m_rxr_lq_idx,
    output wire [    `BSK_RX_W-1:0] m_rxr_status,
    output wire [    `BSK_XLEN-1:0] m_rxr_value,

    // Final result of a performed operation
    input  wire                     s_pr_valid,
    output wire                     s_pr_ready,
    input  wire [`BSK_LQ_IDX_W-1:0] s_pr_lq_idx,
    input  wire                     s_pr_fault,
    input  wire [ `BSK_CAUSE_W-1:0] s_pr_cause,
    input  wire [    `BSK_XLEN-1:0] s_pr_data,
    input  wire                     s_pr_report,

    // SQ data read for the atomics unit
    input wire                  s_sqf_valid,
    input wire [`BSK_SSN_W-1:0] s_sqf_ssn,

    // DTLB lookup
    output wire                         m_tlb_valid,
    output wire [        `BSK_VA_W-1:0] m_tlb_va,
    output wire                         m_tlb_store,
    output wire                         m_tlb_atomic,
    output wire [`BSK_ACCESS_LEN_W-1:0] m_tlb_len,
    output wire [       `BSK_SSN_W-1:0] m_tlb_ssn,
    output wire [    `BSK_LQ_IDX_W-1:0] m_tlb_lq_idx,
    output wire                         m_tlb_part2,
    output wire                         m_tlb_first,
    // A lookup that neither misses nor faults is a hit, so the hit flag is redundant here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                         m_tlb_hit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         m_tlb_miss,
    input  wire [        `BSK_PA_W-1:0] m_tlb_pa,
    input  wire                         m_tlb_fault,
    input  wire [     `BSK_CAUSE_W-1:0] m_tlb_cause,
    input  wire                         m_tlb_chk_fault,
    input  wire [     `BSK_CAUSE_W-1:0] m_tlb_chk_cause,
    input  wire                         m_tlb_uncached,

    // L1 tag, data and miss ports
    output wire                      m_l1_s1_valid,
    output wire [ `BSK_L1_SET_W-1:0] m_l1_s1_set,
    output wire                      m_l1_s2_valid,
    output wire [ `BSK_L1_TAG_W-1:0] m_l1_s2_ptag,
    input  wire                      m_l1_s2_hit,
    input  wire [ `BSK_L1_WAY_W-1:0] m_l1_s2_way,
    input  wire                      m_l1_s2_mshr_hit,
    input  wire [   `BSK_MSHR_W-1:0] m_l1_s2_mshr_id,
    input  wire                      m_l1_s2_err,
    output wire                      m_l1_s3_rd_valid,
    output wire [ `BSK_L1_SET_W-1:0] m_l1_s3_set,
    output wire [ `BSK_L1_WAY_W-1:0] m_l1_s3_way,
    output wire [`BSK_L1_BANK_W-1:0] m_l1_s3_bank,
    input  wire                      m_l1_s3_grant,
    output wire                      m_l1_s3_miss_valid,
    output wire [   `BSK_LINE_W-1:0] m_l1_s3_miss_line,
    output wire                      m_l1_s3_miss_unique,
    output wire [ `BSK_LQ_IDX_W-1:0] m_l1_s3_lq_idx,
    input  wire                      m_l1_s3_miss_ack,
    input  wire [   `BSK_MSHR_W-1:0] m_l1_s3_miss_id,
    input  wire [     `BSK_XLEN-1:0] m_l1_s4_data,
    input  wire                      m_l1_s4_kept,
    input  wire                      m_l1_s4_cancel,

    // SQ forwarding read
    output wire                   m_fw_rd_en,
    output wire [ `BSK_SSN_W-1:0] m_fw_rd_ssn,
    input  wire                   m_fw_ssn_match,
    input  wire                   m_fw_addr_valid,
    input  wire                   m_fw_data_valid,
    input  wire [  `BSK_OP_W-1:0] m_fw_op,
    input  wire [`BSK_SIZE_W-1:0] m_fw_size,
    input  wire [  `BSK_PA_W-1:0] m_fw_paddr,
    input  wire                   m_fw_split,
    input  wire [  `BSK_XLEN-1:0] m_fw_data,
    input  wire                   m_fw_fault,

    // LQ execute write
    output wire                     m_exe_valid,
    output wire [`BSK_LQ_IDX_W-1:0] m_exe_lq_idx,
    output wire [   `BSK_RES_W-1:0] m_exe_status,
    output wire [    `BSK_PA_W-1:0] m_exe_paddr,
    output wire [    `BSK_PA_W-1:0] m_exe_paddr2,
    output wire                     m_exe_split,
    output wire [   `BSK_SSN_W-1:0] m_exe_nvul_ssn,
    output wire [   `BSK_EVT_W-1:0] m_exe_nvul_evt,
    output wire [    `BSK_XLEN-1:0] m_exe_value,
    output wire [ `BSK_CAUSE_W-1:0] m_exe_cause,
    output wire                     m_exe_uncached,

    // Tracker, SSBF and mode state
    input wire [`BSK_SSN_W-1:0] ssn_complete,
    input wire [`BSK_EVT_W-1:0] evt_count,
    input wire                  mode_ssbd,
    input wire                  mode_dsc_off,

    // Rollback and LQ allocation
    input wire                     rb_valid,
    input wire [`BSK_LQ_PTR_W-1:0] rb_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] lq_head,
    input wire [`BSK_LQ_PTR_W-1:0] lq_tail,

    // Wake broadcasts
    input wire [             1:0] wake_st_valid,
    input wire [2*`BSK_SSN_W-1:0] wake_st_ssn,
    input wire                    wake_fill_valid,
    input wire [ `BSK_MSHR_W-1:0] wake_fill_mshr,
    input wire                    wake_tlb,

    // Wait mark of the load in S2
    output wire [`BSK_LQ_IDX_W-1:0] m_mark_lq_idx,
    input  wire                     s_mark,

    // Counter events
    output wire pred_miss,
    output wire forward,
    output wire delay
);

  // Rollback span, shared by every stage
  wire [`BSK_LQ_PTR_W-1:0] rb_span = rb_old_lq_ptr - rb_lq_ptr;

  // Stage registers
  wire s2_valid_reg;
  wire s2_rx_reg;
  wire s2_part2_reg;
  wire s2_split_reg;
  wire [`BSK_LQ_IDX_W-1:0] s2_lq_idx_reg;
  wire [`BSK_OP_W-1:0] s2_op_reg;
  wire [`BSK_SIZE_W-1:0] s2_size_reg;
  wire s2_signed_reg;
  wire [`BSK_SSN_W-1:0] s2_ssn_older_reg;
  wire s2_pred_reg;
  wire [`BSK_SSN_W-1:0] s2_pred_ssn_reg;
  wire [`BSK_XLEN-1:0] s2_word_reg;
  wire [`BSK_PA_W-1:0] s2_paddr_reg;
  wire s2_lookup_reg;
  wire s2_l1_read_reg;
  wire s2_misaligned_reg;
  wire s2_result_reg;
  wire s2_report_reg;
  wire s2_result_fault_reg;
  wire [`BSK_CAUSE_W-1:0] s2_result_cause_reg;
  wire s3_result_reg;
  wire s3_report_reg;
  wire s3_result_fault_reg;
  wire [`BSK_CAUSE_W-1:0] s3_result_cause_reg;
  wire s4_result_reg;
  wire s4_report_reg;
  wire s3_valid_reg;
  wire s3_rx_reg;
  wire s3_part2_reg;
  wire s3_split_reg;
  wire [`BSK_LQ_IDX_W-1:0] s3_lq_idx_reg;
  wire [`BSK_OP_W-1:0] s3_op_reg;
  wire [`BSK_SIZE_W-1:0] s3_size_reg;
  wire s3_signed_reg;
  wire [`BSK_SSN_W-1:0] s3_ssn_older_reg;
  wire s3_pred_reg;
  wire [`BSK_SSN_W-1:0] s3_pred_ssn_reg;
  wire [`BSK_XLEN-1:0] s3_word_reg;
  wire [`BSK_PA_W-1:0] s3_paddr_reg;
  wire s3_lookup_reg;
  wire s3_misaligned_reg;
  wire s3_tlb_miss_reg;
  wire s3_tlb_fault_reg;
  wire [`BSK_CAUSE_W-1:0] s3_tlb_cause_reg;
  wire s3_l1_hit_reg;
  wire [`BSK_L1_WAY_W-1:0] s3_way_reg;
  wire s3_mshr_hit_reg;
  wire [`BSK_MSHR_W-1:0] s3_mshr_id_reg;
  wire s3_l1_err_reg;
  wire s3_fw_match_reg;
  wire s3_fw_addr_valid_reg;
  wire s3_fw_data_valid_reg;
  wire s3_fw_fault_reg;
  wire [`BSK_OP_W-1:0] s3_fw_op_reg;
  wire [`BSK_SIZE_W-1:0] s3_fw_size_reg;
  wire [`BSK_PA_W-1:0] s3_fw_paddr_reg;
  wire s3_fw_split_reg;
  wire [`BSK_XLEN-1:0] s3_fw_data_reg;
  wire s3_store_seen_reg;
  wire s3_fill_seen_reg;
  wire s3_tlb_seen_reg;
  wire s4_valid_reg;
  wire s4_rx_reg;
  wire s4_part2_reg;
  wire s4_split_reg;
  wire [`BSK_LQ_IDX_W-1:0] s4_lq_idx_reg;
  wire [`BSK_SIZE_W-1:0] s4_size_reg;
  wire s4_signed_reg;
  wire [`BSK_XLEN-1:0] s4_word_reg;
  wire [`BSK_PA_W-1:0] s4_paddr_reg;
  wire [`BSK_RES_W-1:0] s4_status_reg;
  wire [`BSK_WAKE_W-1:0] s4_wake_reg;
  wire [`BSK_SSN_W-1:0] s4_arg_reg;
  wire [`BSK_CAUSE_W-1:0] s4_cause_reg;
  wire s4_from_l1_reg;
  wire [`BSK_XLEN-1:0] s4_fw_data_reg;
  wire [`BSK_ADDR_WORD_LSB-1:0] s4_shift_reg;
  wire [`BSK_SSN_W-1:0] s4_nvul_ssn_reg;
  wire [`BSK_EVT_W-1:0] s4_nvul_evt_reg;
  wire s4_uncached_reg;
  wire s4_tlb_replay_reg;
  wire s4_fill_valid_reg;
  wire [`BSK_MSHR_W-1:0] s4_fill_mshr_reg;

  // Take the wait mark into S3
  reg s3_mark_reg;
  reg out_delay_reg;
  wire s4_delay_reg;

  assign m_mark_lq_idx  = s2_lq_idx_reg;
  assign m_l1_s3_lq_idx = s3_lq_idx_reg;

  always @(posedge clk) begin
    s3_mark_reg   <= s_mark;
    out_delay_reg <= s4_delay_reg;
  end

  assign delay = m_ldr_valid & out_delay_reg;

  // S1, address generation
  bsk_load_pipe_agu u_agu (
      .clk(clk),
      .rst_n(rst_n),
      .s_ld_valid(s_ld_valid),
      .s_ld_ready(s_ld_ready),
      .s_ld_lq_idx(s_ld_lq_idx),
      .s_ld_op(s_ld_op),
      .s_ld_size(s_ld_size),
      .s_ld_signed(s_ld_signed),
      .s_ld_ssn_older(s_ld_ssn_older),
      .s_ld_pred_hit(s_ld_pred_hit),
      .s_ld_pred_ssn(s_ld_pred_ssn),
      .s_ld_base(s_ld_base),
      .s_ld_imm(s_ld_imm),
      .s_ld_asid(s_ld_asid),
      .s_rx_valid(s_rx_valid),
      .s_rx_ready(s_rx_ready),
      .s_rx_lq_idx(s_rx_lq_idx),
      .s_rx_size(s_rx_size),
      .s_rx_signed(s_rx_signed),
      .s_rx_paddr(s_rx_paddr),
      .s_rx_paddr2(s_rx_paddr2),
      .s_rx_split(s_rx_split),
      .s_rx_value(s_rx_value),
      .s_pr_valid(s_pr_valid),
      .s_pr_ready(s_pr_ready),
      .s_pr_lq_idx(s_pr_lq_idx),
      .s_pr_fault(s_pr_fault),
      .s_pr_cause(s_pr_cause),
      .s_pr_data(s_pr_data),
      .s_pr_report(s_pr_report),
      .s_sqf_valid(s_sqf_valid),
      .s_sqf_ssn(s_sqf_ssn),
      .m_tlb_valid(m_tlb_valid),
      .m_tlb_va(m_tlb_va),
      .m_tlb_store(m_tlb_store),
      .m_tlb_atomic(m_tlb_atomic),
      .m_tlb_len(m_tlb_len),
      .m_tlb_ssn(m_tlb_ssn),
      .m_tlb_lq_idx(m_tlb_lq_idx),
      .m_tlb_part2(m_tlb_part2),
      .m_tlb_first(m_tlb_first),
      .m_l1_s1_valid(m_l1_s1_valid),
      .m_l1_s1_set(m_l1_s1_set),
      .m_fw_rd_en(m_fw_rd_en),
      .m_fw_rd_ssn(m_fw_rd_ssn),
      .ssn_complete(ssn_complete),
      .rb_valid(rb_valid),
      .rb_lq_idx(rb_lq_ptr[`BSK_LQ_IDX_W-1:0]),
      .rb_span(rb_span),
      .lq_head(lq_head),
      .lq_tail(lq_tail),
      .s2_valid_reg(s2_valid_reg),
      .s2_rx_reg(s2_rx_reg),
      .s2_part2_reg(s2_part2_reg),
      .s2_split_reg(s2_split_reg),
      .s2_lq_idx_reg(s2_lq_idx_reg),
      .s2_op_reg(s2_op_reg),
      .s2_size_reg(s2_size_reg),
      .s2_signed_reg(s2_signed_reg),
      .s2_ssn_older_reg(s2_ssn_older_reg),
      .s2_pred_reg(s2_pred_reg),
      .s2_pred_ssn_reg(s2_pred_ssn_reg),
      .s2_word_reg(s2_word_reg),
      .s2_paddr_reg(s2_paddr_reg),
      .s2_lookup_reg(s2_lookup_reg),
      .s2_l1_read_reg(s2_l1_read_reg),
      .s2_misaligned_reg(s2_misaligned_reg),
      .s2_result_reg(s2_result_reg),
      .s2_report_reg(s2_report_reg),
      .s2_result_fault_reg(s2_result_fault_reg),
      .s2_result_cause_reg(s2_result_cause_reg)
  );

  // S2, translation and tag compare
  bsk_load_pipe_tag u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .m_tlb_miss(m_tlb_miss),
      .m_tlb_pa(m_tlb_pa),
      .m_tlb_fault(m_tlb_fault),
      .m_tlb_cause(m_tlb_cause),
      .m_l1_s2_valid(m_l1_s2_valid),
      .m_l1_s2_ptag(m_l1_s2_ptag),
      .m_l1_s2_hit(m_l1_s2_hit),
      .m_l1_s2_way(m_l1_s2_way),
      .m_l1_s2_mshr_hit(m_l1_s2_mshr_hit),
      .m_l1_s2_mshr_id(m_l1_s2_mshr_id),
      .m_l1_s2_err(m_l1_s2_err),
      .m_fw_ssn_match(m_fw_ssn_match),
      .m_fw_addr_valid(m_fw_addr_valid),
      .m_fw_data_valid(m_fw_data_valid),
      .m_fw_op(m_fw_op),
      .m_fw_size(m_fw_size),
      .m_fw_paddr(m_fw_paddr),
      .m_fw_split(m_fw_split),
      .m_fw_data(m_fw_data),
      .m_fw_fault(m_fw_fault),
      .rb_valid(rb_valid),
      .rb_lq_idx(rb_lq_ptr[`BSK_LQ_IDX_W-1:0]),
      .rb_span(rb_span),
      .wake_st_valid(wake_st_valid),
      .wake_st_ssn(wake_st_ssn),
      .wake_fill_valid(wake_fill_valid),
      .wake_fill_mshr(wake_fill_mshr),
      .wake_tlb(wake_tlb),
      .s2_valid_reg(s2_valid_reg),
      .s2_rx_reg(s2_rx_reg),
      .s2_part2_reg(s2_part2_reg),
      .s2_split_reg(s2_split_reg),
      .s2_lq_idx_reg(s2_lq_idx_reg),
      .s2_op_reg(s2_op_reg),
      .s2_size_reg(s2_size_reg),
      .s2_signed_reg(s2_signed_reg),
      .s2_ssn_older_reg(s2_ssn_older_reg),
      .s2_pred_reg(s2_pred_reg),
      .s2_pred_ssn_reg(s2_pred_ssn_reg),
      .s2_word_reg(s2_word_reg),
      .s2_paddr_reg(s2_paddr_reg),
      .s2_lookup_reg(s2_lookup_reg),
      .s2_l1_read_reg(s2_l1_read_reg),
      .s2_misaligned_reg(s2_misaligned_reg),
      .s2_result_reg(s2_result_reg),
      .s2_report_reg(s2_report_reg),
      .s2_result_fault_reg(s2_result_fault_reg),
      .s2_result_cause_reg(s2_result_cause_reg),
      .s3_valid_reg(s3_valid_reg),
      .s3_rx_reg(s3_rx_reg),
      .s3_part2_reg(s3_part2_reg),
      .s3_split_reg(s3_split_reg),
      .s3_lq_idx_reg(s3_lq_idx_reg),
      .s3_op_reg(s3_op_reg),
      .s3_size_reg(s3_size_reg),
      .s3_signed_reg(s3_signed_reg),
      .s3_ssn_older_reg(s3_ssn_older_reg),
      .s3_pred_reg(s3_pred_reg),
      .s3_pred_ssn_reg(s3_pred_ssn_reg),
      .s3_word_reg(s3_word_reg),
      .s3_paddr_reg(s3_paddr_reg),
      .s3_lookup_reg(s3_lookup_reg),
      .s3_misaligned_reg(s3_misaligned_reg),
      .s3_tlb_miss_reg(s3_tlb_miss_reg),
      .s3_tlb_fault_reg(s3_tlb_fault_reg),
      .s3_tlb_cause_reg(s3_tlb_cause_reg),
      .s3_l1_hit_reg(s3_l1_hit_reg),
      .s3_way_reg(s3_way_reg),
      .s3_mshr_hit_reg(s3_mshr_hit_reg),
      .s3_mshr_id_reg(s3_mshr_id_reg),
      .s3_l1_err_reg(s3_l1_err_reg),
      .s3_fw_match_reg(s3_fw_match_reg),
      .s3_fw_addr_valid_reg(s3_fw_addr_valid_reg),
      .s3_fw_data_valid_reg(s3_fw_data_valid_reg),
      .s3_fw_fault_reg(s3_fw_fault_reg),
      .s3_fw_op_reg(s3_fw_op_reg),
      .s3_fw_size_reg(s3_fw_size_reg),
      .s3_fw_paddr_reg(s3_fw_paddr_reg),
      .s3_fw_split_reg(s3_fw_split_reg),
      .s3_fw_data_reg(s3_fw_data_reg),
      .s3_store_seen_reg(s3_store_seen_reg),
      .s3_fill_seen_reg(s3_fill_seen_reg),
      .s3_tlb_seen_reg(s3_tlb_seen_reg),
      .s3_result_reg(s3_result_reg),
      .s3_report_reg(s3_report_reg),
      .s3_result_fault_reg(s3_result_fault_reg),
      .s3_result_cause_reg(s3_result_cause_reg)
  );

  // S3, forwarding and path
  bsk_load_pipe_fwd u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .m_tlb_chk_fault(m_tlb_chk_fault),
      .m_tlb_chk_cause(m_tlb_chk_cause),
      .m_tlb_uncached(m_tlb_uncached),
      .m_l1_s3_rd_valid(m_l1_s3_rd_valid),
      .m_l1_s3_set(m_l1_s3_set),
      .m_l1_s3_way(m_l1_s3_way),
      .m_l1_s3_bank(m_l1_s3_bank),
      .m_l1_s3_grant(m_l1_s3_grant),
      .m_l1_s3_miss_valid(m_l1_s3_miss_valid),
      .m_l1_s3_miss_line(m_l1_s3_miss_line),
      .m_l1_s3_miss_unique(m_l1_s3_miss_unique),
      .m_l1_s3_miss_ack(m_l1_s3_miss_ack),
      .m_l1_s3_miss_id(m_l1_s3_miss_id),
      .ssn_complete(ssn_complete),
      .evt_count(evt_count),
      .mode_ssbd(mode_ssbd),
      .rb_valid(rb_valid),
      .rb_lq_idx(rb_lq_ptr[`BSK_LQ_IDX_W-1:0]),
      .rb_span(rb_span),
      .wake_st_valid(wake_st_valid),
      .wake_st_ssn(wake_st_ssn),
      .wake_fill_valid(wake_fill_valid),
      .wake_fill_mshr(wake_fill_mshr),
      .wake_tlb(wake_tlb),
      .pred_miss(pred_miss),
      .forward(forward),
      .mode_dsc_off(mode_dsc_off),
      .s3_mark_reg(s3_mark_reg),
      .s4_delay_reg(s4_delay_reg),
      .s3_valid_reg(s3_valid_reg),
      .s3_rx_reg(s3_rx_reg),
      .s3_part2_reg(s3_part2_reg),
      .s3_split_reg(s3_split_reg),
      .s3_lq_idx_reg(s3_lq_idx_reg),
      .s3_op_reg(s3_op_reg),
      .s3_size_reg(s3_size_reg),
      .s3_signed_reg(s3_signed_reg),
      .s3_ssn_older_reg(s3_ssn_older_reg),
      .s3_pred_reg(s3_pred_reg),
      .s3_pred_ssn_reg(s3_pred_ssn_reg),
      .s3_word_reg(s3_word_reg),
      .s3_paddr_reg(s3_paddr_reg),
      .s3_lookup_reg(s3_lookup_reg),
      .s3_misaligned_reg(s3_misaligned_reg),
      .s3_tlb_miss_reg(s3_tlb_miss_reg),
      .s3_tlb_fault_reg(s3_tlb_fault_reg),
      .s3_tlb_cause_reg(s3_tlb_cause_reg),
      .s3_l1_hit_reg(s3_l1_hit_reg),
      .s3_way_reg(s3_way_reg),
      .s3_mshr_hit_reg(s3_mshr_hit_reg),
      .s3_mshr_id_reg(s3_mshr_id_reg),
      .s3_l1_err_reg(s3_l1_err_reg),
      .s3_fw_match_reg(s3_fw_match_reg),
      .s3_fw_addr_valid_reg(s3_fw_addr_valid_reg),
      .s3_fw_data_valid_reg(s3_fw_data_valid_reg),
      .s3_fw_fault_reg(s3_fw_fault_reg),
      .s3_fw_op_reg(s3_fw_op_reg),
      .s3_fw_size_reg(s3_fw_size_reg),
      .s3_fw_paddr_reg(s3_fw_paddr_reg),
      .s3_fw_split_reg(s3_fw_split_reg),
      .s3_fw_data_reg(s3_fw_data_reg),
      .s3_store_seen_reg(s3_store_seen_reg),
      .s3_fill_seen_reg(s3_fill_seen_reg),
      .s3_tlb_seen_reg(s3_tlb_seen_reg),
      .s3_result_reg(s3_result_reg),
      .s3_report_reg(s3_report_reg),
      .s3_result_fault_reg(s3_result_fault_reg),
      .s3_result_cause_reg(s3_result_cause_reg),
      .s4_valid_reg(s4_valid_reg),
      .s4_rx_reg(s4_rx_reg),
      .s4_part2_reg(s4_part2_reg),
      .s4_split_reg(s4_split_reg),
      .s4_lq_idx_reg(s4_lq_idx_reg),
      .s4_size_reg(s4_size_reg),
      .s4_signed_reg(s4_signed_reg),
      .s4_word_reg(s4_word_reg),
      .s4_paddr_reg(s4_paddr_reg),
      .s4_status_reg(s4_status_reg),
      .s4_wake_reg(s4_wake_reg),
      .s4_arg_reg(s4_arg_reg),
      .s4_cause_reg(s4_cause_reg),
      .s4_from_l1_reg(s4_from_l1_reg),
      .s4_fw_data_reg(s4_fw_data_reg),
      .s4_shift_reg(s4_shift_reg),
      .s4_nvul_ssn_reg(s4_nvul_ssn_reg),
      .s4_nvul_evt_reg(s4_nvul_evt_reg),
      .s4_uncached_reg(s4_uncached_reg),
      .s4_tlb_replay_reg(s4_tlb_replay_reg),
      .s4_fill_valid_reg(s4_fill_valid_reg),
      .s4_fill_mshr_reg(s4_fill_mshr_reg),
      .s4_result_reg(s4_result_reg),
      .s4_report_reg(s4_report_reg)
  );

  // S4, align, merge and result
  bsk_load_pipe_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .m_ldr_valid(m_ldr_valid),
      .m_ldr_lq_idx(m_ldr_lq_idx),
      .m_ldr_status(m_ldr_status),
      .m_ldr_data(m_ldr_data),
      .m_ldr_cause(m_ldr_cause),
      .m_ldr_wake(m_ldr_wake),
      .m_ldr_wake_arg(m_ldr_wake_arg),
      .m_rxr_valid(m_rxr_valid),
      .m_rxr_lq_idx(m_rxr_lq_idx),
      .m_rxr_status(m_rxr_status),
      .m_rxr_value(m_rxr_value),
      .m_l1_s4_data(m_l1_s4_data),
      .m_l1_s4_cancel(m_l1_s4_cancel),
      .m_l1_s4_kept(m_l1_s4_kept),
      .m_exe_valid(m_exe_valid),
      .m_exe_lq_idx(m_exe_lq_idx),
      .m_exe_status(m_exe_status),
      .m_exe_paddr(m_exe_paddr),
      .m_exe_paddr2(m_exe_paddr2),
      .m_exe_split(m_exe_split),
      .m_exe_nvul_ssn(m_exe_nvul_ssn),
      .m_exe_nvul_evt(m_exe_nvul_evt),
      .m_exe_value(m_exe_value),
      .m_exe_cause(m_exe_cause),
      .m_exe_uncached(m_exe_uncached),
      .ssn_complete(ssn_complete),
      .rb_valid(rb_valid),
      .rb_lq_idx(rb_lq_ptr[`BSK_LQ_IDX_W-1:0]),
      .rb_span(rb_span),
      .wake_st_valid(wake_st_valid),
      .wake_st_ssn(wake_st_ssn),
      .wake_fill_valid(wake_fill_valid),
      .wake_fill_mshr(wake_fill_mshr),
      .wake_tlb(wake_tlb),
      .s4_valid_reg(s4_valid_reg),
      .s4_rx_reg(s4_rx_reg),
      .s4_part2_reg(s4_part2_reg),
      .s4_split_reg(s4_split_reg),
      .s4_lq_idx_reg(s4_lq_idx_reg),
      .s4_size_reg(s4_size_reg),
      .s4_signed_reg(s4_signed_reg),
      .s4_word_reg(s4_word_reg),
      .s4_paddr_reg(s4_paddr_reg),
      .s4_status_reg(s4_status_reg),
      .s4_wake_reg(s4_wake_reg),
      .s4_arg_reg(s4_arg_reg),
      .s4_cause_reg(s4_cause_reg),
      .s4_from_l1_reg(s4_from_l1_reg),
      .s4_fw_data_reg(s4_fw_data_reg),
      .s4_shift_reg(s4_shift_reg),
      .s4_nvul_ssn_reg(s4_nvul_ssn_reg),
      .s4_nvul_evt_reg(s4_nvul_evt_reg),
      .s4_uncached_reg(s4_uncached_reg),
      .s4_tlb_replay_reg(s4_tlb_replay_reg),
      .s4_fill_valid_reg(s4_fill_valid_reg),
      .s4_fill_mshr_reg(s4_fill_mshr_reg),
      .s4_result_reg(s4_result_reg),
      .s4_report_reg(s4_report_reg)
  );

endmodule
