// L1 control pipe checker

`include "bsk_defines.vh"

module bsk_l1_ctrl_sva (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             victim_ok,
    input logic                                             c2_hit,
    input logic                                             inst_valid,
    input logic [                        `BSK_L1_SET_W-1:0] inst_set,
    input logic [                        `BSK_L1_WAY_W-1:0] inst_way,
    input logic [                        `BSK_L1_SET_W-1:0] tag_wr_set,
    input logic [                        `BSK_L1_WAY_W-1:0] tag_wr_way,
    input logic                                             state_we,
    input logic [                        `BSK_L1_WAY_W-1:0] state_way,
    input logic                                             c2_snoop,
    input logic                                             snoop_ack,
    input logic                                             tag_wr_en,
    input logic [                         `BSK_L1_WAYS-1:0] way_locked,
    input logic [                        `BSK_L1_WAY_W-1:0] victim_way,
    input logic [                        `BSK_L1_SET_W-1:0] c2_set,
    input logic [`BSK_L1_SETS*`BSK_L1_WAYS*`BSK_MESI_W-1:0] line_state,
    input logic [                                      1:0] lane_waiting,
    input logic [                                      1:0] install_grant,
    input logic                                             flush_ok,
    input logic [                        `BSK_L1_WAY_W-1:0] flush_way,
    input logic [                                      4:0] requests,
    input logic                                             c1_valid,
    input logic [                                      2:0] c1_src,
    input logic                                             c2_fill,
    input logic [                          `BSK_MSHR_W-1:0] held_id,
    input logic                                             fill_take,
    input logic [                          `BSK_MSHR_W-1:0] fill_id,
    input logic [                          `BSK_LINE_W-1:0] fill_line,
    input logic [                          `BSK_LINE_W-1:0] c2_line_reg,
    input logic [                         `BSK_L1_WAYS-1:0] pin_ways
);

  localparam int MW = `BSK_MESI_W;

  wire [MW-1:0] install_state = line_state[{inst_set, inst_way}*MW+:MW];
  wire [MW-1:0] tag_way_state = line_state[{tag_wr_set, tag_wr_way}*MW+:MW];

  // A fill never replaces a locked line
  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   victim_ok && !c2_hit |-> !way_locked[victim_way]);

  // A fill installs into the way it emptied
  a_install_empty_way :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inst_valid |-> (install_state == `BSK_MESI_I));

  // Tags change only on an empty way
  a_tag_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_wr_en |-> (tag_way_state == `BSK_MESI_I));

  // The two state write ports never meet on one way
  a_state_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inst_valid && state_we && (inst_set == c2_set) |-> (inst_way != state_way));

  // A snoop is answered only from the control pipe
  a_snoop_ack :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_ack |-> c2_snoop);

  // An install grant goes only to a waiting lane
  a_install_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (install_grant & ~lane_waiting) == 2'b00);

  // A flush never evicts a locked line
  a_flush_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) flush_ok |-> !way_locked[flush_way]);

  // A fill never replaces a way that another upgrade holds
  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   victim_ok && !c2_hit |-> !pin_ways[victim_way]);

  // Hold the fill taken in stage 1
  logic                   taken_valid;
  logic [`BSK_MSHR_W-1:0] taken_id;
  logic [`BSK_LINE_W-1:0] taken_line;
  always_ff @(posedge clk) begin
    taken_valid <= fill_take;
    taken_id <= fill_id;
    taken_line <= fill_line;
  end

  // A fill in stage 2 is the one the MSHR file pinned ways for
  a_pin_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_fill |-> taken_valid && held_id == taken_id && c2_line_reg == taken_line);

  // Every held request gets a control pipe slot within the bound
  localparam int SlotBound = 12;
  int slot_wait[5];
  always_ff @(posedge clk) begin
    for (int k = 0; k < 5; k++) begin
      if (!rst_n || !requests[k] || (c1_valid && c1_src == 3'(k))) slot_wait[k] <= 0;
      else slot_wait[k] <= slot_wait[k] + 1;
    end
  end
  for (genvar k = 0; k < 5; k++) begin : g_slot
    a_slot_bound :
    assert property (@(posedge clk) disable iff (!rst_n) slot_wait[k] < SlotBound);
  end

endmodule

bind bsk_l1_ctrl bsk_l1_ctrl_sva u_sva (.*);
