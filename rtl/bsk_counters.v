// Event counters

`include "bsk_defines.vh"

module bsk_counters (
    input wire clk,
    input wire rst_n,

    // Counter write and read
    input  wire                      wr_valid,
    input  wire [`BSK_CNT_SEL_W-1:0] wr_sel,
    input  wire [     `BSK_XLEN-1:0] wr_data,
    input  wire [`BSK_CNT_SEL_W-1:0] rd_sel,
    output wire [     `BSK_XLEN-1:0] rd_data,

    // Events
    input wire [           1:0] ev_commit_ld,
    input wire                  ev_commit_st,
    input wire [           1:0] ev_replay,
    input wire                  ev_reexec,
    input wire                  ev_mismatch,
    input wire [           1:0] ev_silent,
    input wire [           1:0] ev_pred_miss,
    input wire                  ev_ssbf_reset,
    input wire [           1:0] ev_l1_miss,
    input wire                  ev_mode_done,
    input wire                  ev_rbq_valid,
    input wire [`BSK_RBQ_W-1:0] ev_rbq_kind,
    input wire                  ev_rollback,
    input wire                  ev_flush_done,
    input wire [           1:0] ev_delay
);

  localparam integer XLEN = `BSK_XLEN;
  localparam integer CNT_N = `BSK_CNT_N + 1;

  // Find a newly raised rollback request
  reg rbq_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rbq_valid_reg <= 1'b0;
    end else begin
      rbq_valid_reg <= ev_rbq_valid;
    end
  end

  wire rbq_raised = ev_rbq_valid && !rbq_valid_reg;

  // Count events
  reg [1:0] increment[0:CNT_N-1];

  always @* begin
    increment[`BSK_CNT_LOAD] = ev_commit_ld;
    increment[`BSK_CNT_RPLY] = {1'b0, ev_replay[0]} + {1'b0, ev_replay[1]};
    increment[`BSK_CNT_REXE] = {1'b0, ev_reexec};
    increment[`BSK_CNT_MISM] = {1'b0, ev_mismatch};
    increment[`BSK_CNT_SLNT] = ev_silent;
    increment[`BSK_CNT_PMIS] = {1'b0, ev_pred_miss[0]} + {1'b0, ev_pred_miss[1]};
    increment[`BSK_CNT_SPLT] = {1'b0, rbq_raised && (ev_rbq_kind == `BSK_RBQ_SPLIT)};
    increment[`BSK_CNT_SRST] = {1'b0, ev_ssbf_reset};
    increment[`BSK_CNT_MISS] = ev_l1_miss;
    increment[`BSK_CNT_MODE] = {1'b0, ev_mode_done};
    increment[`BSK_CNT_STOR] = {1'b0, ev_commit_st};
    increment[`BSK_CNT_RMIS] = {1'b0, rbq_raised && (ev_rbq_kind == `BSK_RBQ_MISMATCH)};
    increment[`BSK_CNT_RFLT] = {1'b0, rbq_raised && (ev_rbq_kind == `BSK_RBQ_FAULT)};
    increment[`BSK_CNT_RREF] = {1'b0, rbq_raised && (ev_rbq_kind == `BSK_RBQ_REFETCH)};
    increment[`BSK_CNT_ROLL] = {1'b0, ev_rollback};
    increment[`BSK_CNT_FLSH] = {1'b0, ev_flush_done};
    increment[`BSK_CNT_DLAY] = {1'b0, ev_delay[0]} + {1'b0, ev_delay[1]};
  end

  // Counters
  // A write sets the counter and drops the events of its cycle.
  reg [XLEN-1:0] counter_reg[0:CNT_N-1];
  integer counter;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (counter = 0; counter < CNT_N; counter = counter + 1) begin
        counter_reg[counter] <= {XLEN{1'b0}};
      end
    end else begin
      for (counter = 0; counter < CNT_N; counter = counter + 1) begin
        if (wr_valid && (wr_sel == counter[`BSK_CNT_SEL_W-1:0])) begin
          counter_reg[counter] <= wr_data;
        end else begin
          counter_reg[counter] <= counter_reg[counter] + {{(XLEN - 2) {1'b0}}, increment[counter]};
        end
      end
    end
  end

  assign rd_data = counter_reg[rd_sel];

endmodule
