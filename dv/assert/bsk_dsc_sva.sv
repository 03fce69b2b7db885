// Replay controller checker

`include "bsk_defines.vh"

module bsk_dsc_sva (
    input logic clk,
    input logic rst_n,
    input logic disp_fire,
    input logic [`BSK_DISP_SLOTS-1:0] disp_valid,
    input logic [`BSK_DISP_SLOTS*`BSK_OP_W-1:0] disp_op,
    input logic [`BSK_DISP_SLOTS-1:0] disp_silent,
    input logic [`BSK_SSN_W-1:0] ssn_verify,
    input logic [`BSK_SSN_W-1:0] elig_ssn,
    input logic [1:0] push_count,
    input logic [`BSK_LQ_IDX_W+1:0] head_reg,
    input logic [`BSK_LQ_IDX_W+1:0] tail_reg,
    input logic [`BSK_LQ_IDX_W:0] count_reg,
    input logic [1:0] m_lqr_rd_en,
    input logic [2*`BSK_LQ_IDX_W-1:0] m_lqr_rd_idx,
    input logic [1:0] m_rpl_valid
);

  localparam int SSN = `BSK_SSN_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam logic [SSN-1:0] SSN_HALF = {1'b1, {(SSN - 1) {1'b0}}};

  wire [SSN-1:0] elig_ahead = elig_ssn - ssn_verify;
  wire [LQI+1:0] tail_span = tail_reg - head_reg;

  // Count the silent slots that wait for a replay value
  function automatic int replay_slots();
    int count;
    logic [`BSK_OP_W-1:0] op;
    count = 0;
    for (int slot = 0; slot < `BSK_DISP_SLOTS; slot++) begin
      op = disp_op[slot*`BSK_OP_W+:`BSK_OP_W];
      if (disp_valid[slot] && disp_silent[slot] && op != `BSK_OP_STORE && op != `BSK_OP_FENCE &&
          op != `BSK_OP_SFENCE) begin
        count++;
      end
    end
    return count;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Eligibility never passes verification
  a_elig_verified :
  assert property (elig_ahead == '0 || elig_ahead >= SSN_HALF);

  // Every replaying slot finds room in the FIFO
  a_push_limit :
  assert property (disp_fire |-> replay_slots() <= 2);

  // FIFO occupancy
  a_fifo_no_overflow :
  assert property (32'(count_reg) + 32'(push_count) <= `BSK_LQ_N);
  a_fifo_count :
  assert property (tail_span == {1'b0, count_reg});

  // Reads and results
  a_rd_parity0 :
  assert property (m_lqr_rd_en[0] |-> !m_lqr_rd_idx[0]);
  a_rd_parity1 :
  assert property (m_lqr_rd_en[1] |-> m_lqr_rd_idx[LQI]);
  a_lanes_in_order :
  assert property (m_rpl_valid[1] |-> m_rpl_valid[0]);

endmodule

bind bsk_dsc bsk_dsc_sva u_sva (.*);
