// LSU CSRs and event counters

`include "bsk_defines.vh"

module bsk_csr (
    input wire clk,
    input wire rst_n,

    // CSR port
    input  wire                       s_csr_valid,
    output wire                       s_csr_ready,
    input  wire                       s_csr_write,
    input  wire [`BSK_CSR_ADDR_W-1:0] s_csr_addr,
    input  wire [      `BSK_XLEN-1:0] s_csr_wdata,
    output wire                       s_csr_rvalid,
    output wire [      `BSK_XLEN-1:0] s_csr_rdata,
    output wire                       s_csr_error,

    // Active mode
    output wire                    mode_ssbd,
    output wire                    mode_pred_off,
    output wire                    mode_pred_flush,
    output wire                    mode_dsc_off,
    output wire [             1:0] mode_ssbf_size,
    output wire                    mode_ssbf_hash,
    output wire [`BSK_L1_WAYS-1:0] mode_way_en,
    output wire [   `BSK_MSHR_W:0] mode_mshr_cap,
    output wire                    mode_ssbf_reset,

    // Events
    input wire [1:0] ev_commit_ld,
    input wire       ev_commit_st,
    input wire [1:0] ev_replay,
    input wire       ev_reexec,
    input wire       ev_mismatch,
    input wire [1:0] ev_silent,
    input wire [1:0] ev_pred_miss,
    input wire       ev_ssbf_reset,
    input wire       ev_l1_miss,
    input wire       bus_error,

    // Error interrupt
    output wire m_err_irq
);

  localparam integer XLEN = `BSK_XLEN;
  localparam integer MODE_W = `BSK_MODE_W;
  localparam integer CNT_N = `BSK_CNT_N;
  localparam integer CNT_SEL_W = 4;
  localparam [`BSK_CSR_ADDR_W-1:0] CNT_COUNT = `BSK_CNT_N;
  localparam integer CAP_W = `BSK_MSHR_W + 1;
  localparam [CAP_W-1:0] CAP_MAX = `BSK_MSHR_N;
  localparam integer STATUS_CHANGE_BUSY = 32;
  localparam integer STATUS_FLUSH_BUSY = 33;
  localparam integer STATUS_BUS_ERROR = 34;

  // Counter numbers, in address order
  localparam [CNT_SEL_W-1:0] CNT_LOAD = 4'd0;
  localparam [CNT_SEL_W-1:0] CNT_RPLY = 4'd1;
  localparam [CNT_SEL_W-1:0] CNT_REXE = 4'd2;
  localparam [CNT_SEL_W-1:0] CNT_MISM = 4'd3;
  localparam [CNT_SEL_W-1:0] CNT_SLNT = 4'd4;
  localparam [CNT_SEL_W-1:0] CNT_PMIS = 4'd5;
  localparam [CNT_SEL_W-1:0] CNT_SPLT = 4'd6;
  localparam [CNT_SEL_W-1:0] CNT_SRST = 4'd7;
  localparam [CNT_SEL_W-1:0] CNT_MISS = 4'd8;
  localparam [CNT_SEL_W-1:0] CNT_MODE = 4'd9;
  localparam [CNT_SEL_W-1:0] CNT_STOR = 4'd10;

  // Writable mode bits
  // PRED_FLUSH and bit 7 are never stored.
  localparam [MODE_W-1:0] MODE_STORED = 22'h3F_FF7B;

  reg [MODE_W-1:0] mode_reg;
  reg pred_flush_reg;
  reg ssbf_reset_reg;
  reg bus_error_reg;
  reg rvalid_reg;
  reg error_reg;
  reg [XLEN-1:0] rdata_reg;
  reg [XLEN-1:0] counter_reg[0:CNT_N-1];

  // Decode the access
  wire accept = s_csr_valid && rst_n;
  wire is_mode = (s_csr_addr == `BSK_CSR_MODE);
  wire is_status = (s_csr_addr == `BSK_CSR_STATUS);
  wire [`BSK_CSR_ADDR_W-1:0] counter_offset = s_csr_addr - `BSK_CSR_CNT_BASE;
  wire is_counter = (counter_offset < CNT_COUNT);
  wire [CNT_SEL_W-1:0] counter_sel = counter_offset[CNT_SEL_W-1:0];
  wire mode_write = accept && s_csr_write && is_mode;
  wire status_write = accept && s_csr_write && is_status;

  // Normalize a mode write
  // MSHR_CAP holds 1 to 32, and a write of 0 or of more than 32 stores 32.
  wire [CAP_W-1:0] cap_written = s_csr_wdata[`BSK_MODE_MSHR_CAP];
  wire cap_saturates = (cap_written == {CAP_W{1'b0}}) || (cap_written > CAP_MAX);
  wire [MODE_W-1:0] mode_written = {
    cap_saturates ? CAP_MAX : cap_written, s_csr_wdata[15:0] & MODE_STORED[15:0]
  };

  wire ssbf_changed = (mode_written[`BSK_MODE_SSBF_SIZE] != mode_reg[`BSK_MODE_SSBF_SIZE]) ||
      (mode_written[`BSK_MODE_SSBF_HASH] != mode_reg[`BSK_MODE_SSBF_HASH]);

  // Mode register and pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg       <= `BSK_MODE_RESET;
      pred_flush_reg <= 1'b0;
      ssbf_reset_reg <= 1'b0;
    end else begin
      pred_flush_reg <= mode_write && s_csr_wdata[`BSK_MODE_PRED_FLUSH];
      ssbf_reset_reg <= mode_write && ssbf_changed;
      if (mode_write) begin
        mode_reg <= mode_written;
      end
    end
  end

  // Sticky bus error
  // A new error in the cycle of a clearing write stays set.
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_error_reg <= 1'b0;
    end else if (bus_error) begin
      bus_error_reg <= 1'b1;
    end else if (status_write && s_csr_wdata[STATUS_BUS_ERROR]) begin
      bus_error_reg <= 1'b0;
    end
  end

  // Count events
  wire [1:0] replay_count = {1'b0, ev_replay[0]} + {1'b0, ev_replay[1]};
  wire [1:0] pred_miss_count = {1'b0, ev_pred_miss[0]} + {1'b0, ev_pred_miss[1]};
  reg [1:0] increment[0:CNT_N-1];

  always @* begin
    increment[CNT_LOAD] = ev_commit_ld;
    increment[CNT_RPLY] = replay_count;
    increment[CNT_REXE] = {1'b0, ev_reexec};
    increment[CNT_MISM] = {1'b0, ev_mismatch};
    increment[CNT_SLNT] = ev_silent;
    increment[CNT_PMIS] = pred_miss_count;
    increment[CNT_SPLT] = 2'd0;
    increment[CNT_SRST] = {1'b0, ev_ssbf_reset};
    increment[CNT_MISS] = {1'b0, ev_l1_miss};
    increment[CNT_MODE] = {1'b0, mode_write};
    increment[CNT_STOR] = {1'b0, ev_commit_st};
  end

  // Counters
  // A write sets the counter and drops the events of its cycle.
  integer counter;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (counter = 0; counter < CNT_N; counter = counter + 1) begin
        counter_reg[counter] <= {XLEN{1'b0}};
      end
    end else begin
      for (counter = 0; counter < CNT_N; counter = counter + 1) begin
        if (accept && s_csr_write && is_counter && (counter_sel == counter[CNT_SEL_W-1:0])) begin
          counter_reg[counter] <= s_csr_wdata;
        end else begin
          counter_reg[counter] <= counter_reg[counter] + {{(XLEN - 2) {1'b0}}, increment[counter]};
        end
      end
    end
  end

  // Read data
  // No mode change or flush is ever in progress here, so both busy bits read 0.
  wire [XLEN-1:0] mode_word = {{(XLEN - MODE_W) {1'b0}}, mode_reg};
  reg  [XLEN-1:0] status_word;
  reg  [XLEN-1:0] read_word;

  always @* begin
    status_word = mode_word;
    status_word[STATUS_CHANGE_BUSY] = 1'b0;
    status_word[STATUS_FLUSH_BUSY] = 1'b0;
    status_word[STATUS_BUS_ERROR] = bus_error_reg;
  end

  always @* begin
    if (s_csr_write) begin
      read_word = {XLEN{1'b0}};
    end else if (is_mode) begin
      read_word = mode_word;
    end else if (is_status) begin
      read_word = status_word;
    end else if (is_counter) begin
      read_word = counter_reg[counter_sel];
    end else begin
      read_word = {XLEN{1'b0}};
    end
  end

  // Response
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      error_reg  <= 1'b0;
      rdata_reg  <= {XLEN{1'b0}};
    end else begin
      rvalid_reg <= accept;
      error_reg  <= accept && !(is_mode || is_status || is_counter);
      if (accept) begin
        rdata_reg <= read_word;
      end
    end
  end

  assign s_csr_ready = rst_n;
  assign s_csr_rvalid = rvalid_reg;
  assign s_csr_rdata = rdata_reg;
  assign s_csr_error = error_reg;

  // Mode outputs
  assign mode_ssbd = mode_reg[`BSK_MODE_SSBD];
  assign mode_pred_off = mode_reg[`BSK_MODE_PRED_OFF];
  assign mode_pred_flush = pred_flush_reg;
  assign mode_dsc_off = mode_reg[`BSK_MODE_DSC_OFF];
  assign mode_ssbf_size = mode_reg[`BSK_MODE_SSBF_SIZE];
  assign mode_ssbf_hash = mode_reg[`BSK_MODE_SSBF_HASH];
  assign mode_way_en = mode_reg[`BSK_MODE_WAY_EN];
  assign mode_mshr_cap = mode_reg[`BSK_MODE_MSHR_CAP];
  assign mode_ssbf_reset = ssbf_reset_reg;
  assign m_err_irq = bus_error_reg;

endmodule
