// L1 fill engine checker

`include "bsk_defines.vh"

module bsk_l1_fill_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                     2:0] flush_state_reg,
    input logic                            v_valid_reg,
    input logic                            w_valid_reg,
    input logic                            i_valid_reg,
    input logic                            w_line_op_reg,
    input logic                            snoop_read,
    input logic                            flush_req,
    input logic                            s_fl_valid,
    input logic                            s_fl_ready,
    input logic                            m_fl_done_valid,
    input logic                            flush_pending_reg,
    input logic [                     7:0] i_taken_reg,
    input logic                            i_dirty_reg,
    input logic                            skip_take_reg,
    input logic                            fill_take,
    input logic                            load_blocked,
    input logic                            w_bank_op,
    input logic                            i_bank_op,
    input logic                            flush_read,
    input logic [                     7:0] maint_banks,
    input logic [  `BSK_L1_WORD_IDX_W-1:0] i_addr,
    // Only copy 0 of the maintenance port is checked
    // verilator lint_off UNUSEDSIGNAL
    input logic [                     1:0] maint_write,
    input logic [                     1:0] maint_valid,
    input logic [2*`BSK_L1_WORD_IDX_W-1:0] maint_addr
    // verilator lint_on UNUSEDSIGNAL
);

  // One done per accepted way flush
  a_flush_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) m_fl_done_valid |-> flush_pending_reg);
  a_flush_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_fl_valid && s_fl_ready |=> flush_pending_reg);
  a_flush_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_fl_ready |-> !flush_pending_reg);
  // Skip the first edge of a reset, which samples power-up values
  /* verilator lint_off PROCASSINIT */
  logic in_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) in_reset_reg <= !rst_n;

  a_flush_reset_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_reg |-> !s_fl_ready && !m_fl_done_valid);

  // The way flush stays in its named states
  a_flush_state :
  assert property (@(posedge clk) disable iff (!rst_n) flush_state_reg <= 3'd4);

  // A flush pass never overtakes a fill in the pipeline
  a_flush_after_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flush_req |-> !(v_valid_reg || w_valid_reg || i_valid_reg));

  // A snoop read of copy 1 never meets the write stage of a fill
  a_snoop_read_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   snoop_read |-> !(w_valid_reg && w_line_op_reg));

  // Banks given up in the write stage are written only by the install of a clean victim
  a_taken_install :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|i_taken_reg) |-> i_valid_reg && !i_dirty_reg);

  // Deferred copy 0 write
  // Nothing else may own copy 0 in the install stage while banks are still
  // owed from the write stage, because the owed banks are not retried and copy
  // 0 would keep the victim's words.
  a_taken_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|i_taken_reg) |-> !w_bank_op && !i_bank_op && !flush_read);
  a_taken_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|i_taken_reg) |-> maint_valid[0] && maint_write[0] &&
                   (maint_banks == i_taken_reg) &&
                   (maint_addr[`BSK_L1_WORD_IDX_W-1:0] == i_addr));

  // Take skip after a refused load
  // The first cycle after the refusal without a fill in control-pipe stage 2
  // takes no fill. The control pipe never picks the fill engine twice in a
  // row, so that cycle is one or two cycles after the refusal.
  a_skip_no_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_blocked ##1 !v_valid_reg |-> !fill_take);
  a_skip_no_take_late :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_blocked ##1 v_valid_reg |=> !v_valid_reg && !fill_take);

  // Skip only one take opportunity per refusal
  a_skip_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !load_blocked ##1 !load_blocked |=> !skip_take_reg);

endmodule

bind bsk_l1_fill bsk_l1_fill_sva u_sva (.*);
