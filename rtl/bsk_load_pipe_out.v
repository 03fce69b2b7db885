// Load pipe result stage

`include "bsk_defines.vh"

module bsk_load_pipe_out (
    input wire clk,
    input wire rst_n,

    // Load result
    output wire                     m_ldr_valid,
    output wire [`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx,
    output wire [   `BSK_RES_W-1:0] m_ldr_status,
    output wire [    `BSK_XLEN-1:0] m_ldr_data,
    output wire [ `BSK_CAUSE_W-1:0] m_ldr_cause,
    output wire [  `BSK_WAKE_W-1:0] m_ldr_wake,
    output wire [   `BSK_SSN_W-1:0] m_ldr_wake_arg,

    // Re-execution result
    output wire                     m_rxr_valid,
    output wire [`BSK_LQ_IDX_W-1:0] m_rxr_lq_idx,
    output wire [    `BSK_RX_W-1:0] m_rxr_status,
    output wire [    `BSK_XLEN-1:0] m_rxr_value,

    // Data word
    input wire [`BSK_XLEN-1:0] m_l1_s4_data,
    input wire                 m_l1_s4_cancel,
    input wire                 m_l1_s4_kept,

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

    input wire [`BSK_SSN_W-1:0] ssn_complete,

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

    // S4 registers
    input wire s4_valid_reg,
    input wire s4_rx_reg,
    input wire s4_part2_reg,
    input wire s4_split_reg,
    input wire [`BSK_LQ_IDX_W-1:0] s4_lq_idx_reg,
    input wire [`BSK_SIZE_W-1:0] s4_size_reg,
    input wire s4_signed_reg,
    input wire [`BSK_XLEN-1:0] s4_word_reg,
    input wire [`BSK_PA_W-1:0] s4_paddr_reg,
    input wire [`BSK_RES_W-1:0] s4_status_reg,
    input wire [`BSK_WAKE_W-1:0] s4_wake_reg,
    input wire [`BSK_SSN_W-1:0] s4_arg_reg,
    input wire [`BSK_CAUSE_W-1:0] s4_cause_reg,
    input wire s4_from_l1_reg,
    input wire [`BSK_XLEN-1:0] s4_fw_data_reg,
    input wire [`BSK_ADDR_WORD_LSB-1:0] s4_shift_reg,
    input wire [`BSK_SSN_W-1:0] s4_nvul_ssn_reg,
    input wire [`BSK_EVT_W-1:0] s4_nvul_evt_reg,
    input wire s4_uncached_reg,
    input wire s4_tlb_replay_reg,
    input wire s4_fill_valid_reg,
    input wire [`BSK_MSHR_W-1:0] s4_fill_mshr_reg,
    input wire s4_result_reg,
    input wire s4_report_reg
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer EVT = `BSK_EVT_W;
  localparam integer WAKE = `BSK_WAKE_W;
  localparam integer CAUSE = `BSK_CAUSE_W;
  localparam integer BYTE = `BSK_ADDR_WORD_LSB;
  localparam [`BSK_ACCESS_LEN_W-1:0] WORD_BYTES = `BSK_WORD_BYTES;
  localparam integer BITS_B = `BSK_BITS_B;
  localparam integer BITS_H = `BSK_BITS_H;
  localparam integer BITS_W4 = `BSK_BITS_W4;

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

  // Sign or zero extension by size
  function automatic [XLEN-1:0] extend;
    input [XLEN-1:0] raw;
    input [`BSK_SIZE_W-1:0] size;
    input is_signed;
    begin
      case (size)
        `BSK_SIZE_B:  extend = {{(XLEN - BITS_B) {is_signed & raw[BITS_B-1]}}, raw[BITS_B-1:0]};
        `BSK_SIZE_H:  extend = {{(XLEN - BITS_H) {is_signed & raw[BITS_H-1]}}, raw[BITS_H-1:0]};
        `BSK_SIZE_W4: extend = {{(XLEN - BITS_W4) {is_signed & raw[BITS_W4-1]}}, raw[BITS_W4-1:0]};
        default:      extend = raw;
      endcase
    end
  endfunction

  // First part of a split, waiting for the second
  reg hold_valid_reg;
  reg [`BSK_RES_W-1:0] hold_status_reg;
  reg [WAKE-1:0] hold_wake_reg;
  reg [SSN-1:0] hold_arg_reg;
  reg [CAUSE-1:0] hold_cause_reg;
  reg [XLEN-1:0] hold_raw_reg;
  reg [XLEN-1:0] hold_word_reg;
  reg [PA-1:0] hold_paddr_reg;
  reg [SSN-1:0] hold_nvul_ssn_reg;
  reg [EVT-1:0] hold_nvul_evt_reg;
  reg hold_uncached_reg;
  reg hold_tlb_replay_reg;

  // Result registers
  reg out_ldr_valid_reg;
  reg out_rxr_valid_reg;
  reg out_exe_valid_reg;
  reg [LQI-1:0] out_lq_idx_reg;
  reg [`BSK_RES_W-1:0] out_status_reg;
  reg [XLEN-1:0] out_data_reg;
  reg [CAUSE-1:0] out_cause_reg;
  reg [WAKE-1:0] out_wake_reg;
  reg [SSN-1:0] out_arg_reg;
  reg [`BSK_RX_W-1:0] out_rx_status_reg;
  reg [`BSK_RES_W-1:0] out_exe_status_reg;
  reg [PA-1:0] out_paddr_reg;
  reg [PA-1:0] out_paddr2_reg;
  reg out_split_reg;
  reg [SSN-1:0] out_nvul_ssn_reg;
  reg [EVT-1:0] out_nvul_evt_reg;
  reg [XLEN-1:0] out_exe_value_reg;
  reg out_uncached_reg;
  reg out_result_reg;

  wire s4_squash = rb_valid & lq_in_range(s4_lq_idx_reg, rb_lq_idx, rb_span);

  // Align the word by the byte offset
  wire [XLEN-1:0] s4_word_in = s4_from_l1_reg ? m_l1_s4_data : s4_fw_data_reg;
  wire [XLEN-1:0] s4_raw = s4_word_in >> {s4_shift_reg, 3'b000};

  // Replay on a cancel, drop conditions met in this cycle
  wire s4_cancelled = s4_from_l1_reg & m_l1_s4_cancel;
  wire [`BSK_RES_W-1:0] s4_status = s4_cancelled ? `BSK_RES_REPLAY : s4_status_reg;
  wire s4_store_now = store_woken(wake_st_valid, wake_st_ssn, s4_arg_reg);
  wire s4_fill_now = (wake_fill_valid & (wake_fill_mshr == s4_arg_reg[`BSK_MSHR_W-1:0])) |
      (s4_fill_valid_reg & (s4_fill_mshr_reg == s4_arg_reg[`BSK_MSHR_W-1:0]));
  wire s4_complete_now = ~ssn_older(ssn_complete, s4_arg_reg);
  wire [WAKE-1:0] s4_wake_left = wake_after(
      s4_wake_reg, s4_store_now, s4_fill_now, wake_tlb, s4_complete_now
  );

  // Replay the holder of the kept MSHR at once
  // The other refused loads wait on a level that counts only the entries beyond
  // the kept one, so the holder must not wait on it.
  wire s4_kept = m_l1_s4_kept & (s4_wake_left == `BSK_WAKE_MSHR);
  wire [WAKE-1:0] s4_wake = (s4_cancelled | s4_kept) ? `BSK_WAKE_NOW : s4_wake_left;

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
      hold_word_reg       <= s4_word_reg;
      hold_paddr_reg      <= s4_paddr_reg;
      hold_nvul_ssn_reg   <= s4_nvul_ssn_reg;
      hold_nvul_evt_reg   <= s4_nvul_evt_reg;
      hold_uncached_reg   <= s4_uncached_reg;
      hold_tlb_replay_reg <= s4_tlb_replay_reg;
    end
  end

  // Pick the part that decides a split result
  // A fault of the first part wins over a TLB miss of the second. Otherwise a
  // load whose two pages both fault replays forever, because each part's walk
  // replaces the fault record of the other. A second part that holds the kept
  // MSHR decides over a first part that replays, so the load comes back for it.
  wire hold_is_fault = hold_status_reg == `BSK_RES_FAULT;
  wire hold_is_defer = hold_status_reg == `BSK_RES_DEFER;
  wire hold_is_replay = hold_status_reg == `BSK_RES_REPLAY;
  wire s4_is_fault = s4_status == `BSK_RES_FAULT;
  wire s4_is_defer = s4_status == `BSK_RES_DEFER;
  wire take_hold = hold_tlb_replay_reg | hold_is_fault | (~s4_tlb_replay_reg &
      (~s4_is_fault & (hold_is_defer | (~s4_is_defer & hold_is_replay & ~s4_kept))));

  // Merge the two parts
  wire s4_merge = s4_part2_reg & hold_valid_reg;
  wire [BYTE-1:0] hold_offset = hold_paddr_reg[`BSK_ADDR_BYTE];
  wire [6:0] part2_shift = {WORD_BYTES - {1'b0, hold_offset}, 3'b000};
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
  wire [XLEN-1:0] final_value = s4_result_reg ? s4_word_reg : extend(
      final_raw, s4_size_reg, s4_signed_reg
  );
  wire [SSN-1:0] final_nvul_ssn = use_hold_nvul ? hold_nvul_ssn_reg : s4_nvul_ssn_reg;
  wire [EVT-1:0] final_nvul_evt = use_hold_nvul ? hold_nvul_evt_reg : s4_nvul_evt_reg;
  wire [PA-1:0] final_paddr = s4_merge ? hold_paddr_reg : s4_paddr_reg;
  wire final_uncached = s4_uncached_reg | (s4_merge & hold_uncached_reg);

  // Pick the tval of a split
  // A misaligned fault belongs to the whole access, so it reports the first part's address.
  wire s4_misaligned = s4_cause_reg == `BSK_CAUSE_LD_MISALIGN;
  wire tval_from_hold = s4_merge & (hold_is_fault | s4_misaligned);
  wire [XLEN-1:0] final_tval = tval_from_hold ? hold_word_reg : s4_word_reg;

  // Register the result
  // A final result always writes the LQ and reaches the core only if no rollback has passed it
  wire s4_done = s4_valid_reg & ~s4_first_part & (~s4_squash | s4_result_reg);
  wire s4_report = ~s4_result_reg | (s4_report_reg & ~s4_squash);
  wire rx_differs = final_value != s4_word_reg;
  wire final_data = final_status == `BSK_RES_DATA;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ldr_valid_reg <= 1'b0;
      out_rxr_valid_reg <= 1'b0;
      out_exe_valid_reg <= 1'b0;
      out_result_reg    <= 1'b0;
    end else begin
      out_result_reg <= s4_result_reg;
      out_ldr_valid_reg <= s4_done & ~s4_rx_reg & s4_report;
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
      `BSK_RES_FAULT: out_data_reg <= final_tval;
      default:        out_data_reg <= {XLEN{1'b0}};
    endcase
    out_exe_value_reg <= final_data ? final_value : final_tval;
    if (!final_data) begin
      out_rx_status_reg <= `BSK_RX_RETRY;
    end else if (rx_differs) begin
      out_rx_status_reg <= `BSK_RX_MISMATCH;
    end else begin
      out_rx_status_reg <= `BSK_RX_MATCH;
    end
  end

  // Withhold a result whose load is squashed in this cycle
  wire out_squash = rb_valid & lq_in_range(out_lq_idx_reg, rb_lq_idx, rb_span);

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

  assign m_exe_valid    = out_exe_valid_reg & (~out_squash | out_result_reg);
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
