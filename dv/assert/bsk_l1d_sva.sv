// L1 data cache checker

`include "bsk_defines.vh"

module bsk_l1d_sva (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             m_creq_valid,
    input logic                                             m_cwb_valid,
    input logic                                             s_csnp_valid,
    input logic                                             s_csnp_ready,
    input logic                                             m_cwb_ready,
    input logic [                              `BSK_CWB_W-1:0] m_cwb_op,
    input logic                                             m_cwb_beat,
    input logic                                             s_uc_ready,
    input logic                                             s_uc_done_valid,
    input logic                                             m_ev_valid,
    input logic                                             m_wake_fill_valid,
    input logic [                                      1:0] s_lp_s3_rd_valid,
    input logic [                                      1:0] s_lp_s3_grant,
    input logic [                                      1:0] s_lp_s3_miss_valid,
    input logic [                                      1:0] s_lp_s3_miss_ack,
    input logic [                        2*`BSK_MSHR_W-1:0] s_lp_s3_miss_id,
    input logic [                        2*`BSK_LINE_W-1:0] s_lp_s3_miss_line,
    input logic [                                      1:0] s_dr_req_valid,
    input logic [                                      1:0] s_dr_grant_valid,
    input logic [                                      1:0] s_dr_wr_valid,
    input logic [                                      1:0] s_dr_wr_ready,
    input logic [                        2*`BSK_DR_SLOTS-1:0] lock_valid,
    input logic [        2*`BSK_DR_SLOTS*`BSK_L1_SET_W-1:0] lock_set,
    input logic [        2*`BSK_DR_SLOTS*`BSK_L1_WAY_W-1:0] lock_way,
    input logic [`BSK_L1_SETS*`BSK_L1_WAYS*`BSK_MESI_W-1:0] line_state,
    input logic [                                      1:0] bank_wr_grant,
    input logic [                     2*`BSK_L1_BANK_W-1:0] bank_sel,
    input logic                                             wbb_alloc_valid,
    input logic                                             wbb_full
);

  localparam int SW = `BSK_L1_SET_W;
  localparam int WW = `BSK_L1_WAY_W;
  localparam int MW = `BSK_MESI_W;
  localparam int LW = `BSK_LINE_W;
  localparam int IW = `BSK_MSHR_W;

  // Nothing leaves the unit during reset
  always_comb begin
    if (!rst_n) begin
      assert (!(m_creq_valid || m_cwb_valid || s_csnp_ready || s_uc_ready || s_uc_done_valid ||
                m_ev_valid || m_wake_fill_valid || (|s_dr_grant_valid) || (|s_dr_wr_ready) ||
                (|s_lp_s3_grant) || (|s_lp_s3_miss_ack)))
      else $error("bsk_l1d: valid or ready output during reset");
    end
  end

  // Answers only follow their requests
  a_grant_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n) (s_lp_s3_grant & ~s_lp_s3_rd_valid) == 2'b00);
  a_ack_needs_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_lp_s3_miss_ack & ~s_lp_s3_miss_valid) == 2'b00);
  a_ready_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n) (s_dr_wr_ready & ~s_dr_wr_valid) == 2'b00);
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_dr_grant_valid & ~$past(s_dr_req_valid)) == 2'b00);

  // Two misses of one cycle to one line share one MSHR
  a_shared_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (&s_lp_s3_miss_ack) &&
                   (s_lp_s3_miss_line[0+:LW] == s_lp_s3_miss_line[LW+:LW]) |->
                   (s_lp_s3_miss_id[0+:IW] == s_lp_s3_miss_id[IW+:IW]));

  // Both lanes never write one bank in the same cycle
  a_lane_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (&bank_wr_grant) |-> (bank_sel[0+:3] != bank_sel[3+:3]));

  // A victim only goes to a free writeback entry
  a_wbb_room :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_alloc_valid |-> !wbb_full);

  // A locked line stays in M
  genvar slot;
  generate
    for (slot = 0; slot < 2 * `BSK_DR_SLOTS; slot++) begin : g_lock
      wire [MW-1:0] locked_state = line_state[{lock_set[slot*SW+:SW], lock_way[slot*WW+:WW]}*MW+:MW];
      a_locked_modified :
      assert property (@(posedge clk) disable iff (!rst_n)
                       lock_valid[slot] |-> (locked_state == `BSK_MESI_M));
    end
  endgenerate

  // Answer every snoop within its bound
  // Cycles in which the writeback channel holds a beat that is not taken do
  // not count.
  localparam logic [8:0] SNOOP_BOUND = 9'd160;
  logic snoop_open_reg;
  logic [8:0] snoop_age_reg;
  wire snoop_answer = m_cwb_valid && !m_cwb_beat &&
      ((m_cwb_op == `BSK_CWB_SNP_DATA) || (m_cwb_op == `BSK_CWB_SNP_ACK));
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_open_reg <= 1'b0;
      snoop_age_reg  <= '0;
    end else if (s_csnp_valid && s_csnp_ready) begin
      snoop_open_reg <= 1'b1;
      snoop_age_reg  <= '0;
    end else if (snoop_answer) begin
      snoop_open_reg <= 1'b0;
    end else if (snoop_open_reg && !(m_cwb_valid && !m_cwb_ready) && (snoop_age_reg != '1)) begin
      snoop_age_reg <= snoop_age_reg + 1'b1;
    end
  end
  a_snoop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   snoop_open_reg |-> (snoop_age_reg <= SNOOP_BOUND));

endmodule

bind bsk_l1d bsk_l1d_sva u_sva (.*);
