// Store drain monitor

`include "bsk_defines.vh"

module bsk_drain_monitor (
    input logic clk,
    input logic rst_n,
    input logic window,

    // Dispatch
    input logic disp_valid,
    input logic disp_ready,
    input logic space_ok,
    input logic sq_space_ok,
    input logic [`BSK_SSN_W-1:0] ssn_verify,
    input logic [`BSK_SSN_W-1:0] ssn_complete,

    // Store buffer
    input logic [`BSK_SB_W:0] sb_count,
    input logic [1:0] sb_lane_start,
    input logic [1:0] sb_lane_full,
    input logic [1:0] sb_lane_words,

    // L1 drain lanes
    input logic [3:0] lane_state,
    input logic [1:0] bank_wr_req,
    input logic [1:0] bank_wr_grant
);

  // Lookup states of bsk_l1_drain
  localparam logic [1:0] L1_IDLE = 2'd0;
  localparam logic [1:0] L1_LOOKUP = 2'd1;
  localparam logic [1:0] L1_WAIT = 2'd2;

  longint cycles;
  longint held_sq;
  longint held_lq;
  longint held_other;
  longint incomplete_sum;
  longint sb_count_sum;
  longint sb_low;
  longint sb_full;
  longint starts;
  longint lane_idle[2];
  longint lane_lookup[2];
  longint lane_wait[2];
  longint bank_refused[2];
  longint slots_full[2];
  longint words_ahead[2];

  // Count modulo the SSN width
  logic [`BSK_SSN_W-1:0] incomplete;
  assign incomplete = ssn_verify - ssn_complete;

  initial begin
    cycles = 0;
    held_sq = 0;
    held_lq = 0;
    held_other = 0;
    incomplete_sum = 0;
    sb_count_sum = 0;
    sb_low = -1;
    sb_full = 0;
    starts = 0;
    foreach (lane_idle[lane]) begin
      lane_idle[lane] = 0;
      lane_lookup[lane] = 0;
      lane_wait[lane] = 0;
      bank_refused[lane] = 0;
      slots_full[lane] = 0;
      words_ahead[lane] = 0;
    end
  end

  // Count inside the window
  always @(posedge clk) begin
    if (rst_n && window) begin
      cycles <= cycles + 1;

      // Sort dispatch holds by cause
      if (disp_valid && !disp_ready) begin
        if (!sq_space_ok) held_sq <= held_sq + 1;
        else if (!space_ok) held_lq <= held_lq + 1;
        else held_other <= held_other + 1;
      end

      incomplete_sum <= incomplete_sum + longint'(incomplete);
      sb_count_sum <= sb_count_sum + longint'(sb_count);
      if (sb_low < 0 || longint'(sb_count) < sb_low) sb_low <= longint'(sb_count);
      if (sb_count == (`BSK_SB_W + 1)'(`BSK_SB_N)) sb_full <= sb_full + 1;
      starts <= starts + longint'($countones(sb_lane_start));

      // Track each lane
      for (int lane = 0; lane < 2; lane++) begin
        case (lane_state[2*lane+:2])
          L1_IDLE: lane_idle[lane] <= lane_idle[lane] + 1;
          L1_LOOKUP: lane_lookup[lane] <= lane_lookup[lane] + 1;
          L1_WAIT: lane_wait[lane] <= lane_wait[lane] + 1;
          default: ;
        endcase
        if (bank_wr_req[lane] && !bank_wr_grant[lane]) bank_refused[lane] <= bank_refused[lane] + 1;
        if (sb_lane_full[lane]) slots_full[lane] <= slots_full[lane] + 1;
        if (sb_lane_words[lane]) words_ahead[lane] <= words_ahead[lane] + 1;
      end
    end
  end

  // Print the counts
  final begin
    $display("DRAIN: window %0d cycles, dispatch held %0d for SQ space, %0d for LQ space, %0d other",
             cycles, held_sq, held_lq, held_other);
    $display("DRAIN: verified stores not complete %0.1f on average",
             cycles == 0 ? 0.0 : real'(incomplete_sum) / real'(cycles));
    $display("DRAIN: store buffer %0.2f entries on average, lowest %0d, full %0d cycles",
             cycles == 0 ? 0.0 : real'(sb_count_sum) / real'(cycles), sb_low, sb_full);
    $display("DRAIN: entries started %0d (%0.3f per cycle)", starts,
             cycles == 0 ? 0.0 : real'(starts) / real'(cycles));
    for (int lane = 0; lane < 2; lane++) begin
      $display("DRAIN: lane %0d idle %0d, lookup %0d, wait %0d, bank refused %0d, slots full %0d, over two words %0d",
               lane, lane_idle[lane], lane_lookup[lane], lane_wait[lane], bank_refused[lane],
               slots_full[lane], words_ahead[lane]);
    end
  end

endmodule

// The window is the test's own throughput window, so the monitor runs under
// tb_top only.
bind bsk_lsu bsk_drain_monitor u_bsk_drain_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .window(tb_top.measuring),
    .disp_valid(|s_disp_valid),
    .disp_ready(s_disp_ready),
    .space_ok(u_tracker.space_ok),
    .sq_space_ok(u_tracker.sq_space_ok),
    .ssn_verify(u_tracker.ssn_verify_reg),
    .ssn_complete(u_tracker.ssn_complete_reg),
    .sb_count(u_sb.count_reg),
    .sb_lane_start(u_sb.lane_start),
    .sb_lane_full({
      u_sb.lane_tail_reg[1] - u_sb.lane_head_reg[1] == 3'd4,
      u_sb.lane_tail_reg[0] - u_sb.lane_head_reg[0] == 3'd4
    }),
    .sb_lane_words({u_sb.words_left_reg[1] > 4'd2, u_sb.words_left_reg[0] > 4'd2}),
    .lane_state({u_l1d.u_lanes.u_drain.lane_state_reg[1], u_l1d.u_lanes.u_drain.lane_state_reg[0]}),
    .bank_wr_req(u_l1d.u_lanes.u_drain.bank_wr_req),
    .bank_wr_grant(u_l1d.u_lanes.u_drain.bank_wr_grant)
);
