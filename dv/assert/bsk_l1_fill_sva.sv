// L1 fill engine checker

`include "bsk_defines.vh"

module bsk_l1_fill_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] fill_state_reg,
    input logic       s_fl_valid,
    input logic       s_fl_ready,
    input logic       m_fl_done_valid,
    input logic       flush_pending_reg
);

  // One done per accepted way flush
  a_flush_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) m_fl_done_valid |-> flush_pending_reg);
  a_flush_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_fl_valid && s_fl_ready |=> flush_pending_reg);
  a_flush_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_fl_ready |-> !flush_pending_reg);
  a_flush_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_fl_ready && !m_fl_done_valid);

  // The fill engine stays in its named states
  a_fill_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_state_reg <= 4'd10);

endmodule

bind bsk_l1_fill bsk_l1_fill_sva u_sva (.*);
