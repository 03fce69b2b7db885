// MSHR kept entry

`include "bsk_defines.vh"

module bsk_mshr_keep (
    input wire clk,
    input wire rst_n,

    // Load misses in S3 and their answer
    input wire [                1:0] miss_valid,
    input wire [  2*`BSK_LINE_W-1:0] miss_line,
    input wire [2*`BSK_LQ_IDX_W-1:0] miss_lq_idx,
    input wire [                1:0] miss_block,
    input wire [                1:0] miss_ack,
    input wire [  `BSK_LQ_IDX_W-1:0] lq_commit_idx,

    // Drain lane ownership request and its answer
    input wire                   lane_alloc_valid,
    input wire [`BSK_LINE_W-1:0] lane_alloc_line,
    input wire                   lane_take,

    // Line allocations of this cycle
    input wire                   alloc_a,
    input wire                   alloc_a_uncached,
    input wire [`BSK_LINE_W-1:0] alloc_a_line,
    input wire                   alloc_b,
    input wire [`BSK_LINE_W-1:0] alloc_b_line,
    input wire                   entry_free,

    // Kept entry and the S4 loads that hold it
    output reg                   keep_valid_reg,
    output reg [`BSK_LINE_W-1:0] keep_line_reg,
    output reg [            1:0] keep_s4_reg
);

  localparam LW = `BSK_LINE_W;
  localparam LQI = `BSK_LQ_IDX_W;
  localparam CW = `BSK_MSHR_KEEP_CNT_W;
  localparam integer LIMIT = `BSK_MSHR_KEEP_LIMIT;
  localparam [CW-1:0] COUNT_LAST = LIMIT[CW-1:0] - 1'b1;

  reg [LQI-1:0] keep_lq_idx_reg;
  reg keep_lane_reg;
  reg [CW-1:0] keep_count_reg;

  // Split the slots
  wire [LW-1:0] line_0 = miss_line[0+:LW];
  wire [LW-1:0] line_1 = miss_line[LW+:LW];
  wire [LQI-1:0] lq_idx_0 = miss_lq_idx[0+:LQI];
  wire [LQI-1:0] lq_idx_1 = miss_lq_idx[LQI+:LQI];

  // Measure ages from the commit point
  wire [LQI-1:0] distance_0 = lq_idx_0 - lq_commit_idx;
  wire [LQI-1:0] distance_1 = lq_idx_1 - lq_commit_idx;
  wire [LQI-1:0] distance_held = keep_lq_idx_reg - lq_commit_idx;

  // Find the refused loads
  wire [1:0] refused = miss_valid & ~miss_block & ~miss_ack;
  wire pick_1 = refused[1] && (!refused[0] || (distance_1 < distance_0));
  wire candidate = |refused;
  wire [LW-1:0] candidate_line = pick_1 ? line_1 : line_0;
  wire [LQI-1:0] candidate_lq_idx = pick_1 ? lq_idx_1 : lq_idx_0;
  wire [LQI-1:0] candidate_distance = pick_1 ? distance_1 : distance_0;

  // End the kept entry
  // An entry for the line, allocated or merged into by a load, serves the
  // holder, because the holder merges into it when it comes back.
  wire line_alloc_a = alloc_a && !alloc_a_uncached && (alloc_a_line == keep_line_reg);
  wire line_alloc_b = alloc_b && (alloc_b_line == keep_line_reg);
  wire line_ack_0 = miss_valid[0] && miss_ack[0] && (line_0 == keep_line_reg);
  wire line_ack_1 = miss_valid[1] && miss_ack[1] && (line_1 == keep_line_reg);
  wire served = line_alloc_a || line_alloc_b || line_ack_0 || line_ack_1;
  wire expired = entry_free && (keep_count_reg == COUNT_LAST);
  wire keep = keep_valid_reg && !served && !expired;

  // Find the holder refused again
  // A load holder is known by its LQ index and line together. A rollback can
  // put another load at the same index, and that load must not renew the count.
  wire holder_refused_0 = refused[0] && (lq_idx_0 == keep_lq_idx_reg) && (line_0 == keep_line_reg);
  wire holder_refused_1 = refused[1] && (lq_idx_1 == keep_lq_idx_reg) &&
      (line_1 == keep_line_reg) && !holder_refused_0;
  wire [1:0] holder_refused = {holder_refused_1, holder_refused_0} & {2{keep && !keep_lane_reg}};
  wire lane_refused = lane_alloc_valid && !lane_take;
  wire lane_holder_refused = keep && keep_lane_reg && lane_refused &&
      (lane_alloc_line == keep_line_reg);

  // Give the entry to the oldest refused requester
  // A drain lane holds a committed store, which is older than every
  // uncommitted load, so it takes the entry from a load holder.
  wire take_lane = lane_refused && (!keep || !keep_lane_reg);
  wire take = candidate && !take_lane &&
      (!keep || (!keep_lane_reg && (candidate_distance < distance_held)));
  wire [1:0] take_slot = {take && pick_1, take && !pick_1};

  always @(posedge clk) begin
    if (!rst_n) begin
      keep_valid_reg <= 1'b0;
      keep_lane_reg  <= 1'b0;
      keep_count_reg <= {CW{1'b0}};
      keep_s4_reg    <= 2'b00;
    end else begin
      if (take_lane || take) begin
        keep_lane_reg <= take_lane;
      end
      keep_valid_reg <= keep || take || take_lane;
      keep_s4_reg    <= take ? take_slot : (holder_refused & {2{!take_lane}});
      if (take || take_lane || (|holder_refused) || lane_holder_refused) begin
        keep_count_reg <= {CW{1'b0}};
      end else if (keep && entry_free) begin
        keep_count_reg <= keep_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_lane) begin
      keep_line_reg <= lane_alloc_line;
    end else if (take) begin
      keep_line_reg   <= candidate_line;
      keep_lq_idx_reg <= candidate_lq_idx;
    end
  end

endmodule
