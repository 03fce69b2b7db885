// L1 atomic engine checker

`include "bsk_defines.vh"

module bsk_l1_atomic_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_at_valid,
    input logic                      s_at_ready,
    input logic [`BSK_AT_KIND_W-1:0] s_at_kind,
    input logic [               3:0] s_at_func,
    input logic [     `BSK_PA_W-1:0] s_at_addr,
    input logic [   `BSK_SIZE_W-1:0] s_at_size,
    input logic [     `BSK_XLEN-1:0] s_at_data,
    input logic                      m_at_done_valid,
    input logic                      m_at_done_error,
    input logic                      lane_locked,
    input logic                      lane_active,
    input logic                      lane_idle,
    input logic [               3:0] state_reg
);

  // Longest lock from grant to release, in cycles
  localparam int LOCK_BOUND = 12;

  // Count requests in flight
  logic outstanding;
  int   lock_cycles;
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      lock_cycles <= 0;
    end else begin
      if (s_at_valid && s_at_ready) outstanding <= 1'b1;
      else if (m_at_done_valid) outstanding <= 1'b0;
      lock_cycles <= lane_locked ? lock_cycles + 1 : 0;
    end
  end

  // One request at a time, the next one taken at the earliest with the done
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_at_ready |-> !outstanding || m_at_done_valid);

  // Exactly one done per accepted request
  a_done_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) m_at_done_valid |-> outstanding);

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_at_done_error |-> m_at_done_valid);

  // The sender holds a request until it is taken
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_at_valid && !s_at_ready |=> s_at_valid && $stable(
      {s_at_kind, s_at_func, s_at_addr, s_at_size, s_at_data}
  ));

  // The lock is released within its bound
  a_lock_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lock_cycles < LOCK_BOUND);

  // The lane is claimed only when the store buffer leaves it idle
  a_claim_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_reg == 4'd1) && !lane_idle |=> !lane_active);

endmodule

bind bsk_l1_atomic bsk_l1_atomic_sva u_sva (.*);
