// L1 atomic port rule checker

`include "bsk_defines.vh"

module bsk_l1_lanes_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] s_dr_req_valid,
    input logic [2*`BSK_DR_SLOT_W-1:0] s_dr_req_slot,
    input logic [                 1:0] s_dr_grant_valid,
    input logic [                 1:0] s_dr_grant_error,
    input logic [ 2*`BSK_DR_SLOTS-1:0] s_dr_release,
    input logic                        s_at_valid,
    input logic                        s_at_ready,
    input logic                        m_at_done_valid
);

  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int SLW = `BSK_DR_SLOT_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Track the atomic in flight
  // The span runs from the cycle after acceptance up to and including the
  // done pulse, as in the equivalence harness of the lane-idle test.
  logic atomic_busy_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) atomic_busy_reg <= 1'b0;
    else if (s_at_valid && s_at_ready) atomic_busy_reg <= 1'b1;
    else if (m_at_done_valid) atomic_busy_reg <= 1'b0;
  end

  // Count the atomics checked
  // The count goes to the log, so that a run without atomics is seen as one
  // that checked nothing.
  int unsigned atomic_count;
  int unsigned busy_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      atomic_count <= 0;
      busy_cycles <= 0;
    end else begin
      if (s_at_valid && s_at_ready) atomic_count <= atomic_count + 1;
      if (atomic_busy_reg) busy_cycles <= busy_cycles + 1;
    end
  end

  final $display("l1 lanes: atomic port rule checked on %0d atomics over %0d busy cycles",
                 atomic_count, busy_cycles);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire [SLW-1:0] slot = s_dr_req_slot[lane*SLW+:SLW];
    wire [SLOTS-1:0] release_slots = s_dr_release[lane*SLOTS+:SLOTS];
    wire answer = s_dr_grant_valid[lane];

    // Track the slots the lane holds
    // An answer without an error locks the slot of the request, and a release
    // frees it.
    logic request_reg;
    logic [SLW-1:0] slot_reg;
    logic [SLOTS-1:0] held_reg;
    wire [SLOTS-1:0] held_now = held_reg |
        ((answer && !s_dr_grant_error[lane]) ? SLOTS'(1) << slot_reg : {SLOTS{1'b0}});
    wire new_request = s_dr_req_valid[lane] && (!request_reg || answer);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        request_reg <= 1'b0;
        held_reg <= {SLOTS{1'b0}};
      end else begin
        request_reg <= s_dr_req_valid[lane];
        held_reg <= held_now & ~release_slots;
      end
      if (s_dr_req_valid[lane]) slot_reg <= slot;
    end

    // Drain rule: a request is held with its slot until the answer
    a_drain_request_held :
    assert property (s_dr_req_valid[lane] |=> answer || (s_dr_req_valid[lane] && $stable(slot)));

    // Drain rule: a new request takes a free slot
    a_drain_slot_free :
    assert property (new_request |-> !held_now[slot] && !(answer && slot == slot_reg));

    // Drain rule: only a held slot is released
    a_drain_release_held :
    assert property ((release_slots & ~held_now) == {SLOTS{1'b0}});

    // Atomic port rule: the store buffer is empty when a request arrives
    a_atomic_sb_empty :
    assert property (s_at_valid |-> !request_reg && held_reg == {SLOTS{1'b0}} &&
                     !s_dr_req_valid[lane]);

    // Atomic port rule: nothing drains before the done pulse
    a_atomic_no_drain :
    assert property (atomic_busy_reg |-> !s_dr_req_valid[lane]);
  end

endmodule

bind bsk_l1_lanes bsk_l1_lanes_sva u_sva (.*);
