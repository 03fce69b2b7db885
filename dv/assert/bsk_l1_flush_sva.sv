// Flush walker checker

`include "bsk_defines.vh"

module bsk_l1_flush_sva (
    input logic clk,
    input logic rst_n,
    input logic [`BSK_L1_WAYS-1:0] mode_way_en,
    input logic m_fl_valid,
    input logic m_fl_ready,
    input logic [`BSK_L1_SET_W-1:0] m_fl_set,
    input logic [`BSK_L1_WAY_W-1:0] m_fl_way,
    input logic busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A request stays until taken, with its payload
  a_request_held :
  assert property (m_fl_valid && !m_fl_ready |=> m_fl_valid && $stable(m_fl_set) && $stable(m_fl_way));

  // Busy covers every request and every newly disabled way
  a_busy_with_request :
  assert property (m_fl_valid |-> busy);
  a_busy_on_disable :
  assert property (($past(mode_way_en) & ~mode_way_en) != '0 |-> busy);

endmodule

bind bsk_l1_flush bsk_l1_flush_sva u_sva (.*);
