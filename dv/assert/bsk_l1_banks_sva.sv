// L1 bank arbiter checker

`include "bsk_defines.vh"

module bsk_l1_banks_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] s_lp_s3_rd_valid,
    input logic [1:0] s_lp_s3_grant,
    input logic [1:0] mark_valid_reg,
    input logic [1:0] mark_strike_reg,
    input logic       load_starved
);

  localparam logic [4:0] MARK_LIFE = 5'd16;

  // Count cycles since the last refused read of each pipe
  // A mark is freed at the end of the 16th cycle after the last refusal of its
  // word. Any refusal of the pipe restarts this count, so the bound is never
  // tighter than the design's own.
  logic [4:0] since_refusal_reg[2];
  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || (s_lp_s3_rd_valid[c] && !s_lp_s3_grant[c])) begin
        since_refusal_reg[c] <= '0;
      end else if (since_refusal_reg[c] != MARK_LIFE) begin
        since_refusal_reg[c] <= since_refusal_reg[c] + 1'b1;
      end
    end
  end

  // Free a mark that no refusal renews
  a_mark_freed_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   since_refusal_reg[0] == MARK_LIFE |-> !mark_valid_reg[0]);
  a_mark_freed_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   since_refusal_reg[1] == MARK_LIFE |-> !mark_valid_reg[1]);

  // Hold fills back only for a live mark
  a_strike_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (mark_strike_reg & ~mark_valid_reg) == 2'b00);
  a_starved_marked :
  assert property (@(posedge clk) disable iff (!rst_n) load_starved |-> (|mark_valid_reg));

endmodule

bind bsk_l1_banks bsk_l1_banks_sva u_sva (.*);
