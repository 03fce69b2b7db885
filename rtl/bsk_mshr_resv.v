// MSHR reservation

`include "bsk_defines.vh"

module bsk_mshr_resv (
    input wire clk,
    input wire rst_n,

    // Load misses in S3 and their answer
    input wire [                1:0] miss_valid,
    input wire [  2*`BSK_LINE_W-1:0] miss_line,
    input wire [2*`BSK_LQ_IDX_W-1:0] miss_lq_idx,
    input wire [                1:0] miss_block,
    input wire [                1:0] miss_ack,
    input wire [  `BSK_LQ_IDX_W-1:0] lq_commit_idx,

    // Line allocations of this cycle
    input wire                   alloc_a,
    input wire                   alloc_a_uncached,
    input wire [`BSK_LINE_W-1:0] alloc_a_line,
    input wire                   alloc_b,
    input wire [`BSK_LINE_W-1:0] alloc_b_line,
    input wire                   entry_free,

    // Reservation
    output reg                   resv_valid_reg,
    output reg [`BSK_LINE_W-1:0] resv_line_reg
);

  localparam LW = `BSK_LINE_W;
  localparam LQI = `BSK_LQ_IDX_W;
  localparam CW = `BSK_MSHR_RESV_CNT_W;
  localparam integer LIMIT = `BSK_MSHR_RESV_LIMIT;
  localparam [CW-1:0] COUNT_LAST = LIMIT[CW-1:0] - 1'b1;

  reg [LQI-1:0] resv_lq_idx_reg;
  reg [CW-1:0] resv_count_reg;

  // Split the slots
  wire [LW-1:0] line_0 = miss_line[0+:LW];
  wire [LW-1:0] line_1 = miss_line[LW+:LW];
  wire [LQI-1:0] lq_idx_0 = miss_lq_idx[0+:LQI];
  wire [LQI-1:0] lq_idx_1 = miss_lq_idx[LQI+:LQI];

  // Measure ages from the commit point
  wire [LQI-1:0] distance_0 = lq_idx_0 - lq_commit_idx;
  wire [LQI-1:0] distance_1 = lq_idx_1 - lq_commit_idx;
  wire [LQI-1:0] distance_held = resv_lq_idx_reg - lq_commit_idx;

  // Find the refused loads
  wire [1:0] refused = miss_valid & ~miss_block & ~miss_ack;
  wire pick_1 = refused[1] && (!refused[0] || (distance_1 < distance_0));
  wire candidate = |refused;
  wire [LW-1:0] candidate_line = pick_1 ? line_1 : line_0;
  wire [LQI-1:0] candidate_lq_idx = pick_1 ? lq_idx_1 : lq_idx_0;
  wire [LQI-1:0] candidate_distance = pick_1 ? distance_1 : distance_0;

  // End the reservation
  // An entry for the line, allocated or merged into by a load, serves the
  // holder, because the holder merges into it when it comes back.
  wire line_alloc_a = alloc_a && !alloc_a_uncached && (alloc_a_line == resv_line_reg);
  wire line_alloc_b = alloc_b && (alloc_b_line == resv_line_reg);
  wire line_ack_0 = miss_valid[0] && miss_ack[0] && (line_0 == resv_line_reg);
  wire line_ack_1 = miss_valid[1] && miss_ack[1] && (line_1 == resv_line_reg);
  wire served = line_alloc_a || line_alloc_b || line_ack_0 || line_ack_1;
  wire expired = entry_free && (resv_count_reg == COUNT_LAST);
  wire keep = resv_valid_reg && !served && !expired;

  // Restart the count when the holder is refused again
  wire holder_refused = resv_valid_reg && ((refused[0] && (lq_idx_0 == resv_lq_idx_reg)) ||
      (refused[1] && (lq_idx_1 == resv_lq_idx_reg)));

  // Give the reservation to an older refused load
  wire take = candidate && (!keep || (candidate_distance < distance_held));

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_valid_reg <= 1'b0;
      resv_count_reg <= {CW{1'b0}};
    end else begin
      resv_valid_reg <= keep || take;
      if (take || holder_refused) begin
        resv_count_reg <= {CW{1'b0}};
      end else if (keep && entry_free) begin
        resv_count_reg <= resv_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      resv_line_reg   <= candidate_line;
      resv_lq_idx_reg <= candidate_lq_idx;
    end
  end

endmodule
