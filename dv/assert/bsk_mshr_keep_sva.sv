// MSHR kept entry checker

`include "bsk_defines.vh"

module bsk_mshr_keep_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic [      `BSK_MSHR_W:0] mode_mshr_cap,
    input logic [    `BSK_MSHR_N-1:0] busy_reg,
    input logic [    `BSK_MSHR_N-1:0] wake_reg,
    input logic [    `BSK_MSHR_N-1:0] err_reg,
    input logic [      `BSK_MSHR_W:0] occupied_count_reg,
    input logic [                1:0] miss_valid,
    input logic [  2*`BSK_LINE_W-1:0] miss_line,
    input logic [                1:0] miss_block,
    input logic [                1:0] miss_ack,
    input logic [2*`BSK_LQ_IDX_W-1:0] miss_lq_idx,
    input logic [  `BSK_LQ_IDX_W-1:0] lq_commit_idx,
    input logic                       lane_take,
    input logic                       uc_take,
    input logic                       probe_take,
    input logic                       alloc_a,
    input logic                       alloc_b,
    input logic [    `BSK_LINE_W-1:0] alloc_a_line,
    input logic [    `BSK_LINE_W-1:0] alloc_b_line,
    input logic [                1:0] alloc_a_kind,
    input logic                       m_wake_mshr_free,
    input logic                       keep_valid_reg,
    input logic [    `BSK_LINE_W-1:0] keep_line_reg,
    input logic [  `BSK_LQ_IDX_W-1:0] keep_lq_idx,
    input logic                       keep_expired,
    input logic                       keep_lane,
    input logic                       lane_alloc_valid,
    input logic [    `BSK_LINE_W-1:0] lane_alloc_line,
    input logic [                1:0] miss_kept
);

  localparam int N = `BSK_MSHR_N;
  localparam int LW = `BSK_LINE_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LIMIT = `BSK_MSHR_KEEP_LIMIT;
  localparam logic [1:0] KIND_UNCACHED = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count the entries that can be allocated
  int cap;
  int avail;
  int pair;
  int allocs;
  always_comb begin
    cap   = ((mode_mshr_cap == '0) || (int'(mode_mshr_cap) > N)) ? N : int'(mode_mshr_cap);
    avail = $countones(~(busy_reg | wake_reg));
    if (cap - int'(occupied_count_reg) < avail) avail = cap - int'(occupied_count_reg);
    if (avail < 0) avail = 0;
    pair = $countones(~(busy_reg | wake_reg | err_reg));
    if (pair == 0) pair = $countones(~(busy_reg | wake_reg));
    if (pair > avail) pair = avail;
    allocs = int'(alloc_a) + int'(alloc_b);
  end

  // Name the slots and their ages
  wire [LW-1:0] line_0 = miss_line[0+:LW];
  wire [LW-1:0] line_1 = miss_line[LW+:LW];
  wire [LQI-1:0] idx_0 = miss_lq_idx[0+:LQI];
  wire [LQI-1:0] idx_1 = miss_lq_idx[LQI+:LQI];
  wire [LQI-1:0] age_0 = idx_0 - lq_commit_idx;
  wire [LQI-1:0] age_1 = idx_1 - lq_commit_idx;
  wire [LQI-1:0] age_held = keep_lq_idx - lq_commit_idx;
  wire [1:0] refused = miss_valid & ~miss_block & ~miss_ack;
  wire other_take = lane_take || uc_take || probe_take;
  wire lane_refused = lane_alloc_valid && !lane_take;
  wire line_served = (alloc_a && (alloc_a_kind != KIND_UNCACHED) && (alloc_a_line == keep_line_reg)) ||
      (alloc_b && (alloc_b_line == keep_line_reg));

  // Raise the free level only beyond the kept entry
  // Both entries of one cycle come from one pool, the entries without an
  // error record while there are any, so a second entry counts from that pool.
  a_keep_level :
  assert property (m_wake_mshr_free == (keep_valid_reg ? (pair >= 2) : (avail >= 1)));

  // One entry stays free for the holder's line
  // Drain-lane and uncached requests may take it.
  a_keep_kept :
  assert property (keep_valid_reg && !lane_take && !uc_take && !line_served && (avail > 0) |->
                   (allocs < avail));

  // A miss on the holder's line gets the kept entry
  a_keep_line_0 :
  assert property (keep_valid_reg && (avail > 0) && !other_take && miss_valid[0] &&
                   !miss_block[0] && (line_0 == keep_line_reg) |-> miss_ack[0]);
  a_keep_line_1 :
  assert property (keep_valid_reg && (avail > 0) && !other_take && !(miss_valid[0] &&
                   !miss_block[0]) && miss_valid[1] && !miss_block[1] &&
                   (line_1 == keep_line_reg) |-> miss_ack[1]);

  // A refused requester takes a free entry
  a_keep_taken :
  assert property (!keep_valid_reg && ((refused != 2'b00) || lane_refused) |=> keep_valid_reg);

  // A refused drain lane takes the entry from a load
  a_keep_lane :
  assert property (lane_refused && !(keep_valid_reg && keep_lane) |=> keep_valid_reg && keep_lane &&
                   (keep_line_reg == $past(
      lane_alloc_line
  )));

  // An older refused load takes the reservation over
  a_keep_older_0 :
  assert property (keep_valid_reg && !keep_lane && !lane_refused && refused[0] && (age_0 < age_held) |=> keep_valid_reg &&
                   ((keep_lq_idx - $past(
      lq_commit_idx
  )) <= $past(
      age_0
  )));
  a_keep_older_1 :
  assert property (keep_valid_reg && !keep_lane && !lane_refused && refused[1] && (age_1 < age_held) |=> keep_valid_reg &&
                   ((keep_lq_idx - $past(
      lq_commit_idx
  )) <= $past(
      age_1
  )));

  // Bound the reservation by its free cycles
  // The count restarts when the holder changes or is refused again.
  int held_free;
  logic [LQI-1:0] held_idx_reg;
  logic [LW-1:0] held_line_reg;
  wire holder_refused = keep_lane ? (lane_refused && (lane_alloc_line == keep_line_reg)) :
      ((refused[0] && (idx_0 == keep_lq_idx) && (line_0 == keep_line_reg)) ||
       (refused[1] && (idx_1 == keep_lq_idx) && (line_1 == keep_line_reg)));
  wire new_holder = (held_idx_reg != keep_lq_idx) || (held_line_reg != keep_line_reg);
  always_ff @(posedge clk) begin
    held_idx_reg  <= keep_lq_idx;
    held_line_reg <= keep_line_reg;
    if (!rst_n || !keep_valid_reg) begin
      held_free <= 0;
    end else if (holder_refused) begin
      held_free <= 0;
    end else if (m_wake_mshr_free) begin
      held_free <= (new_holder ? 0 : held_free) + 1;
    end else if (new_holder) begin
      held_free <= 0;
    end
  end
  a_keep_limit :
  assert property (keep_valid_reg && !new_holder |-> held_free < LIMIT);

  // Mark only the load that holds the entry after its S3 cycle
  a_keep_s4_0 :
  assert property (miss_kept[0] |-> keep_valid_reg && (keep_lq_idx == $past(
      idx_0
  )) && (keep_line_reg == $past(
      line_0
  )) && $past(
      refused[0]
  ));
  a_keep_s4_1 :
  assert property (miss_kept[1] |-> keep_valid_reg && (keep_lq_idx == $past(
      idx_1
  )) && (keep_line_reg == $past(
      line_1
  )) && $past(
      refused[1]
  ));
  a_keep_s4_one :
  assert property (miss_kept != 2'b11);

  // Cover the kept-entry cases
  c_keep_kept :
  cover property (keep_valid_reg && (avail == 1) && (refused != 2'b00) && !line_served);
  c_keep_used :
  cover property (keep_valid_reg && (avail == 1) && line_served);
  c_keep_older :
  cover property (keep_valid_reg && ((refused[0] && (age_0 < age_held)) ||
                                     (refused[1] && (age_1 < age_held))));
  c_keep_lane :
  cover property (keep_valid_reg && keep_lane && lane_take);
  c_keep_expired :
  cover property (keep_valid_reg && keep_expired);

endmodule

bind bsk_mshr bsk_mshr_keep_sva u_keep_sva (
    .*,
    .keep_lq_idx (u_keep.keep_lq_idx_reg),
    .keep_expired(u_keep.expired),
    .keep_lane   (u_keep.keep_lane_reg)
);
