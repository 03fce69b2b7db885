// Load pipe forwarding stage

`include "bsk_defines.vh"

module bsk_load_pipe_fwd (
    input wire clk,
    input wire rst_n,

    // DTLB access check
    input wire                    m_tlb_chk_fault,
    input wire [`BSK_CAUSE_W-1:0] m_tlb_chk_cause,
    input wire                    m_tlb_uncached,

    // Bank read and miss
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

    // Tracker, SSBF and mode state
    input wire [`BSK_SSN_W-1:0] ssn_complete,
    input wire [`BSK_EVT_W-1:0] evt_count,
    input wire                  mode_ssbd,

    // Rollback
    input wire                     rb_valid,
    input wire [`BSK_LQ_IDX_W-1:0] rb_lq_idx,
    input wire [`BSK_LQ_PTR_W-1:0] rb_span,

    // Wake broadcasts
    input wire [             1:0] wake_st_valid,
    input wire [2*`BSK_SSN_W-1:0] wake_st_ssn,
    input wire                    wake_fill_valid,
    input wire [ `BSK_MSHR_W-1:0] wake_fill_mshr,
    input wire                    wake_tlb,

    output wire pred_miss,
    output wire forward,

    // Wait mark and delay
    input  wire mode_dsc_off,
    input  wire s3_mark_reg,
    output reg  s4_delay_reg,

    // S3 registers
    input wire s3_valid_reg,
    input wire s3_rx_reg,
    input wire s3_part2_reg,
    input wire s3_split_reg,
    input wire [`BSK_LQ_IDX_W-1:0] s3_lq_idx_reg,
    input wire [`BSK_OP_W-1:0] s3_op_reg,
    input wire [`BSK_SIZE_W-1:0] s3_size_reg,
    input wire s3_signed_reg,
    input wire [`BSK_SSN_W-1:0] s3_ssn_older_reg,
    input wire s3_pred_reg,
    input wire [`BSK_SSN_W-1:0] s3_pred_ssn_reg,
    input wire [`BSK_XLEN-1:0] s3_word_reg,
    input wire [`BSK_PA_W-1:0] s3_paddr_reg,
    input wire s3_lookup_reg,
    input wire s3_misaligned_reg,
    input wire s3_tlb_miss_reg,
    input wire s3_tlb_fault_reg,
    input wire [`BSK_CAUSE_W-1:0] s3_tlb_cause_reg,
    input wire s3_l1_hit_reg,
    input wire [`BSK_L1_WAY_W-1:0] s3_way_reg,
    input wire s3_mshr_hit_reg,
    input wire [`BSK_MSHR_W-1:0] s3_mshr_id_reg,
    input wire s3_l1_err_reg,
    input wire s3_fw_match_reg,
    input wire s3_fw_addr_valid_reg,
    input wire s3_fw_data_valid_reg,
    input wire s3_fw_fault_reg,
    input wire [`BSK_OP_W-1:0] s3_fw_op_reg,
    input wire [`BSK_SIZE_W-1:0] s3_fw_size_reg,
    input wire [`BSK_PA_W-1:0] s3_fw_paddr_reg,
    input wire s3_fw_split_reg,
    input wire [`BSK_XLEN-1:0] s3_fw_data_reg,
    input wire s3_store_seen_reg,
    input wire s3_fill_seen_reg,
    input wire s3_tlb_seen_reg,
    input wire s3_result_reg,
    input wire s3_report_reg,
    input wire s3_result_fault_reg,
    input wire [`BSK_CAUSE_W-1:0] s3_result_cause_reg,

    // S4 registers
    output reg s4_valid_reg,
    output reg s4_rx_reg,
    output reg s4_part2_reg,
    output reg s4_split_reg,
    output reg [`BSK_LQ_IDX_W-1:0] s4_lq_idx_reg,
    output reg [`BSK_SIZE_W-1:0] s4_size_reg,
    output reg s4_signed_reg,
    output reg [`BSK_XLEN-1:0] s4_word_reg,
    output reg [`BSK_PA_W-1:0] s4_paddr_reg,
    output reg [`BSK_RES_W-1:0] s4_status_reg,
    output reg [`BSK_WAKE_W-1:0] s4_wake_reg,
    output reg [`BSK_SSN_W-1:0] s4_arg_reg,
    output reg [`BSK_CAUSE_W-1:0] s4_cause_reg,
    output reg s4_from_l1_reg,
    output reg [`BSK_XLEN-1:0] s4_fw_data_reg,
    output reg [`BSK_ADDR_WORD_LSB-1:0] s4_shift_reg,
    output reg [`BSK_SSN_W-1:0] s4_nvul_ssn_reg,
    output reg [`BSK_EVT_W-1:0] s4_nvul_evt_reg,
    output reg s4_uncached_reg,
    output reg s4_tlb_replay_reg,
    output reg s4_fill_valid_reg,
    output reg [`BSK_MSHR_W-1:0] s4_fill_mshr_reg,
    output reg s4_result_reg,
    output reg s4_report_reg
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer EVT = `BSK_EVT_W;
  localparam integer WAKE = `BSK_WAKE_W;
  localparam integer CAUSE = `BSK_CAUSE_W;
  localparam integer BYTE = `BSK_ADDR_WORD_LSB;
  localparam integer WORD = `BSK_WORD_BYTES;

  // S3 paths
  localparam [2:0] PATH_TLB = 3'd0;
  localparam [2:0] PATH_FAULT = 3'd1;
  localparam [2:0] PATH_DEFER = 3'd2;
  localparam [2:0] PATH_REPLAY = 3'd3;
  localparam [2:0] PATH_FORWARD = 3'd4;
  localparam [2:0] PATH_L1 = 3'd5;
  localparam [2:0] PATH_RESULT = 3'd6;

  // Modulo SSN order, first strictly older than second
  // The sign of the distance comes from a compare of the low bits and a zero
  // distance from an equality, so neither waits for the whole subtraction.
  function automatic ssn_older;
    input [SSN-1:0] first;
    input [SSN-1:0] second;
    begin
      ssn_older = (second != first) &&
          ((second[SSN-1] == first[SSN-1]) != (second[SSN-2:0] < first[SSN-2:0]));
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
  function automatic [WORD-1:0] size_mask;
    input [`BSK_SIZE_W-1:0] size;
    begin
      size_mask = ~({WORD{1'b1}} << (1 << size));
    end
  endfunction

  wire s3_is_sc_amo = (s3_op_reg == `BSK_OP_SC) || (s3_op_reg == `BSK_OP_AMO);
  wire s3_is_load = (s3_op_reg == `BSK_OP_LOAD) || (s3_op_reg == `BSK_OP_LR);
  wire s3_chk_fault = s3_lookup_reg & m_tlb_chk_fault;
  wire s3_uncached = s3_lookup_reg & m_tlb_uncached;
  wire s3_squash = rb_valid & lq_in_range(s3_lq_idx_reg, rb_lq_idx, rb_span);

  // Compare the predicted store with the load
  wire s3_pred_pending = ssn_older(ssn_complete, s3_pred_ssn_reg);
  wire s3_pred_live = s3_pred_reg & s3_pred_pending & s3_fw_match_reg & ~s3_fw_fault_reg;
  wire [WORD-1:0] s3_load_bytes = size_mask(s3_size_reg) << s3_paddr_reg[`BSK_ADDR_BYTE];
  wire [WORD-1:0] s3_store_bytes = size_mask(s3_fw_size_reg) << s3_fw_paddr_reg[`BSK_ADDR_BYTE];
  wire s3_same_word = s3_paddr_reg[PA-1:BYTE] == s3_fw_paddr_reg[PA-1:BYTE];
  wire s3_overlap = s3_same_word & ((s3_load_bytes & s3_store_bytes) != {WORD{1'b0}});
  wire s3_covered = s3_same_word & ((s3_load_bytes & ~s3_store_bytes) == {WORD{1'b0}});

  // Find the early reasons to stay off the L1
  wire s3_ssbd_hold = ~s3_rx_reg & mode_ssbd & ssn_older(ssn_complete, s3_ssn_older_reg);
  wire s3_wait = s3_mark_reg & ~mode_dsc_off;
  wire s3_pred_stop = s3_pred_live & ((s3_fw_op_reg != `BSK_OP_STORE) | s3_split_reg |
      ~(s3_fw_addr_valid_reg & s3_fw_data_valid_reg) | s3_fw_split_reg | s3_overlap | s3_wait);
  wire s3_l1_early = ~s3_tlb_miss_reg & ~s3_misaligned_reg & ~s3_tlb_fault_reg &
      (s3_rx_reg | (s3_is_load & ~s3_l1_err_reg)) & ~s3_ssbd_hold & ~s3_pred_stop;

  // Decide the path in contract priority
  reg [2:0] s3_path;
  reg [WAKE-1:0] s3_path_wake;
  reg [SSN-1:0] s3_path_arg;
  reg [CAUSE-1:0] s3_cause;
  reg s3_pred_miss;
  reg s3_delay;

  always @(*) begin
    s3_path      = PATH_L1;
    s3_path_wake = `BSK_WAKE_NOW;
    s3_path_arg  = {SSN{1'b0}};
    s3_cause     = {CAUSE{1'b0}};
    s3_pred_miss = 1'b0;
    s3_delay     = 1'b0;
    if (s3_result_reg) begin
      s3_path  = PATH_RESULT;
      s3_cause = s3_result_cause_reg;
    end else if (s3_tlb_miss_reg) begin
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
    end else if (s3_pred_live & s3_wait) begin
      s3_path      = PATH_REPLAY;
      s3_path_wake = `BSK_WAKE_COMPLETE;
      s3_path_arg  = s3_pred_ssn_reg;
      s3_delay     = 1'b1;
    end else begin
      s3_pred_miss = s3_pred_live;
    end
  end

  // Take the L1 path unless a check answer stops it
  // This is the path choice above in flat form, so that the DTLB check answers
  // reach the miss request and the wake select through a few gates.
  wire s3_pred_off = ~s3_pred_live | ((s3_fw_op_reg == `BSK_OP_STORE) & ~s3_split_reg &
      s3_fw_addr_valid_reg & s3_fw_data_valid_reg & ~s3_fw_split_reg & ~s3_overlap &
      ~s3_covered & ~s3_wait);
  wire s3_l1_unchecked = ~s3_result_reg & ~s3_tlb_miss_reg & ~s3_misaligned_reg &
      ~s3_tlb_fault_reg & (s3_rx_reg | (s3_is_load & ~s3_l1_err_reg)) & ~s3_ssbd_hold &
      s3_pred_off;
  wire s3_l1_path = s3_l1_unchecked & ~s3_chk_fault & ~(s3_uncached & (s3_split_reg | ~s3_rx_reg));

  // Request the bank or an MSHR
  // The bank read leaves out the S3 access check answers to keep the DTLB off the
  // arbitration path. A read that the check turns into a fault or a DEFER is dropped.
  wire s3_to_l1 = s3_valid_reg & s3_l1_path;
  assign m_l1_s3_rd_valid    = s3_valid_reg & s3_l1_early & s3_l1_hit_reg;
  assign m_l1_s3_set         = s3_paddr_reg[`BSK_ADDR_SET];
  assign m_l1_s3_way         = s3_way_reg;
  assign m_l1_s3_bank        = s3_paddr_reg[`BSK_ADDR_BANK];
  assign m_l1_s3_miss_valid  = s3_to_l1 & ~s3_l1_hit_reg;
  assign m_l1_s3_miss_line   = s3_paddr_reg[PA-1:`BSK_ADDR_LINE_LSB];
  assign m_l1_s3_miss_unique = ~s3_rx_reg & (s3_op_reg == `BSK_OP_LR);
  assign pred_miss           = s3_valid_reg & s3_pred_miss;

  // Form the stage result
  reg [`BSK_RES_W-1:0] s3_status;
  reg [SSN-1:0] s3_arg;
  reg s3_from_l1;

  always @(*) begin
    s3_status  = `BSK_RES_DATA;
    s3_arg     = s3_path_arg;
    s3_from_l1 = 1'b0;
    case (s3_path)
      PATH_TLB, PATH_REPLAY: s3_status = `BSK_RES_REPLAY;
      PATH_FAULT:            s3_status = `BSK_RES_FAULT;
      PATH_DEFER:            s3_status = `BSK_RES_DEFER;
      PATH_FORWARD:          s3_status = `BSK_RES_DATA;
      PATH_RESULT:           s3_status = s3_result_fault_reg ? `BSK_RES_FAULT : `BSK_RES_DATA;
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
            s3_arg = {{(SSN - `BSK_MSHR_W) {1'b0}}, m_l1_s3_miss_id};
          end else if (s3_mshr_hit_reg) begin
            s3_arg = {{(SSN - `BSK_MSHR_W) {1'b0}}, s3_mshr_id_reg};
          end
        end
      end
    endcase
  end

  // Drop wake conditions already met since S2
  // The miss answer of the MSHR comes last in S3, so the wake of each answer is
  // formed apart and the answer only selects it. Only a path wake waits on a
  // store or on completion, and only a miss waits on a fill.
  wire s3_store_woken = store_woken(wake_st_valid, wake_st_ssn, s3_pred_ssn_reg);
  wire s3_store_now = s3_store_seen_reg | s3_store_woken;
  wire s3_tlb_now = s3_tlb_seen_reg | wake_tlb;
  wire s3_path_complete = ~ssn_older(ssn_complete, s3_path_arg);
  wire [WAKE-1:0] s3_path_left = wake_after(
      s3_path_wake, s3_store_now, 1'b0, s3_tlb_now, s3_path_complete
  );

  // Wake a miss on its fill
  // The MSHR answer comes too late in S3 to compare its MSHR with the fill
  // broadcast. That broadcast is registered instead, and S4 drops the FILL wake.
  wire s3_hit_fill_now = s3_fill_seen_reg | (wake_fill_valid & (wake_fill_mshr == s3_mshr_id_reg));
  wire [WAKE-1:0] s3_hit_left = s3_mshr_hit_reg ?
      (s3_hit_fill_now ? `BSK_WAKE_NOW : `BSK_WAKE_FILL) : `BSK_WAKE_MSHR;
  wire [WAKE-1:0] s3_ack_left = s3_fill_seen_reg ? `BSK_WAKE_NOW : `BSK_WAKE_FILL;
  wire s3_l1_miss = s3_l1_path & ~s3_l1_hit_reg;
  wire [WAKE-1:0] s3_miss_left = m_l1_s3_miss_ack ? s3_ack_left : s3_hit_left;
  wire [WAKE-1:0] s3_wake_left = s3_l1_miss ? s3_miss_left : s3_path_left;

  wire s3_forward = s3_path == PATH_FORWARD;
  assign forward = s3_valid_reg & s3_forward;
  wire [BYTE-1:0] s3_load_offset = s3_paddr_reg[`BSK_ADDR_BYTE];
  wire [BYTE-1:0] s3_store_offset = s3_fw_paddr_reg[`BSK_ADDR_BYTE];
  wire [BYTE-1:0] s3_shift = s3_forward ? s3_load_offset - s3_store_offset : s3_load_offset;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg      <= 1'b0;
      s4_fill_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg      <= s3_valid_reg & ~(s3_squash & ~s3_result_reg);
      s4_fill_valid_reg <= wake_fill_valid;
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
    s4_fill_mshr_reg  <= wake_fill_mshr;
    s4_result_reg     <= s3_result_reg;
    s4_report_reg     <= s3_report_reg & ~s3_squash;
    s4_delay_reg      <= s3_delay;
  end

endmodule
