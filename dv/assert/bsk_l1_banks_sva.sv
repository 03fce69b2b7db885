// L1 bank arbiter checker

`include "bsk_defines.vh"

module bsk_l1_banks_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] s_lp_s3_rd_valid,
    input logic [1:0] s_lp_s3_grant,
    input logic [1:0] mark_valid_reg,
    input logic [1:0] mark_strike_reg,
    input logic       load_starved,
    input logic [7:0] strike_limit,
    input logic       drain_first,
    input logic [1:0] bank_wr_req,
    input logic [1:0] bank_rd_req,
    input logic [1:0] bank_wr_grant,
    input logic [1:0] bank_rd_grant,
    input logic [2*`BSK_L1_BANK_W-1:0] bank_sel,
    input logic [1:0] lane_blocked,
    input logic [2*`BSK_L1_BANKS-1:0] load_want
);

  localparam int BANKS = `BSK_L1_BANKS;
  localparam int BKW = `BSK_L1_BANK_W;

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

  // Count the cycles in a row that hold back fills
  int unsigned starved_count;
  always @(posedge clk) begin
    if (!rst_n || !load_starved) starved_count <= 0;
    else starved_count <= starved_count + 1;
  end

  a_strike_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_starved |-> starved_count < int'(strike_limit));

  // Count the cycles in a row that each lane's bank request loses
  // A cycle in which a load asks for the bank of a word behind loads, or in
  // which the other lane holds the bank, starts the count again. Four cycles
  // go to the fills already taken and one to a snoop read.
  localparam int DRAIN_LOST_MAX = 5;
  int unsigned lost_count[2];
  logic [1:0] lost_now;
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      automatic int bank = int'(bank_sel[lane*BKW+:BKW]);
      automatic logic load_asks = load_want[bank] || load_want[BANKS+bank];
      lost_now[lane] = (bank_wr_req[lane] || bank_rd_req[lane]) &&
          !(bank_wr_grant[lane] || bank_rd_grant[lane]) &&
          (drain_first || !load_asks) && !lane_blocked[lane];
    end
  end

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!rst_n || !lost_now[lane]) lost_count[lane] <= 0;
      else lost_count[lane] <= lost_count[lane] + 1;
    end
  end

  a_drain_word_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(lost_now[0] && lost_count[0] >= DRAIN_LOST_MAX) &&
                   !(lost_now[1] && lost_count[1] >= DRAIN_LOST_MAX));

endmodule

bind bsk_l1_banks bsk_l1_banks_sva u_sva (
    .strike_limit(8'(STRIKE_LIMIT)),
    .*
);
