// L1 line state and victim choice

`include "bsk_defines.vh"

module bsk_l1_state (
    input wire                    clk,
    input wire                    rst_n,
    input wire [`BSK_L1_WAYS-1:0] mode_way_en,

    output wire [`BSK_L1_SETS*`BSK_L1_WAYS*`BSK_MESI_W-1:0] line_state,

    // Stage-2 lookup
    input  wire [                  `BSK_LINE_W-1:0] c2_line,
    input  wire [   `BSK_L1_WAYS*`BSK_L1_TAG_W-1:0] c2_tags,
    input  wire [              2*`BSK_DR_SLOTS-1:0] lock_valid,
    input  wire [2*`BSK_DR_SLOTS*`BSK_L1_SET_W-1:0] lock_set,
    input  wire [2*`BSK_DR_SLOTS*`BSK_L1_WAY_W-1:0] lock_way,
    input  wire [                              1:0] busy_valid,
    input  wire [              2*`BSK_L1_SET_W-1:0] busy_set,
    input  wire [              2*`BSK_L1_WAY_W-1:0] busy_way,
    input  wire [                 `BSK_L1_WAYS-1:0] pin_ways,
    output reg  [                 `BSK_L1_WAYS-1:0] way_match,
    output reg  [                 `BSK_L1_WAYS-1:0] way_valid,
    output reg  [                 `BSK_L1_WAYS-1:0] way_locked,
    output reg  [                `BSK_L1_WAY_W-1:0] hit_way,
    output wire                                     c2_hit,
    output wire [                  `BSK_MESI_W-1:0] hit_state,
    output wire                                     no_candidate,
    output wire [                `BSK_L1_WAY_W-1:0] victim_way,
    output wire [                  `BSK_MESI_W-1:0] victim_state,

    // Stage-2 and install writes
    input wire                     state_we,
    input wire [`BSK_L1_WAY_W-1:0] state_way,
    input wire [  `BSK_MESI_W-1:0] state_value,
    input wire                     plru_touch,
    input wire                     inst_valid,
    input wire [`BSK_L1_SET_W-1:0] inst_set,
    input wire [`BSK_L1_WAY_W-1:0] inst_way,
    input wire [  `BSK_MESI_W-1:0] inst_state,

    // Load hits
    input wire [                1:0] touch_valid,
    input wire [2*`BSK_L1_SET_W-1:0] touch_set,
    input wire [2*`BSK_L1_WAY_W-1:0] touch_way,

    // Line marks
    input  wire [                     1:0] store_wr_valid,
    input  wire [2*`BSK_L1_WORD_IDX_W-1:0] store_wr_slot,
    input  wire [       `BSK_LQ_PTR_W-1:0] lq_tail,
    input  wire [       `BSK_LQ_PTR_W-1:0] lq_commit,
    input  wire                            sb_l1_ahead,
    input  wire [                     1:0] ld_forward,
    output wire [        `BSK_L1_WAYS-1:0] way_marked
);

  localparam WAYS = `BSK_L1_WAYS;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam TW = `BSK_L1_TAG_W;
  localparam LW = `BSK_LINE_W;
  localparam MW = `BSK_MESI_W;
  localparam PLRU_W = WAYS - 1;

  reg [`BSK_L1_SETS*WAYS*MW-1:0] state_reg;
  reg [ `BSK_L1_SETS*PLRU_W-1:0] plru_reg;

  assign line_state = state_reg;

  // Compare tags in stage 2
  wire [SW-1:0] c2_set = c2_line[SW-1:0];
  wire [TW-1:0] c2_tag = c2_line[LW-1:SW];
  always @* begin : p_compare
    integer w;
    integer l;
    way_locked = {WAYS{1'b0}};
    hit_way = {WW{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      way_valid[w] = state_reg[(c2_set*WAYS+w)*MW+:MW] != `BSK_MESI_I;
      way_match[w] = way_valid[w] && (c2_tags[w*TW+:TW] == c2_tag);
      if (way_match[w]) begin
        hit_way = w[WW-1:0];
      end
    end
    for (l = 0; l < 2 * `BSK_DR_SLOTS; l = l + 1) begin
      if (lock_valid[l] && (lock_set[l*SW+:SW] == c2_set)) begin
        way_locked[lock_way[l*WW+:WW]] = 1'b1;
      end
    end
  end
  assign c2_hit = |way_match;
  assign hit_state = state_reg[{c2_set, hit_way}*MW+:MW];

  // Keep victims off ways that fills ahead in the pipeline will install
  reg [WAYS-1:0] fill_busy_ways;
  always @* begin : p_busy
    integer f;
    fill_busy_ways = {WAYS{1'b0}};
    for (f = 0; f < 2; f = f + 1) begin
      if (busy_valid[f] && (busy_set[f*SW+:SW] == c2_set)) begin
        fill_busy_ways[busy_way[f*WW+:WW]] = 1'b1;
      end
    end
  end

  // Choose a victim
  bsk_l1_victim u_victim (
      .mode_way_en (mode_way_en),
      .way_valid   (way_valid),
      .way_locked  (way_locked | fill_busy_ways),
      .pin_ways    (pin_ways),
      .set_plru    (plru_reg[c2_set*PLRU_W+:PLRU_W]),
      .c2_hit      (c2_hit),
      .hit_way     (hit_way),
      .no_candidate(no_candidate),
      .victim_way  (victim_way)
  );
  assign victim_state = state_reg[{c2_set, victim_way}*MW+:MW];

  // Update line state and replacement bits
  function automatic [PLRU_W-1:0] plru_update;
    input [PLRU_W-1:0] bits;
    input [WW-1:0] way;
    begin
      plru_update = bits;
      plru_update[`BSK_PLRU_ROOT] = !way[`BSK_WAY_HALF_BIT];
      plru_update[`BSK_PLRU_LEVEL1+way[`BSK_WAY_HALF_BIT]] = !way[`BSK_WAY_PAIR_BIT];
      plru_update[`BSK_PLRU_LEVEL2+way[`BSK_WAY_HALF_BIT:`BSK_WAY_PAIR_BIT]] =
          !way[`BSK_WAY_ODD_BIT];
    end
  endfunction

  always @(posedge clk) begin : p_state
    integer t;
    if (!rst_n) begin
      state_reg <= {(`BSK_L1_SETS * WAYS * MW) {1'b0}};
      plru_reg  <= {(`BSK_L1_SETS * PLRU_W) {1'b0}};
    end else begin
      if (state_we) begin
        state_reg[{c2_set, state_way}*MW+:MW] <= state_value;
      end
      if (inst_valid) begin
        state_reg[{inst_set, inst_way}*MW+:MW] <= inst_state;
      end
      for (t = 0; t < 2; t = t + 1) begin
        if (touch_valid[t]) begin
          plru_reg[touch_set[t*SW+:SW]*PLRU_W+:PLRU_W] <=
              plru_update(plru_reg[touch_set[t*SW+:SW]*PLRU_W+:PLRU_W], touch_way[t*WW+:WW]);
        end
      end
      if (plru_touch) begin
        plru_reg[c2_set*PLRU_W+:PLRU_W] <= plru_update(plru_reg[c2_set*PLRU_W+:PLRU_W], victim_way);
      end
    end
  end

  // Mark the slots that an uncommitted load may depend on
  bsk_l1_marks u_marks (
      .clk           (clk),
      .rst_n         (rst_n),
      .c2_set        (c2_set),
      .touch_valid   (touch_valid),
      .touch_set     (touch_set),
      .touch_way     (touch_way),
      .store_wr_valid(store_wr_valid),
      .store_wr_slot (store_wr_slot),
      .lq_tail       (lq_tail),
      .lq_commit     (lq_commit),
      .sb_l1_ahead   (sb_l1_ahead),
      .ld_forward    (ld_forward),
      .way_marked    (way_marked)
  );

endmodule
