// DTLB checker

`include "bsk_defines.vh"

module bsk_dtlb_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            2:0] s_lk_hit,
    input logic [            2:0] s_lk_miss,
    input logic [            2:0] s_lk_fault,
    input logic [            2:0] s_lk_chk_fault,
    input logic [            2:0] s_lk_uncached,
    input logic [            2:0] s2_valid_reg,
    input logic [            2:0] s3_valid_reg,
    input logic                   m_walk_valid,
    input logic                   m_walk_ready,
    input logic [ `BSK_VPN_W-1:0] m_walk_vpn,
    input logic [`BSK_ASID_W-1:0] m_walk_asid,
    input logic                   s_walkr_valid,
    input logic [            1:0] s_walkr_fault,
    input logic                   m_wake_tlb,
    input logic [            1:0] walk_state_reg,
    input logic                   reply_install,
    input logic [`BSK_DTLB_N-1:0] victim_reg,
    input logic [`BSK_DTLB_N-1:0] pinned
);

  // One answer per lookup in S2, and check answers only after a translation
  for (genvar port = 0; port < 3; port++) begin : g_port
    a_one_answer :
    assert property (@(posedge clk) disable iff (!rst_n) s2_valid_reg[port] |-> $onehot(
        {s_lk_hit[port], s_lk_miss[port], s_lk_fault[port]}
    ));
    a_no_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        !s2_valid_reg[port] |-> !s_lk_hit[port] && !s_lk_miss[port] && !s_lk_fault[port]);
    a_check_after_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (s_lk_chk_fault[port] || s_lk_uncached[port]) |-> s3_valid_reg[port]);
  end

  // Walk request holds until taken
  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_walk_valid && !m_walk_ready |=> m_walk_valid && $stable(
      {m_walk_vpn, m_walk_asid}
  ));

  // A reply only while a walk is outstanding, and one wake for it
  a_reply_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_walkr_valid |-> walk_state_reg == 2'd2);
  a_wake_follows_reply :
  assert property (@(posedge clk) disable iff (!rst_n) s_walkr_valid |=> m_wake_tlb);
  a_wake_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_wake_tlb |=> !m_wake_tlb);

  // A reserved walker answer installs nothing
  a_reserved_no_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_walkr_valid && s_walkr_fault == `BSK_WALK_RESERVED |-> !reply_install);

  // A pinned translation is never replaced
  a_pin_kept :
  assert property (@(posedge clk) disable iff (!rst_n) reply_install |-> !(|(victim_reg & pinned)));

endmodule

bind bsk_dtlb bsk_dtlb_sva u_sva (.*);
