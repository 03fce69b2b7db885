// LSU CSRs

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

    // Mode change in progress, from the write until it completes
    output wire mode_change,
    input  wire flush_busy,

    // Events
    input wire [           1:0] ev_commit_ld,
    input wire                  ev_commit_st,
    input wire [           1:0] ev_replay,
    input wire                  ev_reexec,
    input wire                  ev_mismatch,
    input wire [           1:0] ev_silent,
    input wire [           1:0] ev_pred_miss,
    input wire                  ev_ssbf_reset,
    input wire [           1:0] ev_l1_miss,
    input wire                  ev_rbq_valid,
    input wire [`BSK_RBQ_W-1:0] ev_rbq_kind,
    input wire                  ev_rollback,
    input wire                  ev_flush_done,
    input wire [           1:0] ev_delay,
    input wire                  bus_error,

    // Error interrupt
    output wire m_err_irq
);

  localparam integer XLEN = `BSK_XLEN;
  localparam integer MODE_W = `BSK_MODE_W;
  localparam integer WAYS = `BSK_L1_WAYS;
  localparam [`BSK_CSR_ADDR_W-1:0] CNT_COUNT = `BSK_CNT_N;
  localparam integer CAP_W = `BSK_MSHR_W + 1;
  localparam [CAP_W-1:0] CAP_MAX = `BSK_MSHR_N;

  reg [MODE_W-1:0] mode_reg;
  reg bus_error_reg;
  reg rvalid_reg;
  reg error_reg;
  reg [XLEN-1:0] rdata_reg;

  wire change_busy;
  wire change_done;
  wire [MODE_W-1:0] status_mode;
  wire [XLEN-1:0] counter_value;

  // Decode the access
  wire is_mode = (s_csr_addr == `BSK_CSR_MODE);
  wire is_status = (s_csr_addr == `BSK_CSR_STATUS);
  wire [`BSK_CSR_ADDR_W-1:0] counter_offset = s_csr_addr - `BSK_CSR_CNT_BASE;
  wire is_delay_counter = (s_csr_addr == `BSK_CSR_CNT_DLAY);
  wire is_counter = (counter_offset < CNT_COUNT) || is_delay_counter;
  wire [`BSK_CNT_SEL_W-1:0] counter_select =
      is_delay_counter ? `BSK_CNT_DLAY : counter_offset[`BSK_CNT_SEL_W-1:0];

  // Hold a mode write while a change runs
  // Ready looks at the write flag and address but never at valid.
  assign s_csr_ready = rst_n && !(change_busy && s_csr_write && is_mode);

  wire accept = s_csr_valid && s_csr_ready;
  wire mode_write = accept && s_csr_write && is_mode;
  wire status_write = accept && s_csr_write && is_status;
  wire counter_write = accept && s_csr_write && is_counter;

  // Normalize a mode write
  // MSHR_CAP holds 1 to 32, and a write of 0 or of more than 32 stores 32.
  // An all-zero WAY_EN stores every way, so a set always has a way to fill.
  wire [CAP_W-1:0] cap_written = s_csr_wdata[`BSK_MODE_MSHR_CAP];
  wire cap_saturates = (cap_written == {CAP_W{1'b0}}) || (cap_written > CAP_MAX);
  wire [WAYS-1:0] ways_written = s_csr_wdata[`BSK_MODE_WAY_EN];
  wire ways_none = (ways_written == {WAYS{1'b0}});
  wire [MODE_W-1:0] mode_written = {
    cap_saturates ? CAP_MAX : cap_written,
    ways_none ? {WAYS{1'b1}} : ways_written,
    s_csr_wdata[`BSK_MODE_LOW] & `BSK_MODE_LOW_STORED
  };

  wire ssbf_changed = (mode_written[`BSK_MODE_SSBF_SIZE] != mode_reg[`BSK_MODE_SSBF_SIZE]) ||
      (mode_written[`BSK_MODE_SSBF_HASH] != mode_reg[`BSK_MODE_SSBF_HASH]);

  // Mode register
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= `BSK_MODE_RESET;
    end else if (mode_write) begin
      mode_reg <= mode_written;
    end
  end

  // Sequence the change
  bsk_reconfig u_reconfig (
      .clk               (clk),
      .rst_n             (rst_n),
      .mode_write        (mode_write),
      .pred_flush_written(s_csr_wdata[`BSK_MODE_PRED_FLUSH]),
      .ssbf_changed      (ssbf_changed),
      .mode_requested    (mode_reg),
      .change_busy       (change_busy),
      .change_hold       (mode_change),
      .change_done       (change_done),
      .status_mode       (status_mode),
      .mode_pred_flush   (mode_pred_flush),
      .mode_ssbf_reset   (mode_ssbf_reset)
  );

  // Sticky bus error
  // A new error in the cycle of a clearing write stays set.
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_error_reg <= 1'b0;
    end else if (bus_error) begin
      bus_error_reg <= 1'b1;
    end else if (status_write && s_csr_wdata[`BSK_STATUS_BUS_ERROR]) begin
      bus_error_reg <= 1'b0;
    end
  end

  // Event counters
  bsk_counters u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (counter_write),
      .wr_sel       (counter_select),
      .wr_data      (s_csr_wdata),
      .rd_sel       (counter_select),
      .rd_data      (counter_value),
      .ev_commit_ld (ev_commit_ld),
      .ev_commit_st (ev_commit_st),
      .ev_replay    (ev_replay),
      .ev_reexec    (ev_reexec),
      .ev_mismatch  (ev_mismatch),
      .ev_silent    (ev_silent),
      .ev_pred_miss (ev_pred_miss),
      .ev_ssbf_reset(ev_ssbf_reset),
      .ev_l1_miss   (ev_l1_miss),
      .ev_mode_done (change_done),
      .ev_rbq_valid (ev_rbq_valid),
      .ev_rbq_kind  (ev_rbq_kind),
      .ev_rollback  (ev_rollback),
      .ev_flush_done(ev_flush_done),
      .ev_delay     (ev_delay)
  );

  // Read data
  reg [XLEN-1:0] status_word;
  reg [XLEN-1:0] read_word;

  always @* begin
    status_word = {{(XLEN - MODE_W) {1'b0}}, status_mode};
    status_word[`BSK_STATUS_CHANGE_BUSY] = change_busy;
    status_word[`BSK_STATUS_FLUSH_BUSY] = flush_busy;
    status_word[`BSK_STATUS_BUS_ERROR] = bus_error_reg;
  end

  always @* begin
    if (s_csr_write) begin
      read_word = {XLEN{1'b0}};
    end else if (is_mode) begin
      read_word = {{(XLEN - MODE_W) {1'b0}}, mode_reg};
    end else if (is_status) begin
      read_word = status_word;
    end else if (is_counter) begin
      read_word = counter_value;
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

  assign s_csr_rvalid = rvalid_reg;
  assign s_csr_rdata = rdata_reg;
  assign s_csr_error = error_reg;

  // Mode outputs
  assign mode_ssbd = mode_reg[`BSK_MODE_SSBD];
  assign mode_pred_off = mode_reg[`BSK_MODE_PRED_OFF];
  assign mode_dsc_off = mode_reg[`BSK_MODE_DSC_OFF];
  assign mode_ssbf_size = mode_reg[`BSK_MODE_SSBF_SIZE];
  assign mode_ssbf_hash = mode_reg[`BSK_MODE_SSBF_HASH];
  assign mode_way_en = mode_reg[`BSK_MODE_WAY_EN];
  assign mode_mshr_cap = mode_reg[`BSK_MODE_MSHR_CAP];
  assign m_err_irq = bus_error_reg;

endmodule
