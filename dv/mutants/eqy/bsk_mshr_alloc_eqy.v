// MSHR allocation view for eqy

`include "bsk_defines.vh"

module bsk_mshr_alloc_eqy (
    input  wire                     rst_n,
    input  wire [    `BSK_MSHR_W:0] mode_mshr_cap,
    input  wire [  `BSK_MSHR_N-1:0] busy_reg,
    input  wire [  `BSK_MSHR_N-1:0] wake_reg,
    input  wire [  `BSK_MSHR_N-1:0] err_reg,
    input  wire [    `BSK_MSHR_W:0] occupied_count_reg,
    input  wire                     uc_busy_reg,
    input  wire [              2:0] s3_hit_reg,
    input  wire [3*`BSK_MSHR_W-1:0] s3_id_reg,
    input  wire [              1:0] last_valid_reg,
    input  wire [2*`BSK_LINE_W-1:0] last_line_reg,
    input  wire [2*`BSK_MSHR_W-1:0] last_id_reg,
    input  wire [              1:0] miss_valid,
    input  wire [2*`BSK_LINE_W-1:0] miss_line,
    input  wire [              1:0] miss_unique,
    input  wire [              1:0] miss_block,
    output wire [              1:0] miss_ack_n,
    output wire [2*`BSK_MSHR_W-1:0] miss_id_n,
    output wire [              1:0] line_alloc_n,
    input  wire                     probe_valid,
    input  wire [  `BSK_LINE_W-1:0] probe_line,
    input  wire                     probe_upgrade,
    input  wire [`BSK_L1_WAY_W-1:0] probe_way,
    input  wire                     lane_alloc_valid,
    input  wire [  `BSK_LINE_W-1:0] lane_alloc_line,
    input  wire                     lane_alloc_upgrade,
    input  wire [`BSK_L1_WAY_W-1:0] lane_alloc_way,
    input  wire                     s_uc_valid,
    input  wire                     s_ucl_valid,
    output wire [  `BSK_MSHR_W-1:0] slot_a_n,
    output wire [  `BSK_MSHR_W-1:0] slot_b_n,
    output wire                     slot_a_ok_n,
    output wire                     budget_one_n,
    output wire                     uc_ok_n,
    output wire                     uc_take_n,
    output wire                     ucl_take_n,
    output wire                     lane_take_n,
    output wire                     probe_take_n,
    output wire [`BSK_L1_SET_W-1:0] other_set_n,
    output wire [`BSK_L1_WAY_W-1:0] other_way_n,
    output wire                     alloc_a_n,
    output wire                     alloc_b_n,
    output wire [  `BSK_LINE_W-1:0] alloc_a_line_n,
    output wire [  `BSK_LINE_W-1:0] alloc_b_line_n,
    output wire [              1:0] alloc_a_kind_n,
    output wire [              1:0] alloc_b_kind_n
);

  // Invert the outputs
  // An output net is always matched, and a matched net cuts the proof there.
  // Through the inverters the outputs that the allocation also uses inside
  // stay within each partition.
  wire [1:0] view_miss_ack;
  assign miss_ack_n = ~view_miss_ack;
  wire [2*`BSK_MSHR_W-1:0] view_miss_id;
  assign miss_id_n = ~view_miss_id;
  wire [1:0] view_line_alloc;
  assign line_alloc_n = ~view_line_alloc;
  wire [`BSK_MSHR_W-1:0] view_slot_a;
  assign slot_a_n = ~view_slot_a;
  wire [`BSK_MSHR_W-1:0] view_slot_b;
  assign slot_b_n = ~view_slot_b;
  wire view_slot_a_ok;
  assign slot_a_ok_n = ~view_slot_a_ok;
  wire view_budget_one;
  assign budget_one_n = ~view_budget_one;
  wire view_uc_ok;
  assign uc_ok_n = ~view_uc_ok;
  wire view_uc_take;
  assign uc_take_n = ~view_uc_take;
  wire view_ucl_take;
  assign ucl_take_n = ~view_ucl_take;
  wire view_lane_take;
  assign lane_take_n = ~view_lane_take;
  wire view_probe_take;
  assign probe_take_n = ~view_probe_take;
  wire [`BSK_L1_SET_W-1:0] view_other_set;
  assign other_set_n = ~view_other_set;
  wire [`BSK_L1_WAY_W-1:0] view_other_way;
  assign other_way_n = ~view_other_way;
  wire view_alloc_a;
  assign alloc_a_n = ~view_alloc_a;
  wire view_alloc_b;
  assign alloc_b_n = ~view_alloc_b;
  wire [`BSK_LINE_W-1:0] view_alloc_a_line;
  assign alloc_a_line_n = ~view_alloc_a_line;
  wire [`BSK_LINE_W-1:0] view_alloc_b_line;
  assign alloc_b_line_n = ~view_alloc_b_line;
  wire [1:0] view_alloc_a_kind;
  assign alloc_a_kind_n = ~view_alloc_a_kind;
  wire [1:0] view_alloc_b_kind;
  assign alloc_b_kind_n = ~view_alloc_b_kind;

  bsk_mshr_alloc u_alloc (
      .rst_n(rst_n),
      .mode_mshr_cap(mode_mshr_cap),
      .busy_reg(busy_reg),
      .wake_reg(wake_reg),
      .err_reg(err_reg),
      .occupied_count_reg(occupied_count_reg),
      .uc_busy_reg(uc_busy_reg),
      .s3_hit_reg(s3_hit_reg),
      .s3_id_reg(s3_id_reg),
      .last_valid_reg(last_valid_reg),
      .last_line_reg(last_line_reg),
      .last_id_reg(last_id_reg),
      .miss_valid(miss_valid),
      .miss_line(miss_line),
      .miss_unique(miss_unique),
      .miss_block(miss_block),
      .miss_ack(view_miss_ack),
      .miss_id(view_miss_id),
      .line_alloc(view_line_alloc),
      .probe_valid(probe_valid),
      .probe_line(probe_line),
      .probe_upgrade(probe_upgrade),
      .probe_way(probe_way),
      .lane_alloc_valid(lane_alloc_valid),
      .lane_alloc_line(lane_alloc_line),
      .lane_alloc_upgrade(lane_alloc_upgrade),
      .lane_alloc_way(lane_alloc_way),
      .s_uc_valid(s_uc_valid),
      .s_ucl_valid(s_ucl_valid),
      .slot_a(view_slot_a),
      .slot_b(view_slot_b),
      .slot_a_ok(view_slot_a_ok),
      .budget_one(view_budget_one),
      .uc_ok(view_uc_ok),
      .uc_take(view_uc_take),
      .ucl_take(view_ucl_take),
      .lane_take(view_lane_take),
      .probe_take(view_probe_take),
      .other_set(view_other_set),
      .other_way(view_other_way),
      .alloc_a(view_alloc_a),
      .alloc_b(view_alloc_b),
      .alloc_a_line(view_alloc_a_line),
      .alloc_b_line(view_alloc_b_line),
      .alloc_a_kind(view_alloc_a_kind),
      .alloc_b_kind(view_alloc_b_kind)
  );

endmodule
