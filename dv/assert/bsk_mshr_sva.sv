// MSHR file checker

`include "bsk_defines.vh"

module bsk_mshr_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [  `BSK_MSHR_N-1:0] busy_reg,
    input logic [  `BSK_MSHR_N-1:0] wake_reg,
    input logic [  `BSK_MSHR_N-1:0] uncached_kind,
    input logic [  `BSK_LINE_W-1:0] line_reg          [`BSK_MSHR_N],
    input logic [    `BSK_MSHR_W:0] occupied_count_reg,
    input logic                     fill_take,
    input logic                     fill_valid,
    input logic                     fill_done,
    input logic [  `BSK_MSHR_W-1:0] fill_done_id,
    input logic                     m_creq_valid,
    input logic                     m_creq_ready,
    input logic                     s_uc_valid,
    input logic                     s_uc_ready,
    input logic [  `BSK_MSHR_N-1:0] upgrade_kind,
    input logic [`BSK_L1_WAY_W-1:0] way_reg           [`BSK_MSHR_N],
    input logic [  `BSK_MSHR_W-1:0] fill_id,
    input logic [`BSK_L1_SET_W-1:0] pin_set,
    input logic [ `BSK_L1_WAYS-1:0] pin_ways,
    input logic                     s_cresp_valid,
    input logic [  `BSK_CRSP_W-1:0] s_cresp_op,
    input logic [ `BSK_CL_ID_W-1:0] s_cresp_id,
    input logic                     m_wake_fill_valid,
    input logic [  `BSK_MSHR_W-1:0] m_wake_fill_mshr,
    input logic                     wake_error,
    input logic [  `BSK_MSHR_N-1:0] err_reg,
    input logic [              1:0] phase_reg         [`BSK_MSHR_N],
    input logic                     uc_busy_reg,
    input logic                     creq_valid_reg,
    input logic [ `BSK_CL_ID_W-1:0] m_creq_id,
    input logic [              1:0] last_valid_reg,
    input logic [2*`BSK_MSHR_W-1:0] last_id_reg,
    input logic [              2:0] s3_hit_reg,
    input logic [3*`BSK_MSHR_W-1:0] s3_id_reg
);

  localparam int N = `BSK_MSHR_N;

  // Find two busy entries of one line
  function automatic logic duplicate_line();
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (busy_reg[i] && busy_reg[j] && !uncached_kind[i] && !uncached_kind[j] &&
            line_reg[i] == line_reg[j])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // At most one request per line
  a_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_line());

  // The occupancy count follows the entries
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) occupied_count_reg == ($countones(
      busy_reg | wake_reg
  )));

  // A wake is only pending for a finished entry
  a_wake_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (wake_reg & busy_reg) == '0);

  // The fill engine takes only what is offered
  a_fill_take :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> fill_valid);

  // A request is held until taken
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_creq_valid && !m_creq_ready |=> m_creq_valid);

  // A fill finishes an entry that is still busy
  a_fill_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> busy_reg[fill_done_id]);

  // An uncached store is taken only while none is in flight
  a_one_uncached :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_uc_valid && s_uc_ready |-> !(|(busy_reg & uncached_kind)));

  // Collect pinned ways from the entry flops, as stage 2 once did
  logic [`BSK_L1_SET_W-1:0] stage2_set;
  logic [  `BSK_MSHR_W-1:0] stage2_skip_id;
  always_ff @(posedge clk) begin
    stage2_set <= pin_set;
    stage2_skip_id <= fill_id;
  end

  function automatic logic [`BSK_L1_WAYS-1:0] collect_pins();
    logic [`BSK_L1_WAYS-1:0] ways = '0;
    for (int i = 0; i < N; i++) begin
      if (busy_reg[i] && upgrade_kind[i] && line_reg[i][`BSK_L1_SET_W-1:0] == stage2_set &&
          i != int'(stage2_skip_id))
        ways[way_reg[i]] = 1'b1;
    end
    return ways;
  endfunction

  // The registered pinned ways equal the collection in every cycle
  a_pin_ways :
  assert property (@(posedge clk) disable iff (!rst_n) pin_ways == collect_pins());

  // Note which entries ended in Error
  // An entry ends with either its fill or an Error, and it is not allocated
  // again before its wake, so the flag holds what the wake must carry.
  logic [N-1:0] failed_reg;
  logic [`BSK_MSHR_W-1:0] error_id;
  logic line_error;
  assign error_id = s_cresp_id[`BSK_MSHR_W-1:0];
  assign line_error = s_cresp_valid && s_cresp_op == `BSK_CRSP_ERROR && busy_reg[error_id] &&
      !uncached_kind[error_id];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_reg <= '0;
    end else begin
      if (fill_done) failed_reg[fill_done_id] <= 1'b0;
      if (line_error) failed_reg[error_id] <= 1'b1;
    end
  end

  // A wake carries the error of the entry's last Error response
  a_wake_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_wake_fill_valid |-> wake_error == failed_reg[m_wake_fill_mshr]);
  // Entry phases
  localparam logic [1:0] PHASE_REQ = 2'd0;
  localparam logic [1:0] PHASE_SENT = 2'd1;
  localparam int IW = `BSK_MSHR_W;

  // Find a misplaced uncached entry
  function automatic logic uncached_phase_bad();
    for (int i = 0; i < N; i++) begin
      if (busy_reg[i] && uncached_kind[i] && phase_reg[i] != PHASE_REQ &&
          phase_reg[i] != PHASE_SENT)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // An error record belongs to a finished entry
  a_error_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (err_reg & busy_reg) == '0);

  // One uncached entry, never in a line phase
  a_one_uncached_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      busy_reg & uncached_kind
  ) <= 1 && uc_busy_reg == |(busy_reg & uncached_kind));
  a_uncached_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !uncached_phase_bad());

  // A held request belongs to a sent entry
  a_request_entry :
  assert property (@(posedge clk) disable iff (!rst_n) creq_valid_reg |->
      busy_reg[m_creq_id[IW-1:0]] && phase_reg[m_creq_id[IW-1:0]] == PHASE_SENT);

  // Merge sources name busy line entries
  a_last_alloc_0 :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid_reg[0] |->
      busy_reg[last_id_reg[0+:IW]] && !uncached_kind[last_id_reg[0+:IW]]);
  a_last_alloc_1 :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid_reg[1] |->
      busy_reg[last_id_reg[IW+:IW]] && !uncached_kind[last_id_reg[IW+:IW]]);
  a_s3_hit_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(s3_hit_reg[0] && busy_reg[s3_id_reg[0+:IW]] && uncached_kind[s3_id_reg[0+:IW]]) &&
                   !(s3_hit_reg[1] && busy_reg[s3_id_reg[IW+:IW]] &&
                     uncached_kind[s3_id_reg[IW+:IW]]) &&
                   !(s3_hit_reg[2] && busy_reg[s3_id_reg[2*IW+:IW]] &&
                     uncached_kind[s3_id_reg[2*IW+:IW]]));

endmodule

bind bsk_mshr bsk_mshr_sva u_sva (.*);
