// Verify re-execution and rollback request

`include "bsk_defines.vh"

module bsk_verify_rx (
    input wire clk,
    input wire rst_n,

    input wire                     rb_valid,
    input wire [`BSK_LQ_PTR_W-1:0] rb_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr,
    input wire [   `BSK_SSN_W-1:0] rb_ssn,
    input wire [   `BSK_SSN_W-1:0] ssn_complete,

    // Load that failed its stamp check, at the commit point
    input wire                     start,
    input wire [`BSK_LQ_PTR_W-1:0] start_ptr,
    input wire [   `BSK_SSN_W-1:0] start_ssn_older,
    input wire [  `BSK_CKPT_W-1:0] start_ckpt,
    input wire [   `BSK_PCH_W-1:0] start_pc,
    input wire [  `BSK_SIZE_W-1:0] start_size,
    input wire                     start_signed,
    input wire [    `BSK_PA_W-1:0] start_paddr,
    input wire [    `BSK_PA_W-1:0] start_paddr2,
    input wire                     start_split,
    input wire [    `BSK_XLEN-1:0] start_value,
    input wire [   `BSK_SSN_W-1:0] start_stamp_ssn,
    input wire                     start_stamp_store,

    // Fault or refetch request at the commit point
    input wire                     fault,
    input wire [   `BSK_RBQ_W-1:0] fault_kind,
    input wire [  `BSK_CKPT_W-1:0] fault_ckpt,
    input wire [`BSK_LQ_PTR_W-1:0] fault_ptr,
    input wire [   `BSK_SSN_W-1:0] fault_ssn_older,
    input wire [ `BSK_CAUSE_W-1:0] fault_cause,
    input wire [    `BSK_XLEN-1:0] fault_tval,

    // Operation that waits for a store of its own checkpoint
    input wire                     split,
    input wire [  `BSK_CKPT_W-1:0] split_ckpt,
    input wire [`BSK_LQ_PTR_W-1:0] split_ptr,
    input wire [   `BSK_SSN_W-1:0] split_ssn_older,

    // Re-execution, one per load pipe
    output wire [                1:0] m_rx_valid,
    input  wire [                1:0] m_rx_ready,
    output wire [2*`BSK_LQ_IDX_W-1:0] m_rx_lq_idx,
    output wire [  2*`BSK_SIZE_W-1:0] m_rx_size,
    output wire [                1:0] m_rx_signed,
    output wire [    2*`BSK_PA_W-1:0] m_rx_paddr,
    output wire [    2*`BSK_PA_W-1:0] m_rx_paddr2,
    output wire [                1:0] m_rx_split,
    output wire [    2*`BSK_XLEN-1:0] m_rx_value,
    input  wire [                1:0] s_rxr_valid,
    input  wire [2*`BSK_LQ_IDX_W-1:0] s_rxr_lq_idx,
    input  wire [    2*`BSK_RX_W-1:0] s_rxr_status,
    input  wire [  2*`BSK_WAKE_W-1:0] s_rxr_wake,
    input  wire [  2*`BSK_MSHR_W-1:0] s_rxr_mshr,

    // Wake broadcasts
    input wire                   wake_fill_valid,
    input wire [`BSK_MSHR_W-1:0] wake_fill_mshr,
    input wire                   wake_mshr_free,

    // Predictor training
    output wire                  m_train_valid,
    output wire [`BSK_PCH_W-1:0] m_train_pc,
    output wire [`BSK_SSN_W-1:0] m_train_ssn_older,
    output wire [`BSK_SSN_W-1:0] m_train_ssn,

    // Rollback request
    output wire                     m_rbq_valid,
    output wire [   `BSK_RBQ_W-1:0] m_rbq_kind,
    output wire [  `BSK_CKPT_W-1:0] m_rbq_ckpt,
    output wire [`BSK_LQ_PTR_W-1:0] m_rbq_lq_ptr,
    output wire [   `BSK_SSN_W-1:0] m_rbq_ssn,
    output wire [ `BSK_CAUSE_W-1:0] m_rbq_cause,
    output wire [    `BSK_XLEN-1:0] m_rbq_tval,

    // Wait for ssn_complete before the re-execution
    output wire                     waiting,
    output wire [`BSK_LQ_PTR_W-1:0] wait_ptr,
    output wire [   `BSK_SSN_W-1:0] wait_ssn_older,
    output wire [  `BSK_CKPT_W-1:0] wait_ckpt,

    // Status and events
    output wire active,
    output wire commit,
    output wire rx_started,
    output wire mismatch
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer PCH = `BSK_PCH_W;
  localparam integer CKW = `BSK_CKPT_W;
  localparam integer CAW = `BSK_CAUSE_W;
  localparam integer SZW = `BSK_SIZE_W;
  localparam integer RXW = `BSK_RX_W;
  localparam integer WKW = `BSK_WAKE_W;
  localparam integer MSW = `BSK_MSHR_W;

  localparam [2:0] RX_IDLE = 3'd0;
  localparam [2:0] RX_WAIT = 3'd1;
  localparam [2:0] RX_SEND = 3'd2;
  localparam [2:0] RX_RESULT = 3'd3;
  localparam [2:0] RX_SLEEP = 3'd4;

  reg [2:0] state_reg;
  reg [WKW-1:0] wake_reg;
  reg [MSW-1:0] mshr_reg;
  reg [LQP-1:0] ptr_reg;
  reg [SSN-1:0] ssn_older_reg;
  reg [CKW-1:0] ckpt_reg;
  reg [PCH-1:0] pc_reg;
  reg [SZW-1:0] size_reg;
  reg signed_reg;
  reg [PA-1:0] paddr_reg;
  reg [PA-1:0] paddr2_reg;
  reg split_reg;
  reg [XLEN-1:0] value_reg;
  reg [SSN-1:0] stamp_ssn_reg;
  reg stamp_store_reg;

  reg rbq_valid_reg;
  reg [`BSK_RBQ_W-1:0] rbq_kind_reg;
  reg [CKW-1:0] rbq_ckpt_reg;
  reg [LQP-1:0] rbq_lq_ptr_reg;
  reg [SSN-1:0] rbq_ssn_reg;
  reg [CAW-1:0] rbq_cause_reg;
  reg [XLEN-1:0] rbq_tval_reg;

  // a is older than b, modulo 2^SSN
  function automatic ssn_older;
    input [SSN-1:0] a;
    input [SSN-1:0] b;
    reg [SSN-1:0] diff;
    begin
      diff = b - a;
      ssn_older = (diff != {SSN{1'b0}}) && !diff[SSN-1];
    end
  endfunction

  // LQ pointer a is older than b
  function automatic lq_older;
    input [LQP-1:0] a;
    input [LQP-1:0] b;
    reg [LQP-1:0] diff;
    begin
      diff = b - a;
      lq_older = (diff != {LQP{1'b0}}) && (diff <= `BSK_LQ_N);
    end
  endfunction

  // Find out whether a rollback squashes the load
  wire [LQP-1:0] rb_span = rb_old_lq_ptr - rb_lq_ptr;
  wire [LQP-1:0] rb_offset = ptr_reg - rb_lq_ptr;
  wire squashed = rb_valid && (rb_offset < rb_span);

  // Release the request on a rollback to its checkpoint or an older one
  wire rb_releases = rb_valid && !lq_older(
      rbq_lq_ptr_reg, rb_lq_ptr
  ) && !ssn_older(
      rbq_ssn_reg, rb_ssn
  );

  // Decode the pipe answer
  wire parity = ptr_reg[`BSK_LQ_PARITY];
  wire [LQI-1:0] idx = ptr_reg[LQI-1:0];
  wire may_issue = !ssn_older(ssn_complete, ssn_older_reg);
  wire sending = (state_reg == RX_SEND);
  wire taken = sending && m_rx_ready[parity];
  wire result = (state_reg == RX_RESULT) && !squashed && s_rxr_valid[parity] &&
      (s_rxr_lq_idx[parity*LQI+:LQI] == idx);
  wire [RXW-1:0] status = s_rxr_status[parity*RXW+:RXW];
  wire match = result && status == `BSK_RX_MATCH;
  wire differ = result && status == `BSK_RX_MISMATCH;
  wire retry = result && !match && !differ;

  // Wake a RETRY on its fill or a free MSHR
  // The pipe has already turned a fill seen before the result cycle into NOW.
  // Other wake kinds do not occur on the L1-only path and retry at once.
  wire [WKW-1:0] result_wake = s_rxr_wake[parity*WKW+:WKW];
  wire [MSW-1:0] result_mshr = s_rxr_mshr[parity*MSW+:MSW];
  wire result_sleeps = (result_wake == `BSK_WAKE_FILL &&
                        !(wake_fill_valid && wake_fill_mshr == result_mshr)) ||
      result_wake == `BSK_WAKE_MSHR;
  wire sleep_ends = (wake_reg == `BSK_WAKE_FILL) ? (wake_fill_valid && wake_fill_mshr == mshr_reg) :
      wake_mshr_free;

  // Drive the pipe of the load parity
  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_pipe
      assign m_rx_valid[pipe] = sending && (parity == pipe);
      assign m_rx_lq_idx[pipe*LQI+:LQI] = idx;
      assign m_rx_size[pipe*SZW+:SZW] = size_reg;
      assign m_rx_signed[pipe] = signed_reg;
      assign m_rx_paddr[pipe*PA+:PA] = paddr_reg;
      assign m_rx_paddr2[pipe*PA+:PA] = paddr2_reg;
      assign m_rx_split[pipe] = split_reg;
      assign m_rx_value[pipe*XLEN+:XLEN] = value_reg;
    end
  endgenerate

  // Step the re-execution
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= RX_IDLE;
    end else if (squashed) begin
      state_reg <= RX_IDLE;
    end else begin
      case (state_reg)
        RX_IDLE:  if (start) state_reg <= RX_WAIT;
        RX_WAIT:  if (may_issue) state_reg <= RX_SEND;
        RX_SEND:  if (taken) state_reg <= RX_RESULT;
        RX_RESULT: begin
          if (match || differ) begin
            state_reg <= RX_IDLE;
          end else if (retry) begin
            state_reg <= result_sleeps ? RX_SLEEP : RX_WAIT;
          end
        end
        RX_SLEEP: if (sleep_ends) state_reg <= RX_WAIT;
        default:  state_reg <= RX_IDLE;
      endcase
    end
  end

  // Keep the RETRY wake condition
  always @(posedge clk) begin
    if (retry) begin
      wake_reg <= result_wake;
      mshr_reg <= result_mshr;
    end
  end

  // Capture the load
  always @(posedge clk) begin
    if (start && state_reg == RX_IDLE) begin
      ptr_reg         <= start_ptr;
      ssn_older_reg   <= start_ssn_older;
      ckpt_reg        <= start_ckpt;
      pc_reg          <= start_pc;
      size_reg        <= start_size;
      signed_reg      <= start_signed;
      paddr_reg       <= start_paddr;
      paddr2_reg      <= start_paddr2;
      split_reg       <= start_split;
      value_reg       <= start_value;
      stamp_ssn_reg   <= start_stamp_ssn;
      stamp_store_reg <= start_stamp_store;
    end
  end

  // Hold the rollback request
  // A request raised in a rollback cycle belongs to a load before the mark, so it is kept.
  always @(posedge clk) begin
    if (!rst_n) begin
      rbq_valid_reg <= 1'b0;
    end else if (fault || differ || split) begin
      rbq_valid_reg <= 1'b1;
    end else if (rb_releases) begin
      rbq_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (differ) begin
      rbq_kind_reg   <= `BSK_RBQ_MISMATCH;
      rbq_ckpt_reg   <= ckpt_reg;
      rbq_lq_ptr_reg <= ptr_reg;
      rbq_ssn_reg    <= ssn_older_reg;
      rbq_cause_reg  <= {CAW{1'b0}};
      rbq_tval_reg   <= {XLEN{1'b0}};
    end else if (fault) begin
      rbq_kind_reg   <= fault_kind;
      rbq_ckpt_reg   <= fault_ckpt;
      rbq_lq_ptr_reg <= fault_ptr;
      rbq_ssn_reg    <= fault_ssn_older;
      rbq_cause_reg  <= fault_cause;
      rbq_tval_reg   <= fault_tval;
    end else if (split) begin
      rbq_kind_reg   <= `BSK_RBQ_SPLIT;
      rbq_ckpt_reg   <= split_ckpt;
      rbq_lq_ptr_reg <= split_ptr;
      rbq_ssn_reg    <= split_ssn_older;
      rbq_cause_reg  <= {CAW{1'b0}};
      rbq_tval_reg   <= {XLEN{1'b0}};
    end
  end

  // Train on every re-execution whose stamp came from a store entry
  // Floor, alias and event stamps name no store that the load met.
  assign m_train_valid     = (match || differ) && stamp_store_reg;
  assign m_train_pc        = pc_reg;
  assign m_train_ssn       = stamp_ssn_reg;

  // A stamp younger than the load came from a restart and must not train
  assign m_train_ssn_older = ssn_older_reg;

  assign m_rbq_valid       = rbq_valid_reg;
  assign m_rbq_kind        = rbq_kind_reg;
  assign m_rbq_ckpt        = rbq_ckpt_reg;
  assign m_rbq_lq_ptr      = rbq_lq_ptr_reg;
  assign m_rbq_ssn         = rbq_ssn_reg;
  assign m_rbq_cause       = rbq_cause_reg;
  assign m_rbq_tval        = rbq_tval_reg;

  assign waiting           = (state_reg == RX_WAIT) && !may_issue;
  assign wait_ptr          = ptr_reg;
  assign wait_ssn_older    = ssn_older_reg;
  assign wait_ckpt         = ckpt_reg;

  assign active            = (state_reg != RX_IDLE);
  assign commit            = match || differ;
  assign rx_started        = taken;
  assign mismatch          = differ;

endmodule
