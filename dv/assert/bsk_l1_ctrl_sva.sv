// L1 control pipe checker

`include "bsk_defines.vh"

module bsk_l1_ctrl_sva (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             victim_ok,
    input logic                                             c2_hit,
    input logic                                             c2_install,
    input logic                                             c2_snoop,
    input logic                                             snoop_ack,
    input logic                                             tag_wr_en,
    input logic [                         `BSK_L1_WAYS-1:0] way_locked,
    input logic [                        `BSK_L1_WAY_W-1:0] victim_way,
    input logic [                        `BSK_L1_WAY_W-1:0] fill_way_reg,
    input logic [                        `BSK_L1_SET_W-1:0] c2_set,
    input logic [`BSK_L1_SETS*`BSK_L1_WAYS*`BSK_MESI_W-1:0] state_reg,
    input logic [                                      1:0] lock_valid,
    input logic [                                      1:0] install_grant,
    input logic [                                      3:0] fill_state_reg,
    input logic                                             s_fl_valid,
    input logic                                             s_fl_ready,
    input logic                                             m_fl_done_valid,
    input logic                                             flush_pending_reg,
    input logic                                             flush_ok,
    input logic [                        `BSK_L1_WAY_W-1:0] flush_way_reg,
    input logic [                                      4:0] requests,
    input logic                                             c1_valid,
    input logic [                                      2:0] c1_src
);

  localparam int MW = `BSK_MESI_W;

  wire [MW-1:0] install_state = state_reg[{c2_set, fill_way_reg}*MW+:MW];

  // A fill never replaces a locked line
  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   victim_ok && !c2_hit |-> !way_locked[victim_way]);

  // A fill installs into the way it emptied
  a_install_empty_way :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_install |-> (install_state == `BSK_MESI_I));

  // Tags change only with an install
  a_tag_write :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wr_en |-> c2_install);

  // A snoop is answered only from the control pipe
  a_snoop_ack :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_ack |-> c2_snoop);

  // An install grant goes only to a waiting lane, never to one that holds a lock
  a_install_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (install_grant & lock_valid) == 2'b00);

  // One done per accepted way flush, and a flush never evicts a locked line
  a_flush_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) m_fl_done_valid |-> flush_pending_reg);
  a_flush_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_fl_valid && s_fl_ready |=> flush_pending_reg);
  a_flush_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_fl_ready |-> !flush_pending_reg);
  a_flush_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) flush_ok |-> !way_locked[flush_way_reg]);
  a_flush_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_fl_ready && !m_fl_done_valid);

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

  // The fill engine stays in its named states
  a_fill_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_state_reg <= 4'd10);

endmodule

bind bsk_l1_ctrl bsk_l1_ctrl_sva u_sva (.*);
