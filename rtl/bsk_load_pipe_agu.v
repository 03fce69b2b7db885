// Load pipe address stage

`include "bsk_defines.vh"

module bsk_load_pipe_agu (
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

    // DTLB request
    output wire                         m_tlb_valid,
    output wire [        `BSK_VA_W-1:0] m_tlb_va,
    output wire                         m_tlb_store,
    output wire                         m_tlb_atomic,
    output wire [`BSK_ACCESS_LEN_W-1:0] m_tlb_len,
    output wire [       `BSK_SSN_W-1:0] m_tlb_ssn,
    output wire [    `BSK_LQ_IDX_W-1:0] m_tlb_lq_idx,
    output wire                         m_tlb_part2,
    output wire                         m_tlb_first,

    // Tag copy and SQ slot reads
    output wire                     m_l1_s1_valid,
    output wire [`BSK_L1_SET_W-1:0] m_l1_s1_set,
    output wire                     m_fw_rd_en,
    output wire [   `BSK_SSN_W-1:0] m_fw_rd_ssn,

    input wire [`BSK_SSN_W-1:0] ssn_complete,

    // Rollback and LQ allocation
    input wire                     rb_valid,
    input wire [`BSK_LQ_IDX_W-1:0] rb_lq_idx,
    input wire [`BSK_LQ_PTR_W-1:0] rb_span,
    input wire [`BSK_LQ_PTR_W-1:0] lq_head,
    input wire [`BSK_LQ_PTR_W-1:0] lq_tail,

    // S2 registers
    output reg s2_valid_reg,
    output reg s2_rx_reg,
    output reg s2_part2_reg,
    output reg s2_split_reg,
    output reg [`BSK_LQ_IDX_W-1:0] s2_lq_idx_reg,
    output reg [`BSK_OP_W-1:0] s2_op_reg,
    output reg [`BSK_SIZE_W-1:0] s2_size_reg,
    output reg s2_signed_reg,
    output reg [`BSK_SSN_W-1:0] s2_ssn_older_reg,
    output reg s2_pred_reg,
    output reg [`BSK_SSN_W-1:0] s2_pred_ssn_reg,
    output reg [`BSK_XLEN-1:0] s2_word_reg,
    output reg [`BSK_PA_W-1:0] s2_paddr_reg,
    output reg s2_lookup_reg,
    output reg s2_l1_read_reg,
    output reg s2_misaligned_reg,
    output reg s2_result_reg,
    output reg s2_report_reg,
    output reg s2_result_fault_reg,
    output reg [`BSK_CAUSE_W-1:0] s2_result_cause_reg
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer VA = `BSK_VA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer LEN = `BSK_ACCESS_LEN_W;
  localparam integer BYTE = `BSK_ADDR_WORD_LSB;
  localparam [LEN-1:0] WORD_BYTES = `BSK_WORD_BYTES;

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

  // Second part of a split, entering S1 next cycle
  reg                   second_valid_reg;
  reg                   second_rx_reg;
  reg [        LQI-1:0] second_lq_idx_reg;
  reg [  `BSK_OP_W-1:0] second_op_reg;
  reg [`BSK_SIZE_W-1:0] second_size_reg;
  reg                   second_signed_reg;
  reg [        SSN-1:0] second_ssn_older_reg;
  reg [       XLEN-1:0] second_word_reg;
  reg [         PA-1:0] second_paddr_reg;
  reg [        LEN-1:0] second_len_reg;

  // Give the second part of a split the slot, then a re-execution, then a final result, then an issue
  // An SQ data read takes the forwarding port, so it holds the issue back too.
  assign s_rx_ready = rst_n & ~second_valid_reg;
  assign s_pr_ready = rst_n & ~second_valid_reg & ~s_rx_valid;
  assign s_ld_ready = rst_n & ~second_valid_reg & ~s_rx_valid & ~s_pr_valid & ~s_sqf_valid;

  wire rx_take = s_rx_valid & s_rx_ready;
  wire pr_take = s_pr_valid & s_pr_ready;
  wire issue_take = s_ld_valid & s_ld_ready;
  wire s1_valid = second_valid_reg | rx_take | pr_take | issue_take;
  wire s1_result = pr_take;

  // Add the sign-extended immediate
  wire [VA-1:0] agu_va = s_ld_base + {{(VA - `BSK_IMM_W) {s_ld_imm[`BSK_IMM_W-1]}}, s_ld_imm};

  // Start the second part at the next word
  wire [VA-1:0] second_va = {second_word_reg[VA-1:BYTE] + 1'b1, {BYTE{1'b0}}};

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
      s1_va        = second_va;
      s1_word      = second_rx_reg ? second_word_reg : s1_va;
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
    end else if (pr_take) begin
      s1_rx        = 1'b0;
      s1_lq_idx    = s_pr_lq_idx;
      s1_op        = `BSK_OP_LOAD;
      s1_size      = `BSK_SIZE_D;
      s1_signed    = 1'b0;
      s1_ssn_older = s_ld_ssn_older;
      s1_word      = s_pr_data;
      s1_va        = {VA{1'b0}};
      s1_paddr     = {PA{1'b0}};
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
  wire [BYTE-1:0] s1_offset = s1_rx ? s1_paddr[`BSK_ADDR_BYTE] : s1_va[`BSK_ADDR_BYTE];
  wire [LEN-1:0] s1_bytes = 4'd1 << s1_size;
  wire [LEN-1:0] s1_end = {1'b0, s1_offset} + s1_bytes;
  wire s1_crosses = s1_end > WORD_BYTES;
  wire s1_load_split = s1_crosses & (s1_op == `BSK_OP_LOAD);
  wire s1_split_first = ~second_valid_reg & (s1_rx ? s_rx_split : s1_load_split);
  wire s1_misaligned = ~s1_rx & s1_is_atomic &
      ((s1_offset & (s1_bytes[BYTE-1:0] - 1'b1)) != {BYTE{1'b0}});

  // Bytes of this part
  reg [LEN-1:0] s1_len;
  always @(*) begin
    if (second_valid_reg) begin
      s1_len = second_len_reg;
    end else if (s1_split_first) begin
      s1_len = WORD_BYTES - {1'b0, s1_offset};
    end else begin
      s1_len = s1_bytes;
    end
  end

  // Squash by LQ index in the rollback cycle
  // A final result is never dropped, a rollback only keeps it from the core.
  wire s1_squash = rb_valid & lq_in_range(s1_lq_idx, rb_lq_idx, rb_span);

  // Drop an access whose LQ entry is not allocated
  // The core may keep a squashed issue over its rollback and send it later. Both
  // pointers are flops, so this compare is shorter than the rollback compare above.
  wire [LQP-1:0] lq_used = lq_tail - lq_head;
  wire s1_allocated = lq_in_range(s1_lq_idx, lq_head[LQI-1:0], lq_used);
  wire s1_drop = (s1_squash | ~s1_allocated) & ~s1_result;

  // Look up the DTLB
  // A lookup comes only from an issue or a second part, so the request fields
  // choose between those two and skip the rest of the S1 select.
  wire s1_lookup = ~s1_rx & ~s1_result & ~s1_is_sfence;
  wire [`BSK_OP_W-1:0] lookup_op = second_valid_reg ? second_op_reg : s_ld_op;
  assign m_tlb_valid  = s1_valid & s1_lookup & s1_allocated;
  assign m_tlb_va     = second_valid_reg ? second_va : agu_va;
  assign m_tlb_store  = (lookup_op == `BSK_OP_SC) || (lookup_op == `BSK_OP_AMO);
  assign m_tlb_atomic = m_tlb_store || (lookup_op == `BSK_OP_LR);
  assign m_tlb_len    = s1_len;
  assign m_tlb_ssn    = s1_ssn_older;
  assign m_tlb_lq_idx = second_valid_reg ? second_lq_idx_reg : s_ld_lq_idx;
  assign m_tlb_part2  = second_valid_reg;
  assign m_tlb_first  = s1_split_first;

  // Read the tag copy
  wire s1_l1_read = s1_rx | (s1_is_load & ~s1_result);
  assign m_l1_s1_valid = s1_valid & s1_l1_read;
  assign m_l1_s1_set   = s1_rx ? s1_paddr[`BSK_ADDR_SET] : s1_va[`BSK_ADDR_SET];

  // Read the predicted SQ slot
  wire pred_after_complete = ssn_older(ssn_complete, s_ld_pred_ssn);
  wire pred_after_older = ssn_older(s_ld_ssn_older, s_ld_pred_ssn);
  wire pred_in_window = pred_after_complete & ~pred_after_older;
  wire pred_read = issue_take & s_ld_pred_hit & pred_in_window &
      ((s_ld_op == `BSK_OP_LOAD) || (s_ld_op == `BSK_OP_LR));
  assign m_fw_rd_en  = pred_read | s_sqf_valid;
  assign m_fw_rd_ssn = s_sqf_valid ? s_sqf_ssn : s_ld_pred_ssn;

  // Keep the second part for the next cycle
  // Take the valid from the take terms only, because s1_split_first already excludes a second
  // part. With second_valid_reg in the product, the netlist keeps x & ~x and stays X after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid_reg <= 1'b0;
    end else begin
      second_valid_reg <= (rx_take | pr_take | issue_take) & s1_split_first & ~s1_drop;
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
      second_len_reg       <= s1_end - WORD_BYTES;
    end
  end

  // Move into S2
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid & ~s1_drop;
    end
  end

  always @(posedge clk) begin
    s2_rx_reg           <= s1_rx;
    s2_part2_reg        <= second_valid_reg;
    s2_split_reg        <= second_valid_reg | s1_split_first;
    s2_lq_idx_reg       <= s1_lq_idx;
    s2_op_reg           <= s1_op;
    s2_size_reg         <= s1_size;
    s2_signed_reg       <= s1_signed;
    s2_ssn_older_reg    <= s1_ssn_older;
    s2_pred_reg         <= pred_read;
    s2_pred_ssn_reg     <= s_ld_pred_ssn;
    s2_word_reg         <= s1_word;
    s2_paddr_reg        <= s1_paddr;
    s2_lookup_reg       <= s1_lookup;
    s2_l1_read_reg      <= s1_l1_read;
    s2_misaligned_reg   <= s1_misaligned;
    s2_result_reg       <= s1_result;
    s2_report_reg       <= s_pr_report & ~s1_squash;
    s2_result_fault_reg <= s_pr_fault;
    s2_result_cause_reg <= s_pr_cause;
  end

endmodule
