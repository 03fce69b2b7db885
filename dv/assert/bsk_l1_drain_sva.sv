// L1 drain lane checker

`include "bsk_defines.vh"

module bsk_l1_drain_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] lane_state_reg  [2],
    input logic       lane1_older_reg,
    input logic [1:0] s_dr_release,
    input logic [1:0] s_dr_grant_valid,
    input logic [1:0] s_dr_grant_error,
    input logic [1:0] lock_valid,
    input logic [1:0] rmw_busy,
    input logic [1:0] s_dr_wr_ready
);

  localparam logic [1:0] LANE_IDLE = 2'd0;
  localparam logic [1:0] LANE_OWN = 2'd3;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire own = lane_state_reg[lane] == LANE_OWN;
    wire other_own = lane_state_reg[1-lane] == LANE_OWN;
    wire other_busy = lane_state_reg[1-lane] != LANE_IDLE;
    wire other_older = (lane == 0) ? lane1_older_reg : !lane1_older_reg;

    // A younger lane takes its grant only once the older lane holds its own
    a_grant_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_dr_grant_valid[lane] && !s_dr_grant_error[lane] && other_busy && other_older |->
        other_own);

    // A grant locks the line, and only a locked lane releases, never with a
    // merged word still to write
    a_grant_locks :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_dr_grant_valid[lane] && !s_dr_grant_error[lane] |-> own && lock_valid[lane]);
    a_release_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_dr_release[lane] |-> own && (!rmw_busy[lane] || s_dr_wr_ready[lane]));
  end

endmodule

bind bsk_l1_drain bsk_l1_drain_sva u_sva (.*);
