// Store pipe checker

`include "bsk_defines.vh"

module bsk_store_pipe_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       s_sta_valid,
    input logic       s_sta_ready,
    input logic       s_std_ready,
    input logic       m_tlb_valid,
    input logic       m_pf_s3_valid,
    input logic       s3_valid_reg,
    input logic       second_valid_reg,
    input logic [1:0] hold_valid_reg,
    input logic       retry_take,
    input logic       s2_to_hold,
    input logic       s1_valid,
    input logic       s1_split_first,
    input logic       s1_squash,
    input logic       s1_killed,
    input logic       issue_take,
    input logic       issue_dispatched,
    input logic       rb_valid,
    input logic [`BSK_SSN_W-1:0] ssn_dispatch,
    input logic       m_sta_wr_valid,
    input logic [`BSK_SSN_W-1:0] m_sta_wr_ssn,
    input logic       m_std_wr_valid,
    input logic [`BSK_SSN_W-1:0] m_std_wr_ssn
);

  localparam int SSN = `BSK_SSN_W;

  // Distance of an SSN past the last dispatched one
  function automatic logic ahead_of_dispatch(input logic [SSN-1:0] ssn,
                                             input logic [SSN-1:0] last);
    logic [SSN-1:0] ahead;
    ahead = ssn - last;
    return ahead != '0 && !ahead[SSN-1];
  endfunction


  // Ready outputs
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_sta_ready && !s_std_ready);
  a_data_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_std_ready);
  a_address_held_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_valid_reg || hold_valid_reg != 2'b00 |-> !s_sta_ready);

  // Held stores
  a_hold_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) s2_to_hold |-> hold_valid_reg != 2'b11);
  a_retry_from_hold :
  assert property (@(posedge clk) disable iff (!rst_n) retry_take |-> hold_valid_reg != 2'b00);
  a_second_part_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_split_first && !s1_squash |=> second_valid_reg);
  a_issue_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sta_valid && s_sta_ready |-> !second_valid_reg && !retry_take);

  // Requests
  a_lookup_per_part :
  assert property (@(posedge clk) disable iff (!rst_n) m_tlb_valid == s1_valid);
  a_hint_needs_access :
  assert property (@(posedge clk) disable iff (!rst_n) m_pf_s3_valid |-> s3_valid_reg);
  a_undispatched_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_take && !issue_dispatched |-> !s1_valid);
  // SQ writes only for dispatched stores
  // A write of a store that is not dispatched would land in the slot of the store that is
  // dispatched there next, so both halves are checked against the dispatch point.
  a_sta_write_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sta_wr_valid && !rb_valid |-> !ahead_of_dispatch(m_sta_wr_ssn, ssn_dispatch));
  a_std_write_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_std_wr_valid && !rb_valid |-> !ahead_of_dispatch(m_std_wr_ssn, ssn_dispatch));

  a_kill_only_second :
  assert property (@(posedge clk) disable iff (!rst_n) s1_killed |-> second_valid_reg);

endmodule

bind bsk_store_pipe bsk_store_pipe_sva u_sva (.*);
