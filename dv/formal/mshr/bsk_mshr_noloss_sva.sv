// MSHR no-loss checker

`include "bsk_defines.vh"

module bsk_mshr_noloss_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              1:0] miss_ack,
    input logic [2*`BSK_MSHR_W-1:0] miss_id,
    input logic                     lane_alloc_ack,
    input logic [  `BSK_MSHR_W-1:0] lane_alloc_id,
    input logic                     fill_valid,
    input logic [  `BSK_MSHR_W-1:0] fill_id,
    input logic                     fill_take,
    input logic                     fill_done,
    input logic [  `BSK_MSHR_W-1:0] fill_done_id,
    input logic                     s_uc_done_valid,
    input logic                     s_uc_done_error,
    input logic                     m_ucl_done_valid,
    input logic                     m_ucl_done_error,
    input logic                     m_creq_valid,
    input logic                     m_creq_ready,
    input logic [  `BSK_CREQ_W-1:0] m_creq_op,
    input logic [ `BSK_CL_ID_W-1:0] m_creq_id,
    input logic                     s_cresp_valid,
    input logic [  `BSK_CRSP_W-1:0] s_cresp_op,
    input logic [ `BSK_CL_ID_W-1:0] s_cresp_id,
    input logic                     s_cresp_beat,
    input logic                     m_wake_fill_valid,
    input logic [  `BSK_MSHR_W-1:0] m_wake_fill_mshr,
    input logic                     wake_error,
    input logic [  `BSK_MSHR_N-1:0] busy_reg,
    input logic [  `BSK_MSHR_N-1:0] wake_reg,
    input logic [  `BSK_MSHR_N-1:0] err_reg,
    input logic [  `BSK_MSHR_N-1:0] wake_error_reg,
    input logic [  `BSK_MSHR_N-1:0] uncached_kind,
    input logic [              1:0] phase_reg        [`BSK_MSHR_N],
    input logic                     creq_valid_reg
);

  localparam int IW = `BSK_MSHR_W;
  localparam int N = `BSK_MSHR_N;

  localparam logic [2:0] MSHR_FREE = 3'd0;
  localparam logic [2:0] MSHR_ALLOCATED = 3'd1;
  localparam logic [2:0] MSHR_SENT = 3'd2;
  localparam logic [2:0] MSHR_ANSWERED = 3'd3;
  localparam logic [2:0] MSHR_FILLED = 3'd4;
  localparam logic [2:0] MSHR_FAILED = 3'd5;
  localparam logic [2:0] MSHR_UNCACHED = 3'd6;

  // Decode boundary events
  wire request = m_creq_valid && m_creq_ready;
  wire [IW-1:0] request_id = m_creq_id[IW-1:0];
  wire request_uncached = m_creq_op == `BSK_CREQ_WRITE_NOSNOOP ||
      m_creq_op == `BSK_CREQ_READ_NOSNOOP;
  wire answer = s_cresp_valid && (s_cresp_op != `BSK_CRSP_DATA || s_cresp_beat) &&
      s_cresp_op != `BSK_CRSP_WB_ACK;
  wire [IW-1:0] answer_id = s_cresp_id[IW-1:0];
  wire answer_error = s_cresp_op == `BSK_CRSP_ERROR;

  // Track every MSHR
  logic [2:0] state_reg[N];
  logic [N-1:0] uc_read_reg;
  logic uc_answer_reg;
  logic ucl_answer_reg;
  logic uc_error_reg;
  wire uc_answer = answer && state_reg[answer_id] == MSHR_UNCACHED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < N; id++) state_reg[id] <= MSHR_FREE;
      uc_answer_reg <= 1'b0;
      ucl_answer_reg <= 1'b0;
      uc_error_reg  <= 1'b0;
    end else begin
      uc_answer_reg <= uc_answer && !uc_read_reg[answer_id];
      ucl_answer_reg <= uc_answer && uc_read_reg[answer_id];
      uc_error_reg  <= answer_error;
      if (request) uc_read_reg[request_id] <= m_creq_op == `BSK_CREQ_READ_NOSNOOP;
      for (int id = 0; id < N; id++) begin
        case (state_reg[id])
          MSHR_FREE: begin
            if (request && request_id == IW'(id)) begin
              state_reg[id] <= request_uncached ? MSHR_UNCACHED : MSHR_SENT;
            end else if ((miss_ack[0] && miss_id[0+:IW] == IW'(id)) ||
                         (miss_ack[1] && miss_id[IW+:IW] == IW'(id)) ||
                         (lane_alloc_ack && lane_alloc_id == IW'(id))) begin
              state_reg[id] <= MSHR_ALLOCATED;
            end
          end
          MSHR_ALLOCATED: if (request && request_id == IW'(id)) state_reg[id] <= MSHR_SENT;
          MSHR_SENT: begin
            if (answer && answer_id == IW'(id)) begin
              state_reg[id] <= answer_error ? MSHR_FAILED : MSHR_ANSWERED;
            end
          end
          MSHR_ANSWERED:  if (fill_done && fill_done_id == IW'(id)) state_reg[id] <= MSHR_FILLED;
          MSHR_UNCACHED:  if (answer && answer_id == IW'(id)) state_reg[id] <= MSHR_FREE;
          default: begin
            if (m_wake_fill_valid && m_wake_fill_mshr == IW'(id)) state_reg[id] <= MSHR_FREE;
          end
        endcase
      end
    end
  end

  // Send one request per allocation
  a_request_once :
  assert property (@(posedge clk) disable iff (!rst_n) request |->
      state_reg[request_id] == MSHR_FREE || state_reg[request_id] == MSHR_ALLOCATED);

  // Accept answers only to requests in flight
  a_answer_sent :
  assert property (@(posedge clk) disable iff (!rst_n) answer |->
      state_reg[answer_id] == MSHR_SENT || state_reg[answer_id] == MSHR_UNCACHED);

  // Fill only answered lines
  a_fill_answered :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && fill_take |->
      state_reg[fill_id] == MSHR_ANSWERED);
  a_fill_done_answered :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |->
      state_reg[fill_done_id] == MSHR_ANSWERED);

  // Wake only after the fill or the error, with the error flag
  a_wake_filled :
  assert property (@(posedge clk) disable iff (!rst_n) m_wake_fill_valid |->
      (state_reg[m_wake_fill_mshr] == MSHR_FILLED && !wake_error) ||
      (state_reg[m_wake_fill_mshr] == MSHR_FAILED && wake_error));

  // Never make a load wait on an uncached write
  a_ack_line_0 :
  assert property (@(posedge clk) disable iff (!rst_n) miss_ack[0] |->
      state_reg[miss_id[0+:IW]] != MSHR_UNCACHED);
  a_ack_line_1 :
  assert property (@(posedge clk) disable iff (!rst_n) miss_ack[1] |->
      state_reg[miss_id[IW+:IW]] != MSHR_UNCACHED);

  // Report every uncached answer once, the cycle after, on the port of its kind
  a_uc_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_uc_done_valid == uc_answer_reg);
  a_uc_error :
  assert property (@(posedge clk) disable iff (!rst_n) s_uc_done_valid |->
      s_uc_done_error == uc_error_reg);
  a_ucl_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_ucl_done_valid == ucl_answer_reg);
  a_ucl_error :
  assert property (@(posedge clk) disable iff (!rst_n) m_ucl_done_valid |->
      m_ucl_done_error == uc_error_reg);

  // Match each tracked state with the flops
  // A failed entry keeps its error in wake_error_reg until the wake. Its
  // err_reg is cleared when the same line is requested again before then.
  localparam logic [1:0] PHASE_REQ = 2'd0;
  localparam logic [1:0] PHASE_SENT = 2'd1;
  localparam logic [1:0] PHASE_RESP = 2'd2;
  localparam logic [1:0] PHASE_FILL = 2'd3;

  function automatic logic entry_matches(logic [IW-1:0] id);
    logic held;
    logic waiting;
    held = creq_valid_reg && m_creq_id[IW-1:0] == id;
    waiting = (phase_reg[id] == PHASE_REQ && !held) || (phase_reg[id] == PHASE_SENT && held);
    case (state_reg[id])
      MSHR_FREE: return !wake_reg[id] && (!busy_reg[id] || waiting);
      MSHR_ALLOCATED: return busy_reg[id] && !uncached_kind[id] && waiting;
      MSHR_SENT: return busy_reg[id] && !uncached_kind[id] && phase_reg[id] == PHASE_SENT && !held;
      MSHR_ANSWERED:
      return busy_reg[id] && !uncached_kind[id] &&
          (phase_reg[id] == PHASE_RESP || phase_reg[id] == PHASE_FILL);
      MSHR_FILLED: return wake_reg[id] && !err_reg[id] && !wake_error_reg[id];
      MSHR_FAILED: return wake_reg[id] && wake_error_reg[id];
      MSHR_UNCACHED:
      return busy_reg[id] && uncached_kind[id] && phase_reg[id] == PHASE_SENT && !held;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic entries_match();
    for (int id = 0; id < N; id++) begin
      if (!entry_matches(IW'(id))) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_state_entries :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> entries_match());

endmodule

bind bsk_mshr bsk_mshr_noloss_sva u_mshr_noloss_sva (.*);
