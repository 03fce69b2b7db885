// Mode change sequencer

`include "bsk_defines.vh"

module bsk_reconfig (
    input wire clk,
    input wire rst_n,

    // Accepted mode write
    input wire                   mode_write,
    input wire                   pred_flush_written,
    input wire                   ssbf_changed,
    input wire [`BSK_MODE_W-1:0] mode_requested,

    // Change progress
    output wire                   change_busy,
    output wire                   change_hold,
    output wire                   change_done,
    output wire [`BSK_MODE_W-1:0] status_mode,

    // Pulses in the switch cycle
    output wire mode_pred_flush,
    output wire mode_ssbf_reset
);

  localparam integer MODE_W = `BSK_MODE_W;

  // Change stages, one cycle each after the write
  reg switch_reg;
  reg settle_reg;
  reg pred_flush_reg;
  reg ssbf_reset_reg;
  reg [MODE_W-1:0] status_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_reg     <= 1'b0;
      settle_reg     <= 1'b0;
      pred_flush_reg <= 1'b0;
      ssbf_reset_reg <= 1'b0;
    end else begin
      switch_reg     <= mode_write;
      settle_reg     <= switch_reg;
      pred_flush_reg <= mode_write && pred_flush_written;
      ssbf_reset_reg <= mode_write && ssbf_changed;
    end
  end

  // Show the active mode once the change settles
  // Loads that took their mode in S3 before the switch leave the pipes within
  // two cycles, split parts included, so status moves only then.
  always @(posedge clk) begin
    if (!rst_n) begin
      status_mode_reg <= `BSK_MODE_RESET;
    end else if (settle_reg) begin
      status_mode_reg <= mode_requested;
    end
  end

  assign change_busy = switch_reg || settle_reg;
  assign change_hold = mode_write || switch_reg || settle_reg;
  assign change_done = settle_reg;
  assign status_mode = status_mode_reg;
  assign mode_pred_flush = pred_flush_reg;
  assign mode_ssbf_reset = ssbf_reset_reg;

endmodule
