// Store buffer checker

`include "bsk_defines.vh"

module bsk_sb_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   `BSK_SSN_W-1:0] elig_ssn,
    input logic [   `BSK_SSN_W-1:0] ssn_complete,
    input logic                     m_sbf_rd_en,
    input logic [   `BSK_SSN_W-1:0] m_sbf_rd_ssn,
    input logic [              1:0] m_dr_req_valid,
    input logic [2*`BSK_LINE_W-1:0] m_dr_req_line,
    input logic [2*`BSK_DR_SLOT_W-1:0] m_dr_req_slot,
    input logic [              1:0] m_dr_grant_valid,
    input logic [              1:0] m_dr_wr_valid,
    input logic [2*`BSK_DR_SLOT_W-1:0] m_dr_wr_slot,
    input logic [              1:0] m_dr_wr_ready,
    input logic [2*`BSK_DR_SLOTS-1:0] m_dr_release,
    input logic                     m_uc_valid,
    input logic                     m_uc_ready,
    input logic [    `BSK_PA_W-1:0] m_uc_addr,
    input logic [  `BSK_SIZE_W-1:0] m_uc_size,
    input logic [    `BSK_XLEN-1:0] m_uc_data,
    input logic [              7:0] m_uc_mask,
    input logic                     cmp_valid,
    input logic [   `BSK_SSN_W-1:0] cmp_ssn,
    input logic                     l1_ssn_valid,
    input logic [   `BSK_SSN_W-1:0] l1_ssn,
    input logic                     full,
    input logic                     fill_store,
    input logic [   `BSK_SSN_W-1:0] fill_ssn_reg,
    input logic [      `BSK_SB_W:0] count_reg,
    input logic [      `BSK_SB_W:0] started_reg,
    input logic [      `BSK_SB_W:0] unreleased_reg,
    input logic [`BSK_DR_SLOT_W:0] lane_tail_reg[2],
    input logic [`BSK_DR_SLOT_W:0] lane_head_reg[2],
    input logic [              3:0] words_left_reg[2]
);

  localparam int SSN = `BSK_SSN_W;
  localparam int LINE = `BSK_LINE_W;
  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int SLW = `BSK_DR_SLOT_W;

  function automatic bit younger(logic [SSN-1:0] a, logic [SSN-1:0] b);
    logic [SSN-1:0] diff;
    diff = a - b;
    return diff != '0 && !diff[SSN-1];
  endfunction

  // Occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= `BSK_SB_N);
  a_started_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      unreleased_reg <= started_reg && started_reg <= count_reg);
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count_reg == `BSK_SB_N));

  // Fill reads only eligible stores
  a_read_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) m_sbf_rd_en |-> !younger(
      m_sbf_rd_ssn, elig_ssn
  ));

  // Fill takes no store that ssn_complete has reached
  // The slot of such an SSN is free, so dispatch may have written a younger
  // store there, live or squashed.
  a_fill_not_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fill_store |-> younger(
      fill_ssn_reg, ssn_complete
  ));

  // Completion moves forward and never past eligibility
  a_complete_forward :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> younger(
      cmp_ssn, ssn_complete
  ) && !younger(
      cmp_ssn, elig_ssn
  ));
  a_l1_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) l1_ssn_valid |-> younger(
      l1_ssn, ssn_complete
  ));

  // Lane requests hold until answered, and each lane keeps its slots and its
  // locked words within bounds
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_dr_req_valid[lane] && !m_dr_grant_valid[lane] |=>
        m_dr_grant_valid[lane] || (m_dr_req_valid[lane] && $stable(
        {m_dr_req_line[lane*LINE+:LINE], m_dr_req_slot[lane*SLW+:SLW]}
    )));
    a_slot_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_tail_reg[lane] - lane_head_reg[lane]) <= (SLW + 1)'(SLOTS));
    a_words_bound :
    assert property (@(posedge clk) disable iff (!rst_n) words_left_reg[lane] <= 4'd10);
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_release_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dr_release[lane*SLOTS+slot] |->
          !(m_dr_wr_valid[lane] && m_dr_wr_slot[lane*SLW+:SLW] == SLW'(slot)) ||
          m_dr_wr_ready[lane]);
    end
  end

  a_lines_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dr_req_valid[0] && m_dr_req_valid[1] |->
      m_dr_req_line[0+:LINE] != m_dr_req_line[LINE+:LINE]);

  // Uncached store holds until taken
  a_uc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_uc_valid && !m_uc_ready |=> m_uc_valid && $stable(
      {m_uc_addr, m_uc_size, m_uc_data, m_uc_mask}
  ));

endmodule

bind bsk_sb bsk_sb_sva u_sva (.*);
