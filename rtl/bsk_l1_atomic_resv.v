// L1 load reservation

`include "bsk_defines.vh"

module bsk_l1_atomic_resv (
    input wire clk,
    input wire rst_n,

    // Set and clear from the core
    input wire                   s_resv_set,
    input wire [`BSK_LINE_W-1:0] s_resv_line,
    input wire                   s_resv_clear,

    // Clear by an SC
    input wire sc_clear,

    // Line events and snoop lookups
    input wire                   ev_valid,
    input wire [`BSK_LINE_W-1:0] ev_line,
    input wire                   snoop_ack,
    input wire [`BSK_LINE_W-1:0] snoop_line,

    output reg                    resv_valid,
    output reg  [`BSK_LINE_W-1:0] resv_line,
    output wire                   resv_hold
);

  localparam HOLD_W = 7;

  reg [HOLD_W-1:0] hold_count_reg;

  // Find events that end the reservation
  wire ev_match = ev_valid && (ev_line == (s_resv_set ? s_resv_line : resv_line));
  wire snoop_match = snoop_ack && (snoop_line == (s_resv_set ? s_resv_line : resv_line));
  wire kill = s_resv_clear || sc_clear || ev_match || snoop_match;

  // An event of the line in the set cycle may follow the LR's read, so the
  // set is dropped rather than taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      resv_valid <= 1'b0;
      hold_count_reg <= {HOLD_W{1'b0}};
    end else begin
      if (kill) begin
        resv_valid <= 1'b0;
      end else if (s_resv_set) begin
        resv_valid <= 1'b1;
      end
      if (s_resv_set) begin
        hold_count_reg <= {HOLD_W{1'b0}};
      end else if (hold_count_reg != `BSK_RESV_HOLD) begin
        hold_count_reg <= hold_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_resv_set) begin
      resv_line <= s_resv_line;
    end
  end

  assign resv_hold = resv_valid && (hold_count_reg != `BSK_RESV_HOLD);

endmodule
