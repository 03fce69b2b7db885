// L1 drain lane checker

`include "bsk_defines.vh"

module bsk_l1_drain_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic [                  1:0] lane_state_reg [2],
    input logic [`BSK_DR_SLOT_W-1:0] slot_reg       [2],
    input logic [                  1:0] granting,
    input logic [                  1:0] take_request,
    input logic [  2*`BSK_DR_SLOTS-1:0] s_dr_release,
    input logic [                  1:0] s_dr_grant_valid,
    input logic [                  1:0] s_dr_grant_error,
    input logic [                  1:0] s_dr_wr_valid,
    input logic [2*`BSK_DR_SLOT_W-1:0] s_dr_wr_slot,
    input logic [  2*`BSK_DR_SLOTS-1:0] lock_valid_reg,
    input logic [                  1:0] rmw_busy,
    input logic [                  1:0] s_dr_wr_ready
);

  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int SLW = `BSK_DR_SLOT_W;
  localparam logic [1:0] LANE_IDLE = 2'd0;

  // Number the lookups in the order the lanes take them
  int unsigned lookup_count;
  int unsigned lookup_number[2];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_count <= 0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (take_request[lane]) begin
          lookup_number[lane] <= lookup_count;
          lookup_count <= lookup_count + 1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire other_busy = lane_state_reg[1-lane] != LANE_IDLE;
    wire other_older = lookup_number[1-lane] < lookup_number[lane];
    wire [SLW-1:0] wr_slot = s_dr_wr_slot[lane*SLW+:SLW];

    // A lane takes its grant only once every older lookup has its own
    a_grant_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        granting[lane] |-> !(other_busy && other_older));

    // A grant locks a free slot, and words go only to locked slots
    a_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        granting[lane] |-> !lock_valid_reg[{1'(lane), slot_reg[lane]}]);
    a_grant_locks :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_dr_grant_valid[lane] && !s_dr_grant_error[lane] |->
        lock_valid_reg[{1'(lane), slot_reg[lane]}]);
    a_write_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_dr_wr_valid[lane] |-> lock_valid_reg[{1'(lane), wr_slot}]);

    // Only a locked slot releases, never with a merged word still to write
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_release_locked :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_dr_release[lane*SLOTS+slot] |-> lock_valid_reg[lane*SLOTS+slot] &&
          !(rmw_busy[lane] && wr_slot == SLW'(slot) && !s_dr_wr_ready[lane]));
    end
  end

endmodule

bind bsk_l1_drain bsk_l1_drain_sva u_sva (.*);
