// Load pipe checker

`include "bsk_defines.vh"

module bsk_load_pipe_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_ld_valid,
    input logic                     s_ld_ready,
    input logic                     s_rx_valid,
    input logic                     s_rx_ready,
    input logic                     s_pr_valid,
    input logic                     s_pr_ready,
    input logic                     s_pr_report,
    input logic                     s_sqf_valid,
    input logic                     m_ldr_valid,
    input logic [`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx,
    input logic [   `BSK_RES_W-1:0] m_ldr_status,
    input logic                     m_rxr_valid,
    input logic [`BSK_LQ_IDX_W-1:0] m_rxr_lq_idx,
    input logic                     m_exe_valid,
    input logic [`BSK_LQ_IDX_W-1:0] m_exe_lq_idx,
    input logic [   `BSK_RES_W-1:0] m_exe_status,
    input logic                     m_l1_s3_rd_valid,
    input logic                     m_l1_s3_miss_valid,
    input logic                     m_fw_rd_en,
    input logic                     m_tlb_valid,
    input logic [`BSK_LQ_PTR_W-1:0] lq_head,
    input logic [`BSK_LQ_PTR_W-1:0] lq_tail,
    input logic                     pred_miss,
    input logic                     s1_valid,
    input logic [`BSK_LQ_IDX_W-1:0] s1_lq_idx,
    input logic                     s1_split_first,
    input logic                     s1_squash,
    input logic                     s1_allocated,
    input logic                     s1_result,
    input logic                     out_result,
    input logic                     s2_squash,
    input logic                     s3_squash,
    input logic                     s4_squash,
    input logic                     out_squash,
    input logic                     second_valid_reg,
    input logic                     s2_valid_reg,
    input logic                     s3_valid_reg,
    input logic                     s4_valid_reg,
    input logic                     s4_part2_reg,
    input logic                     hold_valid_reg
);

  // Ready outputs
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_ld_ready && !s_rx_ready);
  a_issue_yields_to_rx :
  assert property (@(posedge clk) disable iff (!rst_n) s_rx_valid |-> !s_ld_ready);
  a_result_yields_to_rx :
  assert property (@(posedge clk) disable iff (!rst_n) s_rx_valid |-> !s_pr_ready);
  a_issue_yields_to_result :
  assert property (@(posedge clk) disable iff (!rst_n) s_pr_valid || s_sqf_valid |-> !s_ld_ready);
  a_second_part_owns_s1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_valid_reg |-> !s_ld_ready && !s_rx_ready);
  a_rx_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !second_valid_reg |-> s_rx_ready);

  // Split bookkeeping
  a_split_second_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_split_first && !s1_squash && s1_allocated |=> second_valid_reg);
  a_hold_matches_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid_reg == (s4_valid_reg && s4_part2_reg));

  // Result timing, four cycles for one part and five for a split
  wire [`BSK_LQ_IDX_W-1:0] result_idx = m_ldr_valid ? m_ldr_lq_idx : m_rxr_lq_idx;
  wire result_valid = m_ldr_valid || m_rxr_valid;
  logic [`BSK_LQ_IDX_W-1:0] idx_delay[1:5];

  always @(posedge clk) begin
    idx_delay[1] <= s1_lq_idx;
    for (int stage = 2; stage <= 5; stage++) idx_delay[stage] <= idx_delay[stage-1];
  end

  a_result_after_four :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !second_valid_reg && !s1_split_first && !s1_squash &&
      (s1_allocated || s1_result) && !(s1_result && !s_pr_report)
      ##1 !s2_squash ##1 !s3_squash ##1 !s4_squash ##1 !out_squash
      |-> result_valid && result_idx == idx_delay[4]);
  a_split_result_after_five :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_split_first && !s1_squash && s1_allocated
      ##1 !s2_squash ##1 !s3_squash ##1 !s4_squash ##1 !s4_squash ##1 !out_squash
      |-> result_valid && result_idx == idx_delay[5]);

  // Results and LQ writes
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_ldr_valid && m_rxr_valid));
  wire exe_load = m_ldr_valid && m_ldr_lq_idx == m_exe_lq_idx && m_ldr_status != `BSK_RES_REPLAY;
  wire exe_rx = m_rxr_valid && m_rxr_lq_idx == m_exe_lq_idx && m_exe_status == `BSK_RES_DATA;
  a_exe_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) m_exe_valid |-> exe_load || exe_rx || out_result);

  // A final result writes the LQ four cycles after it is taken, rollback or not
  a_result_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_result |-> ##4 m_exe_valid && m_exe_lq_idx == idx_delay[4]);
  a_exe_never_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_exe_valid |-> m_exe_status != `BSK_RES_REPLAY);

  // Accesses outside [lq_head, lq_tail)
  function automatic logic allocated(input logic [`BSK_LQ_IDX_W-1:0] idx);
    logic [`BSK_LQ_IDX_W-1:0] distance = idx - lq_head[`BSK_LQ_IDX_W-1:0];
    logic [`BSK_LQ_PTR_W-1:0] used = lq_tail - lq_head;
    return {1'b0, distance} < used;
  endfunction

  a_unallocated_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_allocated && !s1_result |-> !m_tlb_valid ##1 !s2_valid_reg && !second_valid_reg);
  a_exe_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_exe_valid && !out_result |-> allocated(m_exe_lq_idx));

  // Requests
  a_read_or_miss :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_l1_s3_rd_valid && m_l1_s3_miss_valid));
  a_s3_requests_need_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l1_s3_rd_valid || m_l1_s3_miss_valid || pred_miss |-> s3_valid_reg);
  a_forward_read_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fw_rd_en |-> (s_ld_valid && s_ld_ready) || s_sqf_valid);

endmodule

bind bsk_load_pipe bsk_load_pipe_sva u_sva (
    .s1_valid(u_agu.s1_valid),
    .s1_lq_idx(u_agu.s1_lq_idx),
    .s1_split_first(u_agu.s1_split_first),
    .s1_squash(u_agu.s1_squash),
    .s1_allocated(u_agu.s1_allocated),
    .s1_result(u_agu.s1_result),
    .out_result(u_out.out_result_reg),
    .second_valid_reg(u_agu.second_valid_reg),
    .s2_valid_reg(u_agu.s2_valid_reg),
    .s2_squash(u_tag.s2_squash),
    .s3_squash(u_fwd.s3_squash),
    .s4_squash(u_out.s4_squash),
    .out_squash(u_out.out_squash),
    .hold_valid_reg(u_out.hold_valid_reg),
    .*
);
