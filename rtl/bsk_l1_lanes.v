// L1 drain lanes and atomic engine

`include "bsk_defines.vh"

module bsk_l1_lanes (
    input wire clk,
    input wire rst_n,

    // Store buffer drain
    input  wire [                 1:0] s_dr_req_valid,
    input  wire [   2*`BSK_LINE_W-1:0] s_dr_req_line,
    input  wire [2*`BSK_DR_SLOT_W-1:0] s_dr_req_slot,
    output wire [                 1:0] s_dr_grant_valid,
    output wire [ 2*`BSK_L1_WAY_W-1:0] s_dr_grant_way,
    output wire [                 1:0] s_dr_grant_error,
    input  wire [                 1:0] s_dr_wr_valid,
    input  wire [2*`BSK_DR_SLOT_W-1:0] s_dr_wr_slot,
    input  wire [2*`BSK_L1_BANK_W-1:0] s_dr_wr_bank,
    input  wire [     2*`BSK_XLEN-1:0] s_dr_wr_data,
    input  wire [2*`BSK_L1_MASK_W-1:0] s_dr_wr_mask,
    output wire [                 1:0] s_dr_wr_ready,
    input  wire [ 2*`BSK_DR_SLOTS-1:0] s_dr_release,

    // Atomics and reservation
    input  wire                       s_at_valid,
    output wire                       s_at_ready,
    input  wire [ `BSK_AT_KIND_W-1:0] s_at_kind,
    input  wire [`BSK_AMO_FUNC_W-1:0] s_at_func,
    input  wire [      `BSK_PA_W-1:0] s_at_addr,
    input  wire [    `BSK_SIZE_W-1:0] s_at_size,
    input  wire [      `BSK_XLEN-1:0] s_at_data,
    output wire                       m_at_done_valid,
    output wire [      `BSK_XLEN-1:0] m_at_done_data,
    output wire                       m_at_done_error,
    input  wire                       s_resv_set,
    input  wire [    `BSK_LINE_W-1:0] s_resv_line,
    input  wire                       s_resv_clear,
    output wire                       resv_hold,
    output wire [    `BSK_LINE_W-1:0] resv_line,

    // Evictions, snoops and fill wakes
    input wire                   ev_valid,
    input wire [`BSK_LINE_W-1:0] ev_line,
    input wire                   snoop_ack,
    input wire [`BSK_LINE_W-1:0] snoop_line,
    input wire                   snoop_hit,
    input wire                   wake_valid,
    input wire [`BSK_MSHR_W-1:0] wake_id,
    input wire                   wake_error,
    input wire                   wake_own,

    // Control pipe
    output wire [                              1:0] lane_req,
    output wire [                2*`BSK_LINE_W-1:0] lane_line,
    input  wire [                              1:0] lane_res_valid,
    input  wire [                              1:0] lane_res_code,
    input  wire [                `BSK_L1_WAY_W-1:0] lane_res_way,
    input  wire [                  `BSK_MSHR_W-1:0] lane_res_id,
    output wire                                     lane1_older,
    output wire [                              1:0] lane_waiting,
    output wire [                2*`BSK_MSHR_W-1:0] lane_wait_id,
    input  wire [                              1:0] install_grant,
    input  wire [                `BSK_L1_WAY_W-1:0] install_way,
    output wire [              2*`BSK_DR_SLOTS-1:0] lock_valid,
    output wire [2*`BSK_DR_SLOTS*`BSK_L1_SET_W-1:0] lock_set,
    output wire [2*`BSK_DR_SLOTS*`BSK_L1_WAY_W-1:0] lock_way,

    // Banks
    output wire [                     1:0] bank_wr_req,
    output wire [                     1:0] bank_rd_req,
    output wire [    2*`BSK_L1_BANK_W-1:0] bank_sel,
    output wire [2*`BSK_L1_WORD_IDX_W-1:0] bank_addr,
    output wire [         2*`BSK_XLEN-1:0] bank_wdata,
    output wire [                     1:0] rmw_busy,
    input  wire [                     1:0] bank_wr_grant,
    input  wire [                     1:0] bank_rd_grant,
    input  wire [         2*`BSK_XLEN-1:0] bank_rd_data,
    output wire                            at_rd_req,
    output wire [      `BSK_L1_BANK_W-1:0] at_rd_bank,
    output wire [  `BSK_L1_WORD_IDX_W-1:0] at_rd_addr,
    input  wire                            at_rd_grant,
    input  wire [           `BSK_XLEN-1:0] at_rd_data,
    output wire                            at_lane_locked,

    // Uncached atomics
    output wire                   at_ucl_valid,
    input  wire                   at_ucl_ready,
    output wire [  `BSK_PA_W-1:0] at_ucl_addr,
    output wire [`BSK_SIZE_W-1:0] at_ucl_size,
    input  wire                   at_ucl_done_valid,
    input  wire [  `BSK_XLEN-1:0] at_ucl_done_data,
    input  wire                   at_ucl_done_error
);

  localparam WW = `BSK_L1_WAY_W;
  localparam BKW = `BSK_L1_BANK_W;
  localparam XW = `BSK_XLEN;
  localparam LW = `BSK_LINE_W;
  localparam SLOTS = `BSK_DR_SLOTS;
  localparam SLW = `BSK_DR_SLOT_W;

  // Atomic engine signals
  wire at_lane_active;
  wire at_lane_req_valid;
  wire [LW-1:0] at_lane_req_line;
  wire at_lane_wr_valid;
  wire [BKW-1:0] at_lane_wr_bank;
  wire [XW-1:0] at_lane_wr_data;
  wire [`BSK_L1_MASK_W-1:0] at_lane_wr_mask;
  wire at_lane_release;
  wire [1:0] lane0_grant_valid;
  wire [1:0] lane0_grant_error;
  wire [2*WW-1:0] lane0_grant_way;
  wire [1:0] lane0_wr_ready;

  // Atomic engine on drain lane 0
  // Atomics are performed only once every older store has completed, so the
  // store buffer has nothing to drain while the engine holds the lane.
  wire lane0_idle = !s_dr_req_valid[0] && !lane_req[0] && !lane_waiting[0] &&
      !(|lock_valid[SLOTS-1:0]) && !lane0_grant_valid[0];
  bsk_l1_atomic u_atomic (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_at_valid         (s_at_valid),
      .s_at_ready         (s_at_ready),
      .s_at_kind          (s_at_kind),
      .s_at_func          (s_at_func),
      .s_at_addr          (s_at_addr),
      .s_at_size          (s_at_size),
      .s_at_data          (s_at_data),
      .m_at_done_valid    (m_at_done_valid),
      .m_at_done_data     (m_at_done_data),
      .m_at_done_error    (m_at_done_error),
      .s_resv_set         (s_resv_set),
      .s_resv_line        (s_resv_line),
      .s_resv_clear       (s_resv_clear),
      .resv_hold          (resv_hold),
      .resv_line          (resv_line),
      .ev_valid           (ev_valid),
      .ev_line            (ev_line),
      .snoop_ack          (snoop_ack),
      .snoop_line         (snoop_line),
      .lane_idle          (lane0_idle),
      .lane_active        (at_lane_active),
      .lane_req_valid     (at_lane_req_valid),
      .lane_req_line      (at_lane_req_line),
      .lane_lookup_valid  (lane_res_valid[0]),
      .lane_lookup_present(snoop_hit),
      .lane_grant_valid   (lane0_grant_valid[0]),
      .lane_grant_way     (lane0_grant_way[0+:WW]),
      .lane_grant_error   (lane0_grant_error[0]),
      .lane_wr_valid      (at_lane_wr_valid),
      .lane_wr_bank       (at_lane_wr_bank),
      .lane_wr_data       (at_lane_wr_data),
      .lane_wr_mask       (at_lane_wr_mask),
      .lane_wr_ready      (lane0_wr_ready[0]),
      .lane_release       (at_lane_release),
      .lane_locked        (at_lane_locked),
      .rd_req             (at_rd_req),
      .rd_bank            (at_rd_bank),
      .rd_addr            (at_rd_addr),
      .rd_grant           (at_rd_grant),
      .rd_data            (at_rd_data),
      .ucl_valid          (at_ucl_valid),
      .ucl_ready          (at_ucl_ready),
      .ucl_addr           (at_ucl_addr),
      .ucl_size           (at_ucl_size),
      .ucl_done_valid     (at_ucl_done_valid),
      .ucl_done_data      (at_ucl_done_data),
      .ucl_done_error     (at_ucl_done_error)
  );

  // Hand lane 0 to the engine while it is active
  wire [1:0] dr_req_valid = {
    s_dr_req_valid[1], at_lane_active ? at_lane_req_valid : s_dr_req_valid[0]
  };
  wire [2*LW-1:0] dr_req_line = {
    s_dr_req_line[LW+:LW], at_lane_active ? at_lane_req_line : s_dr_req_line[0+:LW]
  };
  wire [1:0] dr_wr_valid = {s_dr_wr_valid[1], at_lane_active ? at_lane_wr_valid : s_dr_wr_valid[0]};
  wire [2*BKW-1:0] dr_wr_bank = {
    s_dr_wr_bank[BKW+:BKW], at_lane_active ? at_lane_wr_bank : s_dr_wr_bank[0+:BKW]
  };
  wire [2*XW-1:0] dr_wr_data = {
    s_dr_wr_data[XW+:XW], at_lane_active ? at_lane_wr_data : s_dr_wr_data[0+:XW]
  };
  wire [2*`BSK_L1_MASK_W-1:0] dr_wr_mask = {
    s_dr_wr_mask[`BSK_L1_MASK_W+:`BSK_L1_MASK_W],
    at_lane_active ? at_lane_wr_mask : s_dr_wr_mask[0+:`BSK_L1_MASK_W]
  };
  wire [2*SLOTS-1:0] dr_release = at_lane_active ?
      {s_dr_release[SLOTS+:SLOTS], {(SLOTS - 1) {1'b0}}, at_lane_release} : s_dr_release;

  // Keep the engine in slot 0
  wire [2*SLW-1:0] dr_req_slot = {
    s_dr_req_slot[SLW+:SLW], at_lane_active ? {SLW{1'b0}} : s_dr_req_slot[0+:SLW]
  };
  wire [2*SLW-1:0] dr_wr_slot = {
    s_dr_wr_slot[SLW+:SLW], at_lane_active ? {SLW{1'b0}} : s_dr_wr_slot[0+:SLW]
  };
  assign s_dr_grant_valid = lane0_grant_valid & {1'b1, !at_lane_active};
  assign s_dr_grant_error = lane0_grant_error & {1'b1, !at_lane_active};
  assign s_dr_grant_way = lane0_grant_way;
  assign s_dr_wr_ready = lane0_wr_ready & {1'b1, !at_lane_active};

  // Drain lanes
  bsk_l1_drain u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_dr_req_valid  (dr_req_valid),
      .s_dr_req_line   (dr_req_line),
      .s_dr_req_slot   (dr_req_slot),
      .s_dr_grant_valid(lane0_grant_valid),
      .s_dr_grant_way  (lane0_grant_way),
      .s_dr_grant_error(lane0_grant_error),
      .s_dr_wr_valid   (dr_wr_valid),
      .s_dr_wr_slot    (dr_wr_slot),
      .s_dr_wr_bank    (dr_wr_bank),
      .s_dr_wr_data    (dr_wr_data),
      .s_dr_wr_mask    (dr_wr_mask),
      .s_dr_wr_ready   (lane0_wr_ready),
      .s_dr_release    (dr_release),
      .lane_req        (lane_req),
      .lane_line       (lane_line),
      .lane_res_valid  (lane_res_valid),
      .lane_res_code   (lane_res_code),
      .lane_res_way    (lane_res_way),
      .lane_res_id     (lane_res_id),
      .wake_valid      (wake_valid),
      .wake_id         (wake_id),
      .wake_error      (wake_error),
      .wake_own        (wake_own),
      .lane1_older     (lane1_older),
      .lane_waiting    (lane_waiting),
      .lane_wait_id    (lane_wait_id),
      .install_grant   (install_grant),
      .install_way     (install_way),
      .lock_valid      (lock_valid),
      .lock_set        (lock_set),
      .lock_way        (lock_way),
      .bank_wr_req     (bank_wr_req),
      .bank_rd_req     (bank_rd_req),
      .bank_sel        (bank_sel),
      .bank_addr       (bank_addr),
      .bank_wdata      (bank_wdata),
      .rmw_busy        (rmw_busy),
      .bank_wr_grant   (bank_wr_grant),
      .bank_rd_grant   (bank_rd_grant),
      .bank_rd_data    (bank_rd_data)
  );

endmodule
