// Store queue checker

`include "bsk_defines.vh"

module bsk_sq_sva (
    input logic clk,
    input logic rst_n,
    input logic disp_fire,
    input logic [`BSK_DISP_SLOTS-1:0] disp_sq_alloc,
    input logic s_sta_wr_valid,
    input logic [`BSK_SSN_W-1:0] s_sta_wr_ssn,
    input logic s_std_wr_valid,
    input logic [`BSK_SSN_W-1:0] s_std_wr_ssn,
    input logic [`BSK_SQ_IDX_W-1:0] sta_slot,
    input logic [`BSK_SQ_IDX_W-1:0] std_slot,
    input logic [`BSK_SSN_W-1:0] slot_ssn_reg[`BSK_SQ_N],
    input logic [`BSK_SQ_N-1:0] addr_valid_reg,
    input logic [`BSK_SQ_N-1:0] data_valid_reg,
    input logic [1:0] m_wake_st_valid,
    input logic [2*`BSK_SSN_W-1:0] m_wake_st_ssn
);

  localparam int SSN = `BSK_SSN_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One SQ operation per group
  a_one_alloc :
  assert property (disp_fire |-> $countones(disp_sq_alloc) <= 1);

  // Writes go to the slot's own SSN, once per half
  a_sta_owner :
  assert property (s_sta_wr_valid |-> slot_ssn_reg[sta_slot] == s_sta_wr_ssn);
  a_std_owner :
  assert property (s_std_wr_valid |-> slot_ssn_reg[std_slot] == s_std_wr_ssn);
  a_sta_once :
  assert property (s_sta_wr_valid |-> !addr_valid_reg[sta_slot]);
  a_std_once :
  assert property (s_std_wr_valid |-> !data_valid_reg[std_slot]);

  // Two wake lanes never carry one SSN
  a_wake_distinct :
  assert property (&m_wake_st_valid |-> m_wake_st_ssn[0+:SSN] != m_wake_st_ssn[SSN+:SSN]);

endmodule

bind bsk_sq bsk_sq_sva u_sva (.*);
