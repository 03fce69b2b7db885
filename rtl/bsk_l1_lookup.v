// L1 load tag lookup

`include "bsk_defines.vh"

module bsk_l1_lookup (
    input wire clk,
    input wire rst_n,

    // Load pipes
    input  wire [                1:0] s_lp_s1_valid,
    input  wire [2*`BSK_L1_SET_W-1:0] s_lp_s1_set,
    input  wire [                1:0] s_lp_s2_valid,
    input  wire [2*`BSK_L1_TAG_W-1:0] s_lp_s2_ptag,
    output reg  [                1:0] s_lp_s2_hit,
    output reg  [2*`BSK_L1_WAY_W-1:0] s_lp_s2_way,
    input  wire [2*`BSK_L1_SET_W-1:0] s_lp_s3_miss_set,
    output wire [                1:0] s_lp_s4_cancel,

    // Tag write and line state
    input wire                                             tag_wr_en,
    input wire [                        `BSK_L1_SET_W-1:0] tag_wr_set,
    input wire [                        `BSK_L1_WAY_W-1:0] tag_wr_way,
    input wire [                        `BSK_L1_TAG_W-1:0] tag_wr_tag,
    input wire [`BSK_L1_SETS*`BSK_L1_WAYS*`BSK_MESI_W-1:0] line_state,
    input wire                                             change_valid,
    input wire [                        `BSK_L1_SET_W-1:0] change_set,
    input wire [                        `BSK_L1_WAY_W-1:0] change_way,
    input wire                                             install_valid,
    input wire [                        `BSK_L1_SET_W-1:0] install_set,
    input wire [                        `BSK_L1_WAY_W-1:0] install_way,

    // MSHR lookup and allocation
    output wire [2*`BSK_L1_SET_W-1:0] s2_set,
    output wire [                1:0] miss_block
);

  localparam WAYS = `BSK_L1_WAYS;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam TW = `BSK_L1_TAG_W;
  localparam MW = `BSK_MESI_W;
  localparam SETS = `BSK_L1_SETS;

  // Track loads from the tag read
  reg [1:0] s2_track_reg;
  reg [2*SW-1:0] s2_set_reg;
  reg [2*SETS-1:0] s2_row_reg;
  reg [1:0] s2_cancel_reg;
  reg [1:0] s3_track_reg;
  reg [2*SW-1:0] s3_set_reg;
  reg [1:0] s3_cancel_reg;
  reg [1:0] s4_cancel_reg;
  reg [1:0] s3_hit_reg;
  reg [1:0] s4_hit_reg;
  reg [2*WW-1:0] s3_way_reg;
  reg [2*WW-1:0] s4_way_reg;
  reg [2*WAYS-1:0] s2_ways_reg;
  reg [2*WAYS-1:0] s3_ways_reg;
  reg [2*WAYS-1:0] s4_ways_reg;

  // Read the load pipe tag copies
  wire [2*WAYS*TW-1:0] lp_tags;
  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_lp_tags
      bsk_l1_tags u_tags (
          .clk    (clk),
          .rd_en  (s_lp_s1_valid[pipe]),
          .rd_set (s_lp_s1_set[pipe*SW+:SW]),
          .rd_tags(lp_tags[pipe*WAYS*TW+:WAYS*TW]),
          .wr_en  (tag_wr_en),
          .wr_set (tag_wr_set),
          .wr_way (tag_wr_way),
          .wr_tag (tag_wr_tag)
      );
    end
  endgenerate

  // Decode the S1 sets
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_row
      always @(posedge clk) begin
        s2_row_reg[pipe*SETS+:SETS] <= {{(SETS - 1) {1'b0}}, 1'b1} << s_lp_s1_set[pipe*SW+:SW];
      end
    end
  endgenerate

  // Reduce the late inputs through trees of three-input gates
  // Synthesis maps for area, because it sees every input arrive at the clock
  // edge. The levels of the line state and tag trees are kept as nets, so that
  // mapping starts from shallow NAND and NOR trees instead of wide OR gates.
  localparam LANES = 2 * WAYS;
  localparam VALID_L1 = (SETS + 2) / 3;
  localparam VALID_L2 = (VALID_L1 + 2) / 3;
  localparam VALID_L3 = (VALID_L2 + 2) / 3;
  localparam TAG_L1 = (TW + 2) / 3;
  localparam TAG_L2 = (TAG_L1 + 2) / 3;
  localparam TAG_L3 = (TAG_L2 + 1) / 2;

  // Find the valid ways of each S2 set
  // The set is decoded one cycle early, so a line state meets its select in
  // the first gate.
  (* keep *) reg [LANES*SETS-1:0] lp_set_clear;
  (* keep *) reg [LANES*VALID_L1-1:0] lp_valid_l1;
  (* keep *) reg [LANES*VALID_L2-1:0] lp_clear_l2;
  (* keep *) reg [LANES*VALID_L3-1:0] lp_valid_l3;
  always @* begin : p_lp_valid
    integer lane;
    integer i;
    integer k;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (i = 0; i < SETS; i = i + 1) begin
        lp_set_clear[lane*SETS+i] = !(s2_row_reg[(lane/WAYS)*SETS+i] &&
            (line_state[(i*WAYS+lane%WAYS)*MW+:MW] != `BSK_MESI_I));
      end
      for (i = 0; i < VALID_L1; i = i + 1) begin
        lp_valid_l1[lane*VALID_L1+i] = 1'b0;
        for (k = 3 * i; k < 3 * i + 3 && k < SETS; k = k + 1) begin
          lp_valid_l1[lane*VALID_L1+i] = lp_valid_l1[lane*VALID_L1+i] || !lp_set_clear[lane*SETS+k];
        end
      end
      for (i = 0; i < VALID_L2; i = i + 1) begin
        lp_clear_l2[lane*VALID_L2+i] = 1'b1;
        for (k = 3 * i; k < 3 * i + 3 && k < VALID_L1; k = k + 1) begin
          lp_clear_l2[lane*VALID_L2+i] = lp_clear_l2[lane*VALID_L2+i] &&
              !lp_valid_l1[lane*VALID_L1+k];
        end
      end
      for (i = 0; i < VALID_L3; i = i + 1) begin
        lp_valid_l3[lane*VALID_L3+i] = 1'b0;
        for (k = 3 * i; k < 3 * i + 3 && k < VALID_L2; k = k + 1) begin
          lp_valid_l3[lane*VALID_L3+i] = lp_valid_l3[lane*VALID_L3+i] ||
              !lp_clear_l2[lane*VALID_L2+k];
        end
      end
    end
  end

  // Compare load tags in S2
  (* keep *) reg [LANES*TW-1:0] lp_tag_diff;
  (* keep *) reg [LANES*TAG_L1-1:0] lp_tag_same_l1;
  (* keep *) reg [LANES*TAG_L2-1:0] lp_tag_diff_l2;
  (* keep *) reg [LANES*TAG_L3-1:0] lp_tag_same_l3;
  always @* begin : p_lp_tag
    integer lane;
    integer i;
    integer k;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lp_tag_diff[lane*TW+:TW] = lp_tags[lane*TW+:TW] ^ s_lp_s2_ptag[(lane/WAYS)*TW+:TW];
      for (i = 0; i < TAG_L1; i = i + 1) begin
        lp_tag_same_l1[lane*TAG_L1+i] = 1'b1;
        for (k = 3 * i; k < 3 * i + 3 && k < TW; k = k + 1) begin
          lp_tag_same_l1[lane*TAG_L1+i] = lp_tag_same_l1[lane*TAG_L1+i] && !lp_tag_diff[lane*TW+k];
        end
      end
      for (i = 0; i < TAG_L2; i = i + 1) begin
        lp_tag_diff_l2[lane*TAG_L2+i] = 1'b0;
        for (k = 3 * i; k < 3 * i + 3 && k < TAG_L1; k = k + 1) begin
          lp_tag_diff_l2[lane*TAG_L2+i] = lp_tag_diff_l2[lane*TAG_L2+i] ||
              !lp_tag_same_l1[lane*TAG_L1+k];
        end
      end
      for (i = 0; i < TAG_L3; i = i + 1) begin
        lp_tag_same_l3[lane*TAG_L3+i] = 1'b1;
        for (k = 2 * i; k < 2 * i + 2 && k < TAG_L2; k = k + 1) begin
          lp_tag_same_l3[lane*TAG_L3+i] = lp_tag_same_l3[lane*TAG_L3+i] &&
              !lp_tag_diff_l2[lane*TAG_L2+k];
        end
      end
    end
  end

  // Match a valid way with an equal tag
  (* keep *) reg [LANES-1:0] lp_match;
  always @* begin : p_lp_match
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lp_match[lane] = (&lp_tag_same_l3[lane*TAG_L3+:TAG_L3]) &&
          (|lp_valid_l3[lane*VALID_L3+:VALID_L3]);
    end
  end

  // Report the highest matching way
  always @* begin : p_lp_hit
    integer p;
    integer w;
    reg [WAYS-1:0] match;
    for (p = 0; p < 2; p = p + 1) begin
      match = lp_match[p*WAYS+:WAYS];
      s_lp_s2_hit[p] = s_lp_s2_valid[p] && (|match);
      s_lp_s2_way[p*WW+:WW] = {WW{1'b0}};
      for (w = 1; w < WAYS; w = w + 1) begin
        if (match[w] && !(|(match >> (w + 1)))) begin
          s_lp_s2_way[p*WW+:WW] = s_lp_s2_way[p*WW+:WW] | w[WW-1:0];
        end
      end
    end
  end

  // Cancel on a set change after the tag read
  // A change in the S1 cycle counts as well, because the tag RAM returns the
  // tags from before a write in the cycle of the read. A hit is cancelled only
  // by a change to its own way, a miss by any change to the set.
  // The fill install is a second change, from its own state write port.
  // Pass the change fields as arguments, because an event-driven simulator
  // re-evaluates a continuous assignment only when a function argument changes.
  function automatic [WAYS-1:0] changed_ways;
    input [SW-1:0] set;
    input change_hit;
    input [SW-1:0] change_at;
    input [WW-1:0] change_in;
    input install_hit;
    input [SW-1:0] install_at;
    input [WW-1:0] install_in;
    begin
      changed_ways = {WAYS{1'b0}};
      if (change_hit && (change_at == set)) begin
        changed_ways[change_in] = 1'b1;
      end
      if (install_hit && (install_at == set)) begin
        changed_ways[install_in] = 1'b1;
      end
    end
  endfunction

  wire [2*WAYS-1:0] s1_ways;
  wire [2*WAYS-1:0] s2_ways;
  wire [2*WAYS-1:0] s3_ways;
  wire [1:0] s1_change;
  wire [1:0] s2_change;
  wire [1:0] s3_change;
  (* keep *) wire [1:0] miss_change_hit;
  (* keep *) wire [1:0] miss_install_hit;
  genvar p_index;
  generate
    for (p_index = 0; p_index < 2; p_index = p_index + 1) begin : g_change
      assign s1_ways[p_index*WAYS+:WAYS] = changed_ways(
          s_lp_s1_set[p_index*SW+:SW],
          change_valid,
          change_set,
          change_way,
          install_valid,
          install_set,
          install_way
      );
      assign s2_ways[p_index*WAYS+:WAYS] = changed_ways(
          s2_set_reg[p_index*SW+:SW],
          change_valid,
          change_set,
          change_way,
          install_valid,
          install_set,
          install_way
      );
      assign s3_ways[p_index*WAYS+:WAYS] = changed_ways(
          s3_set_reg[p_index*SW+:SW],
          change_valid,
          change_set,
          change_way,
          install_valid,
          install_set,
          install_way
      );
      assign s1_change[p_index] = |s1_ways[p_index*WAYS+:WAYS];
      assign s2_change[p_index] = |s2_ways[p_index*WAYS+:WAYS];
      assign s3_change[p_index] = |s3_ways[p_index*WAYS+:WAYS];
      assign miss_change_hit[p_index] = change_set == s_lp_s3_miss_set[p_index*SW+:SW];
      assign miss_install_hit[p_index] = install_set == s_lp_s3_miss_set[p_index*SW+:SW];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_track_reg <= 2'b00;
      s2_cancel_reg <= 2'b00;
      s3_track_reg <= 2'b00;
      s3_cancel_reg <= 2'b00;
      s4_cancel_reg <= 2'b00;
      s3_hit_reg <= 2'b00;
      s4_hit_reg <= 2'b00;
    end else begin
      s2_track_reg <= s_lp_s1_valid;
      s2_cancel_reg <= s_lp_s1_valid & s1_change;
      s3_track_reg <= s2_track_reg;
      s3_cancel_reg <= s2_track_reg & (s2_cancel_reg | s2_change);
      s4_cancel_reg <= s3_track_reg & (s3_cancel_reg | s3_change);
      s3_hit_reg <= s_lp_s2_hit;
      s4_hit_reg <= s3_hit_reg;
    end
  end

  always @(posedge clk) begin
    s2_set_reg  <= s_lp_s1_set;
    s3_set_reg  <= s2_set_reg;
    s3_way_reg  <= s_lp_s2_way;
    s4_way_reg  <= s3_way_reg;
    s2_ways_reg <= s1_ways;
    s3_ways_reg <= s2_ways_reg | s2_ways;
    s4_ways_reg <= s3_ways_reg | s3_ways;
  end

  generate
    for (p_index = 0; p_index < 2; p_index = p_index + 1) begin : g_cancel
      assign s_lp_s4_cancel[p_index] = s4_cancel_reg[p_index] && (!s4_hit_reg[p_index] ||
          s4_ways_reg[p_index*WAYS+s4_way_reg[p_index*WW+:WW]]);
    end
  endgenerate

  assign s2_set = s2_set_reg;
  // Block misses to a set that changes
  // The change strobe arrives last, so the other terms are kept as a net of
  // their own and the strobe meets them at the last gate.
  (* keep *) wire [1:0] miss_early;
  assign miss_early = (s3_cancel_reg & s3_track_reg) | ({2{install_valid}} & miss_install_hit);
  assign miss_block = miss_early | ({2{change_valid}} & miss_change_hit);

endmodule
