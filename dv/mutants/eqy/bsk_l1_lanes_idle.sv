// Lane-idle check for mutant M130

`include "bsk_defines.vh"

module bsk_l1_lanes_idle (
    input logic clk,
    input logic rst_n,

    // Store buffer drain
    input logic [                 1:0] s_dr_req_valid,
    input logic [   2*`BSK_LINE_W-1:0] s_dr_req_line,
    input logic [2*`BSK_DR_SLOT_W-1:0] s_dr_req_slot,
    input logic [                 1:0] s_dr_wr_valid,
    input logic [2*`BSK_DR_SLOT_W-1:0] s_dr_wr_slot,
    input logic [2*`BSK_L1_BANK_W-1:0] s_dr_wr_bank,
    input logic [     2*`BSK_XLEN-1:0] s_dr_wr_data,
    input logic [2*`BSK_L1_MASK_W-1:0] s_dr_wr_mask,
    input logic [ 2*`BSK_DR_SLOTS-1:0] s_dr_release,

    // Atomics and reservation
    input logic                       s_at_valid,
    input logic [ `BSK_AT_KIND_W-1:0] s_at_kind,
    input logic [`BSK_AMO_FUNC_W-1:0] s_at_func,
    input logic [      `BSK_PA_W-1:0] s_at_addr,
    input logic [    `BSK_SIZE_W-1:0] s_at_size,
    input logic [      `BSK_XLEN-1:0] s_at_data,
    input logic                       s_resv_set,
    input logic [    `BSK_LINE_W-1:0] s_resv_line,
    input logic                       s_resv_clear,

    // Evictions, snoops and fill wakes
    input logic                   ev_valid,
    input logic [`BSK_LINE_W-1:0] ev_line,
    input logic                   snoop_ack,
    input logic [`BSK_LINE_W-1:0] snoop_line,
    input logic                   snoop_hit,
    input logic                   wake_valid,
    input logic [`BSK_MSHR_W-1:0] wake_id,
    input logic                   wake_error,
    input logic                   wake_own,

    // Control pipe and banks
    input logic [              1:0] lane_res_valid,
    input logic [              1:0] lane_res_code,
    input logic [`BSK_L1_WAY_W-1:0] lane_res_way,
    input logic [  `BSK_MSHR_W-1:0] lane_res_id,
    input logic [              1:0] install_grant,
    input logic [`BSK_L1_WAY_W-1:0] install_way,
    input logic [              1:0] bank_wr_grant,
    input logic [              1:0] bank_rd_grant,
    input logic [  2*`BSK_XLEN-1:0] bank_rd_data,
    input logic                     at_rd_grant,
    input logic [    `BSK_XLEN-1:0] at_rd_data,

    // Uncached atomics
    input logic                 at_ucl_ready,
    input logic                 at_ucl_done_valid,
    input logic [`BSK_XLEN-1:0] at_ucl_done_data,
    input logic                 at_ucl_done_error
);

  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int SLW = `BSK_DR_SLOT_W;
  localparam logic [3:0] AT_CLAIM = 4'd1;

  // Outputs of the lanes
  logic [1:0] grant_valid;
  logic [2*`BSK_L1_WAY_W-1:0] grant_way;
  logic [1:0] grant_error;
  logic [1:0] wr_ready;
  logic at_ready;
  logic done_valid;
  logic [`BSK_XLEN-1:0] done_data;
  logic done_error;
  logic resv_hold;
  logic [`BSK_LINE_W-1:0] resv_line;
  logic [1:0] lane_req;
  logic [2*`BSK_LINE_W-1:0] lane_line;
  logic lane1_older;
  logic [1:0] lane_waiting;
  logic [2*`BSK_MSHR_W-1:0] lane_wait_id;
  logic [2*SLOTS-1:0] lock_valid;
  logic [2*SLOTS*`BSK_L1_SET_W-1:0] lock_set;
  logic [2*SLOTS*`BSK_L1_WAY_W-1:0] lock_way;
  logic [1:0] bank_wr_req;
  logic [1:0] bank_rd_req;
  logic [2*`BSK_L1_BANK_W-1:0] bank_sel;
  logic [2*`BSK_L1_WORD_IDX_W-1:0] bank_addr;
  logic [2*`BSK_XLEN-1:0] bank_wdata;
  logic [1:0] rmw_busy;
  logic at_rd_req;
  logic [`BSK_L1_BANK_W-1:0] at_rd_bank;
  logic [`BSK_L1_WORD_IDX_W-1:0] at_rd_addr;
  logic at_lane_locked;
  logic at_ucl_valid;
  logic [`BSK_PA_W-1:0] at_ucl_addr;
  logic [`BSK_SIZE_W-1:0] at_ucl_size;

  // Inner signals of the lanes
  // The proof script connects them after flatten, because Yosys reads no
  // hierarchical names.
  logic [3:0] engine_state;
  logic lane0_idle;
  logic [1:0] lane0_grant_valid;

  // Instantiate the mutant
  bsk_l1_lanes u_lanes (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_dr_req_valid   (s_dr_req_valid),
      .s_dr_req_line    (s_dr_req_line),
      .s_dr_req_slot    (s_dr_req_slot),
      .s_dr_grant_valid (grant_valid),
      .s_dr_grant_way   (grant_way),
      .s_dr_grant_error (grant_error),
      .s_dr_wr_valid    (s_dr_wr_valid),
      .s_dr_wr_slot     (s_dr_wr_slot),
      .s_dr_wr_bank     (s_dr_wr_bank),
      .s_dr_wr_data     (s_dr_wr_data),
      .s_dr_wr_mask     (s_dr_wr_mask),
      .s_dr_wr_ready    (wr_ready),
      .s_dr_release     (s_dr_release),
      .s_at_valid       (s_at_valid),
      .s_at_ready       (at_ready),
      .s_at_kind        (s_at_kind),
      .s_at_func        (s_at_func),
      .s_at_addr        (s_at_addr),
      .s_at_size        (s_at_size),
      .s_at_data        (s_at_data),
      .m_at_done_valid  (done_valid),
      .m_at_done_data   (done_data),
      .m_at_done_error  (done_error),
      .s_resv_set       (s_resv_set),
      .s_resv_line      (s_resv_line),
      .s_resv_clear     (s_resv_clear),
      .resv_hold        (resv_hold),
      .resv_line        (resv_line),
      .ev_valid         (ev_valid),
      .ev_line          (ev_line),
      .snoop_ack        (snoop_ack),
      .snoop_line       (snoop_line),
      .snoop_hit        (snoop_hit),
      .wake_valid       (wake_valid),
      .wake_id          (wake_id),
      .wake_error       (wake_error),
      .wake_own         (wake_own),
      .lane_req         (lane_req),
      .lane_line        (lane_line),
      .lane_res_valid   (lane_res_valid),
      .lane_res_code    (lane_res_code),
      .lane_res_way     (lane_res_way),
      .lane_res_id      (lane_res_id),
      .lane1_older      (lane1_older),
      .lane_waiting     (lane_waiting),
      .lane_wait_id     (lane_wait_id),
      .install_grant    (install_grant),
      .install_way      (install_way),
      .lock_valid       (lock_valid),
      .lock_set         (lock_set),
      .lock_way         (lock_way),
      .bank_wr_req      (bank_wr_req),
      .bank_rd_req      (bank_rd_req),
      .bank_sel         (bank_sel),
      .bank_addr        (bank_addr),
      .bank_wdata       (bank_wdata),
      .rmw_busy         (rmw_busy),
      .bank_wr_grant    (bank_wr_grant),
      .bank_rd_grant    (bank_rd_grant),
      .bank_rd_data     (bank_rd_data),
      .at_rd_req        (at_rd_req),
      .at_rd_bank       (at_rd_bank),
      .at_rd_addr       (at_rd_addr),
      .at_rd_grant      (at_rd_grant),
      .at_rd_data       (at_rd_data),
      .at_lane_locked   (at_lane_locked),
      .at_ucl_valid     (at_ucl_valid),
      .at_ucl_ready     (at_ucl_ready),
      .at_ucl_addr      (at_ucl_addr),
      .at_ucl_size      (at_ucl_size),
      .at_ucl_done_valid(at_ucl_done_valid),
      .at_ucl_done_data (at_ucl_done_data),
      .at_ucl_done_error(at_ucl_done_error)
  );

  // Start from reset
  // The proof tools start from the declaration value, so it stands in for a reset.
  logic first_cycle_reg = 1'b1;
  always_ff @(posedge clk) first_cycle_reg <= 1'b0;

  // Track lane 0 of the store buffer
  // An answer without an error locks the slot of the request, and a release
  // frees it.
  logic store_request_reg;
  logic [SLW-1:0] store_slot_reg;
  logic [SLOTS-1:0] store_held_reg;
  logic atomic_busy_reg;
  logic store_released_reg;
  logic engine_locked_reg;
  logic answer;
  logic [SLOTS-1:0] held_now;
  logic [SLW-1:0] request_slot;

  assign answer = grant_valid[0];
  assign request_slot = s_dr_req_slot[SLW-1:0];
  assign held_now = store_held_reg |
      ((answer && !grant_error[0]) ? SLOTS'(1) << store_slot_reg : {SLOTS{1'b0}});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_request_reg <= 1'b0;
      store_held_reg <= {SLOTS{1'b0}};
      atomic_busy_reg <= 1'b0;
      store_released_reg <= 1'b0;
      engine_locked_reg <= 1'b0;
    end else begin
      store_request_reg <= s_dr_req_valid[0];
      store_held_reg <= held_now & ~s_dr_release[SLOTS-1:0];
      if (s_at_valid && at_ready) atomic_busy_reg <= 1'b1;
      else if (done_valid) atomic_busy_reg <= 1'b0;
      if (|s_dr_release[SLOTS-1:0]) store_released_reg <= 1'b1;
      if (at_lane_locked) engine_locked_reg <= 1'b1;
    end
    if (s_dr_req_valid[0]) store_slot_reg <= request_slot;
  end

  // Keep lane 0 of the store buffer to the drain rules
  // A request is held until its answer, a new one takes a free slot, and only
  // a held slot is released.
  logic rule_reset;
  logic rule_request_held;
  logic rule_slot_free;
  logic rule_release;

  assign rule_reset = !first_cycle_reg || !rst_n;
  assign rule_request_held = !(rst_n && store_request_reg && !answer) ||
      (s_dr_req_valid[0] && request_slot == store_slot_reg);
  assign rule_slot_free = !(rst_n && s_dr_req_valid[0] && (!store_request_reg || answer)) ||
      (!held_now[request_slot] && !(answer && request_slot == store_slot_reg));
  assign rule_release = (s_dr_release[SLOTS-1:0] & ~held_now) == {SLOTS{1'b0}};

  // Send an atomic only with lane 0 of the store buffer empty
  // Every older store has completed and no younger one has committed, so the
  // lane stays empty until the done pulse.
  logic rule_atomic_start;
  logic rule_atomic_busy;

  assign rule_atomic_start = !s_at_valid ||
      (!store_request_reg && store_held_reg == {SLOTS{1'b0}} && !s_dr_req_valid[0]);
  assign rule_atomic_busy = !atomic_busy_reg || !s_dr_req_valid[0];

  // Assume every rule
  always_comb begin
    assume (rule_reset);
    assume (rule_request_held);
    assume (rule_slot_free);
    assume (rule_release);
    assume (rule_atomic_start);
    assume (rule_atomic_busy);
  end

  // Check the lane-idle test wherever the engine reads it
  // The engine reads lane_idle only while it waits to claim the lane, so a
  // test that agrees with the original there changes no state and no output.
  logic original_idle;

  assign original_idle = !s_dr_req_valid[0] && !lane_req[0] && !lane_waiting[0] &&
      !(|lock_valid[SLOTS-1:0]) && !lane0_grant_valid[0];

  always_comb begin
    if (rst_n && engine_state == AT_CLAIM) assert (lane0_idle == original_idle);
  end

  // Reach an atomic through the lane after a store of lane 0
  always_comb begin
    if (!first_cycle_reg)
      cover (done_valid && !done_error && engine_locked_reg && store_released_reg);
  end

endmodule
