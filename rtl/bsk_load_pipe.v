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

    // DTLB lookup
    output wire                    m_tlb_valid,
    output wire [   `BSK_VA_W-1:0] m_tlb_va,
    output wire                    m_tlb_store,
    output wire                    m_tlb_atomic,
    output wire [             3:0] m_tlb_len,
    // A lookup that neither misses nor faults is a hit, so the hit flag is redundant here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    m_tlb_hit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    m_tlb_miss,
    input  wire [   `BSK_PA_W-1:0] m_tlb_pa,
    input  wire                    m_tlb_fault,
    input  wire [`BSK_CAUSE_W-1:0] m_tlb_cause,
    input  wire                    m_tlb_chk_fault,
    input  wire [`BSK_CAUSE_W-1:0] m_tlb_chk_cause,
    input  wire                    m_tlb_uncached,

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
    input  wire                      m_l1_s3_miss_ack,
    input  wire [   `BSK_MSHR_W-1:0] m_l1_s3_miss_id,
    input  wire [     `BSK_XLEN-1:0] m_l1_s4_data,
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

    // Rollback
    input wire                     rb_valid,
    input wire [`BSK_LQ_PTR_W-1:0] rb_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr,

    // Wake broadcasts
    input wire [             1:0] wake_st_valid,
    input wire [2*`BSK_SSN_W-1:0] wake_st_ssn,
    input wire                    wake_fill_valid,
    input wire [ `BSK_MSHR_W-1:0] wake_fill_mshr,
    input wire                    wake_tlb,

    // Counter event
    output wire pred_miss
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer VA = `BSK_VA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer EVT = `BSK_EVT_W;
  localparam integer WAKE = `BSK_WAKE_W;
  localparam integer CAUSE = `BSK_CAUSE_W;

  // S3 paths
  localparam [2:0] PATH_TLB = 3'd0;
  localparam [2:0] PATH_FAULT = 3'd1;
  localparam [2:0] PATH_DEFER = 3'd2;
  localparam [2:0] PATH_REPLAY = 3'd3;
  localparam [2:0] PATH_FORWARD = 3'd4;
  localparam [2:0] PATH_L1 = 3'd5;

  // Modulo SSN order, first strictly older than second
  function automatic ssn_older;
    input [SSN-1:0] first;
    input [SSN-1:0] second;
    reg [SSN-1:0] distance;
    begin
      distance  = second - first;
      ssn_older = (distance != {SSN{1'b0}}) && !distance[SSN-1];
    end
  endfunction

  // LQ index inside the rollback range
  function automatic lq_in_range;
    input [LQI-1:0] index;
    input [LQI-1:0] from;
    input [LQP-1:0] span;
    reg [LQI-1:0] distance;
    begin
      distance    = index - from;
      lq_in_range = {1'b0, distance} < span;
    end
  endfunction

  // Store broadcast of one SSN on either lane
  function automatic store_woken;
    input [1:0] valid;
    input [2*SSN-1:0] ssns;
    input [SSN-1:0] ssn;
    begin
      store_woken = (valid[0] && (ssns[0+:SSN] == ssn)) || (valid[1] && (ssns[SSN+:SSN] == ssn));
    end
  endfunction

  // Wake condition after the broadcasts seen so far
  function automatic [WAKE-1:0] wake_after;
    input [WAKE-1:0] wake;
    input store_seen;
    input fill_seen;
    input tlb_seen;
    input complete_seen;
    begin
      wake_after = wake;
      case (wake)
        `BSK_WAKE_STORE:    if (store_seen || complete_seen) wake_after = `BSK_WAKE_NOW;
        `BSK_WAKE_COMPLETE: if (complete_seen) wake_after = `BSK_WAKE_NOW;
        `BSK_WAKE_FILL:     if (fill_seen) wake_after = `BSK_WAKE_NOW;
        `BSK_WAKE_TLB:      if (tlb_seen) wake_after = `BSK_WAKE_NOW;
        default:            wake_after = wake;
      endcase
    end
  endfunction

  // Byte enables of an access from byte 0
  function automatic [7:0] size_mask;
    input [`BSK_SIZE_W-1:0] size;
    begin
      case (size)
        `BSK_SIZE_B:  size_mask = 8'h01;
        `BSK_SIZE_H:  size_mask = 8'h03;
        `BSK_SIZE_W4: size_mask = 8'h0f;
        default:      size_mask = 8'hff;
      endcase
    end
  endfunction

  // Sign or zero extension by size
  function automatic [XLEN-1:0] extend;
    input [XLEN-1:0] raw;
    input [`BSK_SIZE_W-1:0] size;
    input is_signed;
    begin
      case (size)
        `BSK_SIZE_B:  extend = {{56{is_signed & raw[7]}}, raw[7:0]};
        `BSK_SIZE_H:  extend = {{48{is_signed & raw[15]}}, raw[15:0]};
        `BSK_SIZE_W4: extend = {{32{is_signed & raw[31]}}, raw[31:0]};
        default:      extend = raw;
      endcase
    end
  endfunction

  // Second part of a split, entering S1 next cycle
  reg                     second_valid_reg;
  reg                     second_rx_reg;
  reg [          LQI-1:0] second_lq_idx_reg;
  reg [    `BSK_OP_W-1:0] second_op_reg;
  reg [  `BSK_SIZE_W-1:0] second_size_reg;
  reg                     second_signed_reg;
  reg [          SSN-1:0] second_ssn_older_reg;
  reg [         XLEN-1:0] second_word_reg;
  reg [           PA-1:0] second_paddr_reg;
  reg [              3:0] second_len_reg;

  // S2 stage
  reg                     s2_valid_reg;
  reg                     s2_rx_reg;
  reg                     s2_part2_reg;
  reg                     s2_split_reg;
  reg [          LQI-1:0] s2_lq_idx_reg;
  reg [    `BSK_OP_W-1:0] s2_op_reg;
  reg [  `BSK_SIZE_W-1:0] s2_size_reg;
  reg                     s2_signed_reg;
  reg [          SSN-1:0] s2_ssn_older_reg;
  reg                     s2_pred_reg;
  reg [          SSN-1:0] s2_pred_ssn_reg;
  reg [         XLEN-1:0] s2_word_reg;
  reg [           PA-1:0] s2_paddr_reg;
  reg                     s2_lookup_reg;
  reg                     s2_l1_read_reg;
  reg                     s2_misaligned_reg;

  // S3 stage
  reg                     s3_valid_reg;
  reg                     s3_rx_reg;
  reg                     s3_part2_reg;
  reg                     s3_split_reg;
  reg [          LQI-1:0] s3_lq_idx_reg;
  reg [    `BSK_OP_W-1:0] s3_op_reg;
  reg [  `BSK_SIZE_W-1:0] s3_size_reg;
  reg                     s3_signed_reg;
  reg [          SSN-1:0] s3_ssn_older_reg;
  reg                     s3_pred_reg;
  reg [          SSN-1:0] s3_pred_ssn_reg;
  reg [         XLEN-1:0] s3_word_reg;
  reg [           PA-1:0] s3_paddr_reg;
  reg                     s3_lookup_reg;
  reg                     s3_misaligned_reg;
  reg                     s3_tlb_miss_reg;
  reg                     s3_tlb_fault_reg;
  reg [        CAUSE-1:0] s3_tlb_cause_reg;
  reg                     s3_l1_hit_reg;
  reg [`BSK_L1_WAY_W-1:0] s3_way_reg;
  reg                     s3_mshr_hit_reg;
  reg [  `BSK_MSHR_W-1:0] s3_mshr_id_reg;
  reg                     s3_l1_err_reg;
  reg                     s3_fw_match_reg;
  reg                     s3_fw_addr_valid_reg;
  reg                     s3_fw_data_valid_reg;
  reg                     s3_fw_fault_reg;
  reg [    `BSK_OP_W-1:0] s3_fw_op_reg;
  reg [  `BSK_SIZE_W-1:0] s3_fw_size_reg;
  reg [           PA-1:0] s3_fw_paddr_reg;
  reg                     s3_fw_split_reg;
  reg [         XLEN-1:0] s3_fw_data_reg;
  reg                     s3_store_seen_reg;
  reg                     s3_fill_seen_reg;
  reg                     s3_tlb_seen_reg;

  // S4 stage
  reg                     s4_valid_reg;
  reg                     s4_rx_reg;
  reg                     s4_part2_reg;
  reg                     s4_split_reg;
  reg [          LQI-1:0] s4_lq_idx_reg;
  reg [  `BSK_SIZE_W-1:0] s4_size_reg;
  reg                     s4_signed_reg;
  reg [         XLEN-1:0] s4_word_reg;
  reg [           PA-1:0] s4_paddr_reg;
  reg [   `BSK_RES_W-1:0] s4_status_reg;
  reg [         WAKE-1:0] s4_wake_reg;
  reg [          SSN-1:0] s4_arg_reg;
  reg [        CAUSE-1:0] s4_cause_reg;
  reg                     s4_from_l1_reg;
  reg [         XLEN-1:0] s4_fw_data_reg;
  reg [              2:0] s4_shift_reg;
  reg [          SSN-1:0] s4_nvul_ssn_reg;
  reg [          EVT-1:0] s4_nvul_evt_reg;
  reg                     s4_uncached_reg;
  reg                     s4_tlb_replay_reg;

  // First part of a split, waiting for the second
  reg                     hold_valid_reg;
  reg [   `BSK_RES_W-1:0] hold_status_reg;
  reg [         WAKE-1:0] hold_wake_reg;
  reg [          SSN-1:0] hold_arg_reg;
  reg [        CAUSE-1:0] hold_cause_reg;
  reg [         XLEN-1:0] hold_raw_reg;
  reg [           PA-1:0] hold_paddr_reg;
  reg [          SSN-1:0] hold_nvul_ssn_reg;
  reg [          EVT-1:0] hold_nvul_evt_reg;
  reg                     hold_uncached_reg;
  reg                     hold_tlb_replay_reg;

  // Result registers
  reg                     out_ldr_valid_reg;
  reg                     out_rxr_valid_reg;
  reg                     out_exe_valid_reg;
  reg [          LQI-1:0] out_lq_idx_reg;
  reg [   `BSK_RES_W-1:0] out_status_reg;
  reg [         XLEN-1:0] out_data_reg;
  reg [        CAUSE-1:0] out_cause_reg;
  reg [         WAKE-1:0] out_wake_reg;
  reg [          SSN-1:0] out_arg_reg;
  reg [    `BSK_RX_W-1:0] out_rx_status_reg;
  reg [   `BSK_RES_W-1:0] out_exe_status_reg;
  reg [           PA-1:0] out_paddr_reg;
  reg [           PA-1:0] out_paddr2_reg;
  reg                     out_split_reg;
  reg [          SSN-1:0] out_nvul_ssn_reg;
  reg [          EVT-1:0] out_nvul_evt_reg;
  reg [         XLEN-1:0] out_exe_value_reg;
  reg                     out_uncached_reg;

  // Stage S1

  // Give the second part of a split the slot, then a re-execution, then an issue
  assign s_rx_ready = rst_n & ~second_valid_reg;
  assign s_ld_ready = rst_n & ~second_valid_reg & ~s_rx_valid;

  wire rx_take = s_rx_valid & s_rx_ready;
  wire issue_take = s_ld_valid & s_ld_ready;
  wire s1_valid = second_valid_reg | rx_take | issue_take;

  // Add the sign-extended immediate
  wire [VA-1:0] agu_va = s_ld_base + {{(VA - `BSK_IMM_W) {s_ld_imm[`BSK_IMM_W-1]}}, s_ld_imm};

  // Pick the S1 fields
  reg s1_rx;
  reg [LQI-1:0] s1_lq_idx;
  reg [`BSK_OP_W-1:0] s1_op;
  reg [`BSK_SIZE_W-1:0] s1_size;
  reg s1_signed;
  reg [SSN-1:0] s1_ssn_older;
  reg [XLEN-1:0] s1_word;
  reg [VA-1:0] s1_va;
  reg [PA-1:0] s1_paddr;

  always @(*) begin
    if (second_valid_reg) begin
      s1_rx        = second_rx_reg;
      s1_lq_idx    = second_lq_idx_reg;
      s1_op        = second_op_reg;
      s1_size      = second_size_reg;
      s1_signed    = second_signed_reg;
      s1_ssn_older = second_ssn_older_reg;
      s1_word      = second_word_reg;
      s1_va        = {second_word_reg[VA-1:3] + 61'd1, 3'b000};
      s1_paddr     = second_paddr_reg;
    end else if (rx_take) begin
      s1_rx        = 1'b1;
      s1_lq_idx    = s_rx_lq_idx;
      s1_op        = `BSK_OP_LOAD;
      s1_size      = s_rx_size;
      s1_signed    = s_rx_signed;
      s1_ssn_older = s_ld_ssn_older;
      s1_word      = s_rx_value;
      s1_va        = agu_va;
      s1_paddr     = s_rx_paddr;
    end else begin
      s1_rx        = 1'b0;
      s1_lq_idx    = s_ld_lq_idx;
      s1_op        = s_ld_op;
      s1_size      = s_ld_size;
      s1_signed    = s_ld_signed;
      s1_ssn_older = s_ld_ssn_older;
      s1_word      = agu_va;
      s1_va        = agu_va;
      s1_paddr     = {{(PA - `BSK_ASID_W) {1'b0}}, s_ld_asid};
    end
  end

  // Classify the operation
  wire s1_is_sc_amo = (s1_op == `BSK_OP_SC) || (s1_op == `BSK_OP_AMO);
  wire s1_is_atomic = s1_is_sc_amo || (s1_op == `BSK_OP_LR);
  wire s1_is_sfence = (s1_op == `BSK_OP_SFENCE);
  wire s1_is_load = (s1_op == `BSK_OP_LOAD) || (s1_op == `BSK_OP_LR);

  // Detect a split at the 8-byte boundary
  wire [2:0] s1_offset = s1_rx ? s1_paddr[2:0] : s1_va[2:0];
  wire [3:0] s1_bytes = 4'd1 << s1_size;
  wire [3:0] s1_end = {1'b0, s1_offset} + s1_bytes;
  wire s1_crosses = s1_end > 4'd8;
  wire s1_load_split = s1_crosses & (s1_op == `BSK_OP_LOAD);
  wire s1_split_first = ~second_valid_reg & (s1_rx ? s_rx_split : s1_load_split);
  wire s1_misaligned = ~s1_rx & s1_is_atomic & ((s1_offset & (s1_bytes[2:0] - 3'd1)) != 3'b000);

  // Bytes of this part
  reg [3:0] s1_len;
  always @(*) begin
    if (second_valid_reg) begin
      s1_len = second_len_reg;
    end else if (s1_split_first) begin
      s1_len = 4'd8 - {1'b0, s1_offset};
    end else begin
      s1_len = s1_bytes;
    end
  end

  // Squash by LQ index in the rollback cycle
  wire [LQP-1:0] rb_span = rb_old_lq_ptr - rb_lq_ptr;
  wire s1_squash = rb_valid & lq_in_range(s1_lq_idx, rb_lq_ptr[LQI-1:0], rb_span);

  // Look up the DTLB
  wire s1_lookup = ~s1_rx & ~s1_is_sfence;
  assign m_tlb_valid  = s1_valid & s1_lookup;
  assign m_tlb_va     = s1_va;
  assign m_tlb_store  = s1_is_sc_amo;
  assign m_tlb_atomic = s1_is_atomic;
  assign m_tlb_len    = s1_len;

  // Read the tag copy
  wire s1_l1_read = s1_rx | s1_is_load;
  assign m_l1_s1_valid = s1_valid & s1_l1_read;
  assign m_l1_s1_set   = s1_rx ? s1_paddr[11:6] : s1_va[11:6];

  // Read the predicted SQ slot
  wire pred_after_complete = ssn_older(ssn_complete, s_ld_pred_ssn);
  wire pred_after_older = ssn_older(s_ld_ssn_older, s_ld_pred_ssn);
  wire pred_in_window = pred_after_complete & ~pred_after_older;
  assign m_fw_rd_en = issue_take & s_ld_pred_hit & pred_in_window &
      ((s_ld_op == `BSK_OP_LOAD) || (s_ld_op == `BSK_OP_LR));
  assign m_fw_rd_ssn = s_ld_pred_ssn;

  // Keep the second part for the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid_reg <= 1'b0;
    end else begin
      second_valid_reg <= s1_valid & s1_split_first & ~s1_squash;
    end
  end

  always @(posedge clk) begin
    if (s1_valid & s1_split_first) begin
      second_rx_reg        <= s1_rx;
      second_lq_idx_reg    <= s1_lq_idx;
      second_op_reg        <= s1_op;
      second_size_reg      <= s1_size;
      second_signed_reg    <= s1_signed;
      second_ssn_older_reg <= s1_ssn_older;
      second_word_reg      <= s1_word;
      second_paddr_reg     <= s_rx_paddr2;
      second_len_reg       <= s1_end - 4'd8;
    end
  end

  // Move into S2
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid & ~s1_squash;
    end
  end

  always @(posedge clk) begin
    s2_rx_reg         <= s1_rx;
    s2_part2_reg      <= second_valid_reg;
    s2_split_reg      <= second_valid_reg | s1_split_first;
    s2_lq_idx_reg     <= s1_lq_idx;
    s2_op_reg         <= s1_op;
    s2_size_reg       <= s1_size;
    s2_signed_reg     <= s1_signed;
    s2_ssn_older_reg  <= s1_ssn_older;
    s2_pred_reg       <= m_fw_rd_en;
    s2_pred_ssn_reg   <= s_ld_pred_ssn;
    s2_word_reg       <= s1_word;
    s2_paddr_reg      <= s1_paddr;
    s2_lookup_reg     <= s1_lookup;
    s2_l1_read_reg    <= s1_l1_read;
    s2_misaligned_reg <= s1_misaligned;
  end

  // Stage S2

  wire s2_tlb_miss = s2_lookup_reg & m_tlb_miss;
  wire s2_tlb_fault = s2_lookup_reg & ~m_tlb_miss & m_tlb_fault;
  wire [PA-1:0] s2_paddr = s2_lookup_reg ? m_tlb_pa : s2_paddr_reg;
  wire s2_squash = rb_valid & lq_in_range(s2_lq_idx_reg, rb_lq_ptr[LQI-1:0], rb_span);

  assign m_l1_s2_valid = s2_valid_reg & s2_l1_read_reg & ~s2_tlb_miss & ~s2_tlb_fault;
  assign m_l1_s2_ptag  = s2_paddr[PA-1:12];

  // Note the broadcasts seen in S2
  wire s2_store_seen = store_woken(wake_st_valid, wake_st_ssn, s2_pred_ssn_reg);
  wire s2_fill_seen = wake_fill_valid & m_l1_s2_mshr_hit & (wake_fill_mshr == m_l1_s2_mshr_id);

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg & ~s2_squash;
    end
  end

  always @(posedge clk) begin
    s3_rx_reg            <= s2_rx_reg;
    s3_part2_reg         <= s2_part2_reg;
    s3_split_reg         <= s2_split_reg;
    s3_lq_idx_reg        <= s2_lq_idx_reg;
    s3_op_reg            <= s2_op_reg;
    s3_size_reg          <= s2_size_reg;
    s3_signed_reg        <= s2_signed_reg;
    s3_ssn_older_reg     <= s2_ssn_older_reg;
    s3_pred_reg          <= s2_pred_reg;
    s3_pred_ssn_reg      <= s2_pred_ssn_reg;
    s3_word_reg          <= s2_word_reg;
    s3_paddr_reg         <= s2_paddr;
    s3_lookup_reg        <= s2_lookup_reg;
    s3_misaligned_reg    <= s2_misaligned_reg;
    s3_tlb_miss_reg      <= s2_tlb_miss;
    s3_tlb_fault_reg     <= s2_tlb_fault;
    s3_tlb_cause_reg     <= m_tlb_cause;
    s3_l1_hit_reg        <= m_l1_s2_valid & m_l1_s2_hit;
    s3_way_reg           <= m_l1_s2_way;
    s3_mshr_hit_reg      <= m_l1_s2_valid & m_l1_s2_mshr_hit;
    s3_mshr_id_reg       <= m_l1_s2_mshr_id;
    s3_l1_err_reg        <= m_l1_s2_valid & m_l1_s2_err;
    s3_fw_match_reg      <= m_fw_ssn_match;
    s3_fw_addr_valid_reg <= m_fw_addr_valid;
    s3_fw_data_valid_reg <= m_fw_data_valid;
    s3_fw_fault_reg      <= m_fw_fault;
    s3_fw_op_reg         <= m_fw_op;
    s3_fw_size_reg       <= m_fw_size;
    s3_fw_paddr_reg      <= m_fw_paddr;
    s3_fw_split_reg      <= m_fw_split;
    s3_fw_data_reg       <= m_fw_data;
    s3_store_seen_reg    <= s2_store_seen;
    s3_fill_seen_reg     <= s2_fill_seen;
    s3_tlb_seen_reg      <= wake_tlb;
  end

  // Stage S3

  wire s3_is_sc_amo = (s3_op_reg == `BSK_OP_SC) || (s3_op_reg == `BSK_OP_AMO);
  wire s3_is_load = (s3_op_reg == `BSK_OP_LOAD) || (s3_op_reg == `BSK_OP_LR);
  wire s3_chk_fault = s3_lookup_reg & m_tlb_chk_fault;
  wire s3_uncached = s3_lookup_reg & m_tlb_uncached;
  wire s3_squash = rb_valid & lq_in_range(s3_lq_idx_reg, rb_lq_ptr[LQI-1:0], rb_span);

  // Compare the predicted store with the load
  wire s3_pred_pending = ssn_older(ssn_complete, s3_pred_ssn_reg);
  wire s3_pred_live = s3_pred_reg & s3_pred_pending & s3_fw_match_reg & ~s3_fw_fault_reg;
  wire [7:0] s3_load_bytes = size_mask(s3_size_reg) << s3_paddr_reg[2:0];
  wire [7:0] s3_store_bytes = size_mask(s3_fw_size_reg) << s3_fw_paddr_reg[2:0];
  wire s3_same_word = s3_paddr_reg[PA-1:3] == s3_fw_paddr_reg[PA-1:3];
  wire s3_overlap = s3_same_word & ((s3_load_bytes & s3_store_bytes) != 8'h00);
  wire s3_covered = s3_same_word & ((s3_load_bytes & ~s3_store_bytes) == 8'h00);

  // Find the early reasons to stay off the L1
  wire s3_ssbd_hold = ~s3_rx_reg & mode_ssbd & ssn_older(ssn_complete, s3_ssn_older_reg);
  wire s3_pred_stop = s3_pred_live & ((s3_fw_op_reg != `BSK_OP_STORE) | s3_split_reg |
      ~(s3_fw_addr_valid_reg & s3_fw_data_valid_reg) | s3_fw_split_reg | s3_overlap);
  wire s3_l1_early = ~s3_tlb_miss_reg & ~s3_misaligned_reg & ~s3_tlb_fault_reg &
      (s3_rx_reg | (s3_is_load & ~s3_l1_err_reg)) & ~s3_ssbd_hold & ~s3_pred_stop;

  // Decide the path in contract priority
  reg [2:0] s3_path;
  reg [WAKE-1:0] s3_path_wake;
  reg [SSN-1:0] s3_path_arg;
  reg [CAUSE-1:0] s3_cause;
  reg s3_pred_miss;

  always @(*) begin
    s3_path      = PATH_L1;
    s3_path_wake = `BSK_WAKE_NOW;
    s3_path_arg  = {SSN{1'b0}};
    s3_cause     = {CAUSE{1'b0}};
    s3_pred_miss = 1'b0;
    if (s3_tlb_miss_reg) begin
      s3_path      = PATH_TLB;
      s3_path_wake = `BSK_WAKE_TLB;
    end else if (s3_misaligned_reg) begin
      s3_path  = PATH_FAULT;
      s3_cause = s3_is_sc_amo ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
    end else if (s3_tlb_fault_reg) begin
      s3_path  = PATH_FAULT;
      s3_cause = s3_tlb_cause_reg;
    end else if (s3_uncached & s3_split_reg) begin
      // A split access is misaligned, and the DTLB sees each part as aligned.
      s3_path  = PATH_FAULT;
      s3_cause = s3_is_sc_amo ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
    end else if (s3_chk_fault) begin
      s3_path  = PATH_FAULT;
      s3_cause = m_tlb_chk_cause;
    end else if (~s3_rx_reg & s3_is_load & ~s3_uncached & s3_l1_err_reg) begin
      s3_path  = PATH_FAULT;
      s3_cause = `BSK_CAUSE_LD_ACCESS;
    end else if (~s3_rx_reg & (~s3_is_load | s3_uncached)) begin
      s3_path = PATH_DEFER;
    end else if (s3_ssbd_hold) begin
      s3_path      = PATH_REPLAY;
      s3_path_wake = `BSK_WAKE_COMPLETE;
      s3_path_arg  = s3_ssn_older_reg;
    end else if (s3_pred_live & ((s3_fw_op_reg != `BSK_OP_STORE) | s3_split_reg)) begin
      s3_path      = PATH_REPLAY;
      s3_path_wake = `BSK_WAKE_COMPLETE;
      s3_path_arg  = s3_pred_ssn_reg;
    end else if (s3_pred_live & ~(s3_fw_addr_valid_reg & s3_fw_data_valid_reg)) begin
      s3_path      = PATH_REPLAY;
      s3_path_wake = `BSK_WAKE_STORE;
      s3_path_arg  = s3_pred_ssn_reg;
    end else if (s3_pred_live & (s3_fw_split_reg | (s3_overlap & ~s3_covered))) begin
      // A split store has bytes in a second word that the forwarding port does not return.
      s3_path      = PATH_REPLAY;
      s3_path_wake = `BSK_WAKE_COMPLETE;
      s3_path_arg  = s3_pred_ssn_reg;
    end else if (s3_pred_live & s3_covered) begin
      s3_path = PATH_FORWARD;
    end else begin
      s3_pred_miss = s3_pred_live;
    end
  end

  // Request the bank or an MSHR
  // The bank read leaves out the S3 access check answers to keep the DTLB off the
  // arbitration path. A read that the check turns into a fault or a DEFER is dropped.
  wire s3_to_l1 = s3_valid_reg & (s3_path == PATH_L1);
  assign m_l1_s3_rd_valid    = s3_valid_reg & s3_l1_early & s3_l1_hit_reg;
  assign m_l1_s3_set         = s3_paddr_reg[11:6];
  assign m_l1_s3_way         = s3_way_reg;
  assign m_l1_s3_bank        = s3_paddr_reg[5:3];
  assign m_l1_s3_miss_valid  = s3_to_l1 & ~s3_l1_hit_reg;
  assign m_l1_s3_miss_line   = s3_paddr_reg[PA-1:6];
  assign m_l1_s3_miss_unique = ~s3_rx_reg & (s3_op_reg == `BSK_OP_LR);
  assign pred_miss           = s3_valid_reg & s3_pred_miss;

  // Form the stage result
  reg [`BSK_RES_W-1:0] s3_status;
  reg [WAKE-1:0] s3_wake;
  reg [SSN-1:0] s3_arg;
  reg s3_from_l1;

  always @(*) begin
    s3_status  = `BSK_RES_DATA;
    s3_wake    = s3_path_wake;
    s3_arg     = s3_path_arg;
    s3_from_l1 = 1'b0;
    case (s3_path)
      PATH_TLB, PATH_REPLAY: s3_status = `BSK_RES_REPLAY;
      PATH_FAULT:            s3_status = `BSK_RES_FAULT;
      PATH_DEFER:            s3_status = `BSK_RES_DEFER;
      PATH_FORWARD:          s3_status = `BSK_RES_DATA;
      default: begin
        if (s3_l1_hit_reg) begin
          if (m_l1_s3_grant) begin
            s3_from_l1 = 1'b1;
          end else begin
            s3_status = `BSK_RES_REPLAY;
          end
        end else begin
          s3_status = `BSK_RES_REPLAY;
          if (m_l1_s3_miss_ack) begin
            s3_wake = `BSK_WAKE_FILL;
            s3_arg  = {{(SSN - `BSK_MSHR_W) {1'b0}}, m_l1_s3_miss_id};
          end else if (s3_mshr_hit_reg) begin
            s3_wake = `BSK_WAKE_FILL;
            s3_arg  = {{(SSN - `BSK_MSHR_W) {1'b0}}, s3_mshr_id_reg};
          end else begin
            s3_wake = `BSK_WAKE_MSHR;
          end
        end
      end
    endcase
  end

  // Drop wake conditions already met since S2
  wire s3_store_woken = store_woken(wake_st_valid, wake_st_ssn, s3_pred_ssn_reg);
  wire s3_fill_woken = wake_fill_valid & (wake_fill_mshr == s3_arg[`BSK_MSHR_W-1:0]);
  wire s3_store_now = s3_store_seen_reg | s3_store_woken;
  wire s3_fill_now = s3_fill_seen_reg | s3_fill_woken;
  wire s3_tlb_now = s3_tlb_seen_reg | wake_tlb;
  wire s3_complete_now = ~ssn_older(ssn_complete, s3_arg);
  wire [WAKE-1:0] s3_wake_left = wake_after(
      s3_wake, s3_store_now, s3_fill_now, s3_tlb_now, s3_complete_now
  );

  wire s3_forward = s3_path == PATH_FORWARD;
  wire [2:0] s3_shift = s3_forward ? s3_paddr_reg[2:0] - s3_fw_paddr_reg[2:0] : s3_paddr_reg[2:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg & ~s3_squash;
    end
  end

  always @(posedge clk) begin
    s4_rx_reg         <= s3_rx_reg;
    s4_part2_reg      <= s3_part2_reg;
    s4_split_reg      <= s3_split_reg;
    s4_lq_idx_reg     <= s3_lq_idx_reg;
    s4_size_reg       <= s3_size_reg;
    s4_signed_reg     <= s3_signed_reg;
    s4_word_reg       <= s3_word_reg;
    s4_paddr_reg      <= s3_paddr_reg;
    s4_status_reg     <= s3_status;
    s4_wake_reg       <= s3_wake_left;
    s4_arg_reg        <= s3_arg;
    s4_cause_reg      <= s3_cause;
    s4_from_l1_reg    <= s3_from_l1;
    s4_fw_data_reg    <= s3_fw_data_reg;
    s4_shift_reg      <= s3_shift;
    s4_nvul_ssn_reg   <= s3_forward ? s3_pred_ssn_reg : ssn_complete;
    s4_nvul_evt_reg   <= s3_forward ? {EVT{1'b0}} : evt_count;
    s4_uncached_reg   <= s3_uncached;
    s4_tlb_replay_reg <= (s3_path == PATH_TLB);
  end

  // Stage S4

  wire s4_squash = rb_valid & lq_in_range(s4_lq_idx_reg, rb_lq_ptr[LQI-1:0], rb_span);

  // Align the word by the byte offset
  wire [XLEN-1:0] s4_word_in = s4_from_l1_reg ? m_l1_s4_data : s4_fw_data_reg;
  wire [XLEN-1:0] s4_raw = s4_word_in >> {s4_shift_reg, 3'b000};

  // Replay on a cancel, drop conditions met in this cycle
  wire s4_cancelled = s4_from_l1_reg & m_l1_s4_cancel;
  wire [`BSK_RES_W-1:0] s4_status = s4_cancelled ? `BSK_RES_REPLAY : s4_status_reg;
  wire s4_store_now = store_woken(wake_st_valid, wake_st_ssn, s4_arg_reg);
  wire s4_fill_now = wake_fill_valid & (wake_fill_mshr == s4_arg_reg[`BSK_MSHR_W-1:0]);
  wire s4_complete_now = ~ssn_older(ssn_complete, s4_arg_reg);
  wire [WAKE-1:0] s4_wake_left = wake_after(
      s4_wake_reg, s4_store_now, s4_fill_now, wake_tlb, s4_complete_now
  );
  wire [WAKE-1:0] s4_wake = s4_cancelled ? `BSK_WAKE_NOW : s4_wake_left;

  // Drop wake conditions of the held first part met in this cycle
  wire hold_store_now = store_woken(wake_st_valid, wake_st_ssn, hold_arg_reg);
  wire hold_fill_now = wake_fill_valid & (wake_fill_mshr == hold_arg_reg[`BSK_MSHR_W-1:0]);
  wire hold_complete_now = ~ssn_older(ssn_complete, hold_arg_reg);
  wire [WAKE-1:0] hold_wake = wake_after(
      hold_wake_reg, hold_store_now, hold_fill_now, wake_tlb, hold_complete_now
  );

  // Keep the first part of a split
  wire s4_first_part = s4_valid_reg & s4_split_reg & ~s4_part2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= s4_first_part & ~s4_squash;
    end
  end

  always @(posedge clk) begin
    if (s4_first_part) begin
      hold_status_reg     <= s4_status;
      hold_wake_reg       <= s4_wake;
      hold_arg_reg        <= s4_arg_reg;
      hold_cause_reg      <= s4_cause_reg;
      hold_raw_reg        <= s4_raw;
      hold_paddr_reg      <= s4_paddr_reg;
      hold_nvul_ssn_reg   <= s4_nvul_ssn_reg;
      hold_nvul_evt_reg   <= s4_nvul_evt_reg;
      hold_uncached_reg   <= s4_uncached_reg;
      hold_tlb_replay_reg <= s4_tlb_replay_reg;
    end
  end

  // Pick the part that decides a split result
  wire hold_is_fault = hold_status_reg == `BSK_RES_FAULT;
  wire hold_is_defer = hold_status_reg == `BSK_RES_DEFER;
  wire hold_is_replay = hold_status_reg == `BSK_RES_REPLAY;
  wire s4_is_fault = s4_status == `BSK_RES_FAULT;
  wire s4_is_defer = s4_status == `BSK_RES_DEFER;
  wire take_hold = hold_tlb_replay_reg | (~s4_tlb_replay_reg &
      (hold_is_fault | (~s4_is_fault & (hold_is_defer | (~s4_is_defer & hold_is_replay)))));

  // Merge the two parts
  wire s4_merge = s4_part2_reg & hold_valid_reg;
  wire [2:0] hold_offset = hold_paddr_reg[2:0];
  wire [6:0] part2_shift = {4'd8 - {1'b0, hold_offset}, 3'b000};
  wire [XLEN-1:0] merged_raw = hold_raw_reg | (s4_raw << part2_shift);
  wire hold_nvul_older = ssn_older(hold_nvul_ssn_reg, s4_nvul_ssn_reg);
  wire hold_nvul_same = hold_nvul_ssn_reg == s4_nvul_ssn_reg;
  wire hold_evt_smaller = hold_nvul_evt_reg < s4_nvul_evt_reg;
  wire hold_nvul_smaller = hold_nvul_older | (hold_nvul_same & hold_evt_smaller);
  wire use_hold = s4_merge & take_hold;
  wire use_hold_nvul = s4_merge & hold_nvul_smaller;

  wire [`BSK_RES_W-1:0] final_status = use_hold ? hold_status_reg : s4_status;
  wire [WAKE-1:0] final_wake = use_hold ? hold_wake : s4_wake;
  wire [SSN-1:0] final_arg = use_hold ? hold_arg_reg : s4_arg_reg;
  wire [CAUSE-1:0] final_cause = use_hold ? hold_cause_reg : s4_cause_reg;
  wire [XLEN-1:0] final_raw = s4_merge ? merged_raw : s4_raw;
  wire [XLEN-1:0] final_value = extend(final_raw, s4_size_reg, s4_signed_reg);
  wire [SSN-1:0] final_nvul_ssn = use_hold_nvul ? hold_nvul_ssn_reg : s4_nvul_ssn_reg;
  wire [EVT-1:0] final_nvul_evt = use_hold_nvul ? hold_nvul_evt_reg : s4_nvul_evt_reg;
  wire [PA-1:0] final_paddr = s4_merge ? hold_paddr_reg : s4_paddr_reg;
  wire final_uncached = s4_uncached_reg | (s4_merge & hold_uncached_reg);

  // Register the result
  wire s4_done = s4_valid_reg & ~s4_first_part & ~s4_squash;
  wire rx_differs = final_value != s4_word_reg;
  wire final_data = final_status == `BSK_RES_DATA;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ldr_valid_reg <= 1'b0;
      out_rxr_valid_reg <= 1'b0;
      out_exe_valid_reg <= 1'b0;
    end else begin
      out_ldr_valid_reg <= s4_done & ~s4_rx_reg;
      out_rxr_valid_reg <= s4_done & s4_rx_reg;
      out_exe_valid_reg <= s4_done & (s4_rx_reg ? (final_data & rx_differs) :
          (final_status != `BSK_RES_REPLAY));
    end
  end

  always @(posedge clk) begin
    out_lq_idx_reg     <= s4_lq_idx_reg;
    out_status_reg     <= final_status;
    out_cause_reg      <= final_cause;
    out_wake_reg       <= final_wake;
    out_arg_reg        <= final_arg;
    out_exe_status_reg <= s4_rx_reg ? `BSK_RES_DATA : final_status;
    out_paddr_reg      <= final_paddr;
    out_paddr2_reg     <= s4_paddr_reg;
    out_split_reg      <= s4_merge;
    out_nvul_ssn_reg   <= final_nvul_ssn;
    out_nvul_evt_reg   <= final_nvul_evt;
    out_uncached_reg   <= final_uncached;
    case (final_status)
      `BSK_RES_DATA:  out_data_reg <= final_value;
      `BSK_RES_FAULT: out_data_reg <= s4_word_reg;
      default:        out_data_reg <= {XLEN{1'b0}};
    endcase
    out_exe_value_reg <= final_data ? final_value : s4_word_reg;
    if (!final_data) begin
      out_rx_status_reg <= `BSK_RX_RETRY;
    end else if (rx_differs) begin
      out_rx_status_reg <= `BSK_RX_MISMATCH;
    end else begin
      out_rx_status_reg <= `BSK_RX_MATCH;
    end
  end

  // Withhold a result whose load is squashed in this cycle
  wire out_squash = rb_valid & lq_in_range(out_lq_idx_reg, rb_lq_ptr[LQI-1:0], rb_span);

  assign m_ldr_valid    = out_ldr_valid_reg & ~out_squash;
  assign m_ldr_lq_idx   = out_lq_idx_reg;
  assign m_ldr_status   = out_status_reg;
  assign m_ldr_data     = out_data_reg;
  assign m_ldr_cause    = out_cause_reg;
  assign m_ldr_wake     = out_wake_reg;
  assign m_ldr_wake_arg = out_arg_reg;

  assign m_rxr_valid    = out_rxr_valid_reg & ~out_squash;
  assign m_rxr_lq_idx   = out_lq_idx_reg;
  assign m_rxr_status   = out_rx_status_reg;
  assign m_rxr_value    = out_data_reg;

  assign m_exe_valid    = out_exe_valid_reg & ~out_squash;
  assign m_exe_lq_idx   = out_lq_idx_reg;
  assign m_exe_status   = out_exe_status_reg;
  assign m_exe_paddr    = out_paddr_reg;
  assign m_exe_paddr2   = out_paddr2_reg;
  assign m_exe_split    = out_split_reg;
  assign m_exe_nvul_ssn = out_nvul_ssn_reg;
  assign m_exe_nvul_evt = out_nvul_evt_reg;
  assign m_exe_value    = out_exe_value_reg;
  assign m_exe_cause    = out_cause_reg;
  assign m_exe_uncached = out_uncached_reg;

endmodule
