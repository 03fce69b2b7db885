// Store-address and store-data pipe

`include "bsk_defines.vh"

module bsk_store_pipe (
    input wire clk,
    input wire rst_n,

    // Store-address issue
    input  wire                   s_sta_valid,
    output wire                   s_sta_ready,
    input  wire [ `BSK_SSN_W-1:0] s_sta_ssn,
    input  wire [`BSK_SIZE_W-1:0] s_sta_size,
    input  wire [  `BSK_VA_W-1:0] s_sta_base,
    input  wire [ `BSK_IMM_W-1:0] s_sta_imm,

    // Store-data issue
    input  wire                  s_std_valid,
    output wire                  s_std_ready,
    input  wire [`BSK_SSN_W-1:0] s_std_ssn,
    input  wire [ `BSK_XLEN-1:0] s_std_data,

    // DTLB lookup
    output wire                         m_tlb_valid,
    output wire [        `BSK_VA_W-1:0] m_tlb_va,
    output wire                         m_tlb_store,
    output wire                         m_tlb_atomic,
    output wire [`BSK_ACCESS_LEN_W-1:0] m_tlb_len,
    output wire [       `BSK_SSN_W-1:0] m_tlb_ssn,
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

    // SQ address and data writes
    output wire                    m_sta_wr_valid,
    output wire [  `BSK_SSN_W-1:0] m_sta_wr_ssn,
    output wire [   `BSK_PA_W-1:0] m_sta_wr_paddr,
    output wire [   `BSK_PA_W-1:0] m_sta_wr_paddr2,
    output wire                    m_sta_wr_split,
    output wire                    m_sta_wr_uncached,
    output wire                    m_sta_wr_fault,
    output wire [`BSK_CAUSE_W-1:0] m_sta_wr_cause,
    output wire [   `BSK_XLEN-1:0] m_sta_wr_tval,
    output wire                    m_std_wr_valid,
    output wire [  `BSK_SSN_W-1:0] m_std_wr_ssn,
    output wire [   `BSK_XLEN-1:0] m_std_wr_data,

    // L1 probe and ownership prefetch
    output wire                     m_pf_s1_valid,
    output wire [`BSK_L1_SET_W-1:0] m_pf_s1_set,
    output wire                     m_pf_s2_valid,
    output wire [`BSK_L1_TAG_W-1:0] m_pf_s2_ptag,
    input  wire                     m_pf_s2_hit,
    input  wire [  `BSK_MESI_W-1:0] m_pf_s2_state,
    output wire                     m_pf_s3_valid,
    output wire [  `BSK_LINE_W-1:0] m_pf_s3_line,
    output wire                     m_pf_s3_upgrade,

    // Walk completion
    input wire wake_tlb,

    // Rollback
    input wire                  rb_valid,
    input wire [`BSK_SSN_W-1:0] rb_ssn,
    input wire [`BSK_SSN_W-1:0] rb_old_ssn,

    // Dispatch point
    input wire [`BSK_SSN_W-1:0] ssn_dispatch,
    input wire                  disp_sq
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer VA = `BSK_VA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer CAUSE = `BSK_CAUSE_W;
  localparam integer LEN = `BSK_ACCESS_LEN_W;
  localparam integer BYTE = `BSK_ADDR_WORD_LSB;
  localparam [LEN-1:0] WORD_BYTES = `BSK_WORD_BYTES;

  // SSN inside (rb_ssn, rb_old_ssn]
  function automatic ssn_in_range;
    input [SSN-1:0] ssn;
    input [SSN-1:0] from;
    input [SSN-1:0] span;
    reg [SSN-1:0] distance;
    begin
      distance     = ssn - from - {{(SSN - 1) {1'b0}}, 1'b1};
      ssn_in_range = distance < span;
    end
  endfunction

  // Stores waiting for a DTLB fill
  reg [            1:0] hold_valid_reg;
  reg [            1:0] hold_ready_reg;
  reg [        SSN-1:0] hold_ssn_reg       [0:1];
  reg [`BSK_SIZE_W-1:0] hold_size_reg      [0:1];
  reg [         VA-1:0] hold_va_reg        [0:1];

  // Second part of a split
  reg                   second_valid_reg;
  reg [        SSN-1:0] second_ssn_reg;
  reg [`BSK_SIZE_W-1:0] second_size_reg;
  reg [         VA-1:0] second_va_reg;
  reg [        LEN-1:0] second_len_reg;

  // S2 stage
  reg                   s2_valid_reg;
  reg                   s2_part2_reg;
  reg                   s2_split_reg;
  reg [        SSN-1:0] s2_ssn_reg;
  reg [`BSK_SIZE_W-1:0] s2_size_reg;
  reg [         VA-1:0] s2_va_reg;
  reg                   s2_tlb_seen_reg;

  // S3 stage
  reg                   s3_valid_reg;
  reg                   s3_part2_reg;
  reg                   s3_split_reg;
  reg [        SSN-1:0] s3_ssn_reg;
  reg [         VA-1:0] s3_va_reg;
  reg [         PA-1:0] s3_paddr_reg;
  reg                   s3_tlb_fault_reg;
  reg                   s3_missed_reg;
  reg [      CAUSE-1:0] s3_tlb_cause_reg;
  reg                   s3_pf_hit_reg;
  reg [`BSK_MESI_W-1:0] s3_pf_state_reg;

  // First part of a split store
  reg [         PA-1:0] first_paddr_reg;
  reg                   first_fault_reg;
  reg [      CAUSE-1:0] first_cause_reg;
  reg                   first_uncached_reg;
  reg [  `BSK_VA_W-1:0] first_va_reg;

  // SQ address write
  reg                   sta_valid_reg;
  reg [        SSN-1:0] sta_ssn_reg;
  reg [         PA-1:0] sta_paddr_reg;
  reg [         PA-1:0] sta_paddr2_reg;
  reg                   sta_split_reg;
  reg                   sta_uncached_reg;
  reg                   sta_fault_reg;
  reg [      CAUSE-1:0] sta_cause_reg;
  reg [         VA-1:0] sta_tval_reg;

  // SQ data write
  reg                   std_valid_reg;
  reg [        SSN-1:0] std_ssn_reg;
  reg [       XLEN-1:0] std_data_reg;

  // Stage S1

  // Take new stores only with nothing held
  assign s_sta_ready = rst_n & ~second_valid_reg & ~(|hold_valid_reg);
  wire issue_take = s_sta_valid & s_sta_ready;

  // Retry a held store once a walk has ended
  wire [1:0] hold_go = hold_valid_reg & hold_ready_reg;
  wire retry_take = ~second_valid_reg & (|hold_go);
  wire retry_index = ~hold_go[0];

  // Drop an issue whose store is not dispatched
  // Such an issue belongs to a squashed store that the core kept over the rollback. Its SSN
  // is dispatched again later for another store, so it must leave nothing behind.
  wire [SSN-1:0] issue_ahead = s_sta_ssn - ssn_dispatch;
  wire issue_dispatched = (issue_ahead == {SSN{1'b0}}) | issue_ahead[SSN-1] |
      (disp_sq & (issue_ahead == {{(SSN - 1) {1'b0}}, 1'b1}));
  wire issue_go = issue_take & issue_dispatched;

  wire s1_valid = second_valid_reg | retry_take | issue_go;

  wire [VA-1:0] agu_va = s_sta_base + {{(VA - `BSK_IMM_W) {s_sta_imm[`BSK_IMM_W-1]}}, s_sta_imm};

  // Pick the S1 fields
  reg [SSN-1:0] s1_ssn;
  reg [`BSK_SIZE_W-1:0] s1_size;
  reg [VA-1:0] s1_access_va;
  reg [VA-1:0] s1_va;

  always @(*) begin
    if (second_valid_reg) begin
      s1_ssn       = second_ssn_reg;
      s1_size      = second_size_reg;
      s1_access_va = second_va_reg;
      s1_va        = {second_va_reg[VA-1:BYTE] + 1'b1, {BYTE{1'b0}}};
    end else if (retry_take) begin
      s1_ssn       = hold_ssn_reg[retry_index];
      s1_size      = hold_size_reg[retry_index];
      s1_access_va = hold_va_reg[retry_index];
      s1_va        = hold_va_reg[retry_index];
    end else begin
      s1_ssn       = s_sta_ssn;
      s1_size      = s_sta_size;
      s1_access_va = agu_va;
      s1_va        = agu_va;
    end
  end

  // Detect a split at the 8-byte boundary
  wire [LEN-1:0] s1_bytes = 4'd1 << s1_size;
  wire [LEN-1:0] s1_end = {1'b0, s1_va[`BSK_ADDR_BYTE]} + s1_bytes;
  wire s1_split_first = ~second_valid_reg & (s1_end > WORD_BYTES);

  reg [LEN-1:0] s1_len;
  always @(*) begin
    if (second_valid_reg) begin
      s1_len = second_len_reg;
    end else if (s1_split_first) begin
      s1_len = WORD_BYTES - {1'b0, s1_va[`BSK_ADDR_BYTE]};
    end else begin
      s1_len = s1_bytes;
    end
  end

  // Squash by SSN in the rollback cycle
  wire [SSN-1:0] rb_span = rb_old_ssn - rb_ssn;
  wire s1_squash = rb_valid & ssn_in_range(s1_ssn, rb_ssn, rb_span);

  // Look up the DTLB and read the probe tag copy
  assign m_tlb_valid   = s1_valid;
  assign m_tlb_va      = s1_va;
  assign m_tlb_store   = 1'b1;
  assign m_tlb_atomic  = 1'b0;
  assign m_tlb_len     = s1_len;
  assign m_tlb_ssn     = s1_ssn;
  assign m_tlb_part2   = second_valid_reg;
  assign m_tlb_first   = s1_split_first;
  assign m_pf_s1_valid = s1_valid;
  assign m_pf_s1_set   = s1_va[`BSK_ADDR_SET];

  // Stage S2

  wire s2_squash = rb_valid & ssn_in_range(s2_ssn_reg, rb_ssn, rb_span);
  // Pass a second part that misses when its first part faulted in S3
  // Holding it would walk its page and replace the fault record of the first
  // part, so a store whose two pages both fault would never finish.
  wire s2_first_faulted = s2_part2_reg & s3_valid_reg & s3_split_reg & ~s3_part2_reg &
      (s3_tlb_fault_reg | m_tlb_uncached | m_tlb_chk_fault);
  wire s2_miss = s2_valid_reg & m_tlb_miss;
  wire s2_to_hold = s2_miss & ~s2_squash & ~s2_first_faulted;

  // Drop the second part in S1 when its first part misses
  wire s1_killed = second_valid_reg & s2_miss;

  assign m_pf_s2_valid = s2_valid_reg & ~m_tlb_miss & ~m_tlb_fault;
  assign m_pf_s2_ptag  = m_tlb_pa[PA-1:`BSK_ADDR_TAG_LSB];

  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid_reg <= 1'b0;
    end else begin
      second_valid_reg <= s1_valid & s1_split_first & ~s1_squash;
    end
  end

  always @(posedge clk) begin
    if (s1_valid & s1_split_first) begin
      second_ssn_reg  <= s1_ssn;
      second_size_reg <= s1_size;
      second_va_reg   <= s1_access_va;
      second_len_reg  <= s1_end - WORD_BYTES;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid & ~s1_squash & ~s1_killed;
    end
  end

  always @(posedge clk) begin
    s2_part2_reg    <= second_valid_reg;
    s2_split_reg    <= second_valid_reg | s1_split_first;
    s2_ssn_reg      <= s1_ssn;
    s2_size_reg     <= s1_size;
    s2_va_reg       <= s1_access_va;
    s2_tlb_seen_reg <= wake_tlb;
  end

  // Hold a store that missed, retry it after the next walk ends
  // A walk that ended while the lookup was in flight may have been this store's, so a pulse
  // seen from S1 on makes the entry ready at once.
  wire hold_write_index = hold_valid_reg[0];
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 2'b00;
      hold_ready_reg <= 2'b00;
    end else begin
      for (entry = 0; entry < 2; entry = entry + 1) begin
        if (retry_take && (retry_index == entry[0])) begin
          hold_valid_reg[entry] <= 1'b0;
        end else if (rb_valid && ssn_in_range(hold_ssn_reg[entry], rb_ssn, rb_span)) begin
          hold_valid_reg[entry] <= 1'b0;
        end
        if (wake_tlb) begin
          hold_ready_reg[entry] <= 1'b1;
        end
      end
      if (s2_to_hold) begin
        hold_valid_reg[hold_write_index] <= 1'b1;
        hold_ready_reg[hold_write_index] <= s2_tlb_seen_reg | wake_tlb;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_to_hold) begin
      hold_ssn_reg[hold_write_index]  <= s2_ssn_reg;
      hold_size_reg[hold_write_index] <= s2_size_reg;
      hold_va_reg[hold_write_index]   <= s2_va_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg & ~s2_squash & (~m_tlb_miss | s2_first_faulted);
    end
  end

  // Carry the address of the part, which a fault of the part reports
  wire [VA-1:0] s2_part_va = s2_part2_reg ? {s2_va_reg[VA-1:BYTE] + 1'b1, {BYTE{1'b0}}} : s2_va_reg;

  always @(posedge clk) begin
    s3_part2_reg     <= s2_part2_reg;
    s3_split_reg     <= s2_split_reg;
    s3_ssn_reg       <= s2_ssn_reg;
    s3_va_reg        <= s2_part_va;
    s3_paddr_reg     <= m_tlb_pa;
    s3_tlb_fault_reg <= m_tlb_fault;
    s3_missed_reg    <= m_tlb_miss;
    s3_tlb_cause_reg <= m_tlb_cause;
    s3_pf_hit_reg    <= m_pf_s2_hit;
    s3_pf_state_reg  <= m_pf_s2_state;
  end

  // Stage S3

  wire s3_squash = rb_valid & ssn_in_range(s3_ssn_reg, rb_ssn, rb_span);
  // A split access to I/O is misaligned, and the DTLB sees each part as aligned.
  wire s3_io_split = s3_split_reg & m_tlb_uncached;
  wire s3_fault = s3_tlb_fault_reg | s3_io_split | m_tlb_chk_fault;
  wire [CAUSE-1:0] s3_cause = s3_tlb_fault_reg ? s3_tlb_cause_reg :
      s3_io_split ? `BSK_CAUSE_ST_MISALIGN : m_tlb_chk_cause;
  wire s3_first_part = s3_split_reg & ~s3_part2_reg;

  // Ask for ownership of an absent or Shared line
  wire s3_shared = s3_pf_hit_reg & (s3_pf_state_reg == `BSK_MESI_S);
  assign m_pf_s3_valid = s3_valid_reg & ~s3_missed_reg & ~s3_fault & ~m_tlb_uncached &
      (~s3_pf_hit_reg | s3_shared);
  assign m_pf_s3_line = s3_paddr_reg[PA-1:`BSK_ADDR_LINE_LSB];
  assign m_pf_s3_upgrade = s3_shared;

  // Keep the first part of a split
  always @(posedge clk) begin
    if (s3_valid_reg & s3_first_part) begin
      first_paddr_reg    <= s3_paddr_reg;
      first_fault_reg    <= s3_fault;
      first_cause_reg    <= s3_cause;
      first_uncached_reg <= m_tlb_uncached;
      first_va_reg       <= s3_va_reg;
    end
  end

  // Write the SQ once per store, after its last part
  wire first_faulted = s3_split_reg & first_fault_reg;

  // Report the store's own address for a first-part fault or a misaligned I/O split
  wire tval_first = first_faulted | (s3_io_split & ~s3_tlb_fault_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      sta_valid_reg <= 1'b0;
    end else begin
      sta_valid_reg <= s3_valid_reg & ~s3_first_part & ~s3_squash;
    end
  end

  always @(posedge clk) begin
    sta_ssn_reg      <= s3_ssn_reg;
    sta_paddr_reg    <= s3_split_reg ? first_paddr_reg : s3_paddr_reg;
    sta_paddr2_reg   <= s3_paddr_reg;
    sta_split_reg    <= s3_split_reg;
    sta_uncached_reg <= m_tlb_uncached | (s3_split_reg & first_uncached_reg);
    sta_fault_reg    <= first_faulted | s3_fault;
    sta_cause_reg    <= first_faulted ? first_cause_reg : s3_cause;
    sta_tval_reg     <= tval_first ? first_va_reg : s3_va_reg;
  end

  // Withhold a write whose store is squashed in this cycle
  wire sta_squash = rb_valid & ssn_in_range(sta_ssn_reg, rb_ssn, rb_span);

  assign m_sta_wr_valid    = sta_valid_reg & ~sta_squash;
  assign m_sta_wr_ssn      = sta_ssn_reg;
  assign m_sta_wr_paddr    = sta_paddr_reg;
  assign m_sta_wr_paddr2   = sta_paddr2_reg;
  assign m_sta_wr_split    = sta_split_reg;
  assign m_sta_wr_uncached = sta_uncached_reg;
  assign m_sta_wr_fault    = sta_fault_reg;
  assign m_sta_wr_cause    = sta_cause_reg;
  assign m_sta_wr_tval     = sta_tval_reg;

  // Store data

  // Accept data outside reset
  assign s_std_ready       = rst_n;

  // Drop data whose store is not dispatched
  // Data of a squashed store can still arrive in the cycle after the rollback. Its SSN is
  // ahead of the dispatch point then, and its slot will be dispatched again for another store.
  wire [SSN-1:0] std_ahead = s_std_ssn - ssn_dispatch;
  wire std_dispatched = (std_ahead == {SSN{1'b0}}) | std_ahead[SSN-1] |
      (disp_sq & (std_ahead == {{(SSN - 1) {1'b0}}, 1'b1}));

  always @(posedge clk) begin
    if (!rst_n) begin
      std_valid_reg <= 1'b0;
    end else begin
      std_valid_reg <= s_std_valid & std_dispatched &
          ~(rb_valid & ssn_in_range(s_std_ssn, rb_ssn, rb_span));
    end
  end

  always @(posedge clk) begin
    std_ssn_reg  <= s_std_ssn;
    std_data_reg <= s_std_data;
  end

  wire std_squash = rb_valid & ssn_in_range(std_ssn_reg, rb_ssn, rb_span);

  assign m_std_wr_valid = std_valid_reg & ~std_squash;
  assign m_std_wr_ssn   = std_ssn_reg;
  assign m_std_wr_data  = std_data_reg;

endmodule
