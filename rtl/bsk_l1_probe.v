// L1 store probe lookup

`include "bsk_defines.vh"

module bsk_l1_probe (
    input wire clk,
    input wire rst_n,

    // Store probe
    input  wire                     s_pf_s1_valid,
    input  wire [`BSK_L1_SET_W-1:0] s_pf_s1_set,
    input  wire                     s_pf_s2_valid,
    input  wire [`BSK_L1_TAG_W-1:0] s_pf_s2_ptag,
    output wire                     s_pf_s2_hit,
    output wire [  `BSK_MESI_W-1:0] s_pf_s2_state,
    input  wire                     s_pf_s3_valid,
    input  wire [`BSK_L1_SET_W-1:0] s_pf_s3_set,
    input  wire                     s_pf_s3_upgrade,

    // Tag write and line state
    input wire                                             tag_wr_en,
    input wire [                        `BSK_L1_SET_W-1:0] tag_wr_set,
    input wire [                        `BSK_L1_WAY_W-1:0] tag_wr_way,
    input wire [                        `BSK_L1_TAG_W-1:0] tag_wr_tag,
    input wire [`BSK_L1_SETS*`BSK_L1_WAYS*`BSK_MESI_W-1:0] line_state,
    input wire                                             change_valid,
    input wire [                        `BSK_L1_SET_W-1:0] change_set,
    input wire                                             install_valid,
    input wire [                        `BSK_L1_SET_W-1:0] install_set,

    // Ownership hint to the MSHR file
    output wire [`BSK_L1_SET_W-1:0] s2_set,
    output wire                     probe_valid,
    output wire [`BSK_L1_WAY_W-1:0] probe_way
);

  localparam WAYS = `BSK_L1_WAYS;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam TW = `BSK_L1_TAG_W;
  localparam MW = `BSK_MESI_W;
  localparam SETS = `BSK_L1_SETS;

  // Track the store probe
  reg pf_s2_track_reg;
  reg [SW-1:0] pf_s2_set_reg;
  reg [SETS-1:0] pf_s2_row_reg;
  reg pf_s2_cancel_reg;
  reg [SW-1:0] pf_s3_set_reg;
  reg pf_s3_cancel_reg;
  reg pf_s3_hit_reg;
  reg [MW-1:0] pf_s3_state_reg;
  reg [WW-1:0] pf_s3_way_reg;

  // Read and compare the probe tag copy
  wire [WAYS*TW-1:0] pf_tags;
  bsk_l1_tags u_pf_tags (
      .clk    (clk),
      .rd_en  (s_pf_s1_valid),
      .rd_set (s_pf_s1_set),
      .rd_tags(pf_tags),
      .wr_en  (tag_wr_en),
      .wr_set (tag_wr_set),
      .wr_way (tag_wr_way),
      .wr_tag (tag_wr_tag)
  );

  // Select the line states of the S2 set
  // The set is decoded one cycle early, so the late line states pass only an
  // AND-OR tree on their way to the hit and state outputs.
  reg [WAYS*MW-1:0] pf_states;
  always @* begin : p_pf_states
    integer set;
    pf_states = {WAYS * MW{1'b0}};
    for (set = 0; set < SETS; set = set + 1) begin
      pf_states = pf_states | ({WAYS * MW{pf_s2_row_reg[set]}} & line_state[set*WAYS*MW+:WAYS*MW]);
    end
  end

  // Match every way
  wire [WAYS-1:0] pf_match;
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_match
      assign pf_match[way] = (pf_tags[way*TW+:TW] == s_pf_s2_ptag) &&
          (pf_states[way*MW+:MW] != `BSK_MESI_I);
    end
  endgenerate

  // Pick the highest matching way, or way 0 on a miss
  reg [WAYS-1:0] pf_pick;
  reg [  WW-1:0] pf_way;
  reg [  MW-1:0] pf_state;
  always @* begin : p_pf_pick
    integer w;
    pf_pick = {WAYS{1'b0}};
    pf_pick[0] = !(|pf_match[WAYS-1:1]);
    for (w = 1; w < WAYS; w = w + 1) begin
      pf_pick[w] = pf_match[w] && !(|(pf_match >> (w + 1)));
    end
    pf_way   = {WW{1'b0}};
    pf_state = {MW{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      pf_way   = pf_way | ({WW{pf_pick[w]}} & w[WW-1:0]);
      pf_state = pf_state | ({MW{pf_pick[w]}} & pf_states[w*MW+:MW]);
    end
  end

  wire pf_hit = s_pf_s2_valid && (|pf_match);
  assign s_pf_s2_hit   = pf_hit;
  assign s_pf_s2_state = pf_hit ? pf_state : `BSK_MESI_I;

  // Cancel on a set change after the tag read
  wire pf_s1_change = (change_valid && (change_set == s_pf_s1_set)) ||
      (install_valid && (install_set == s_pf_s1_set));
  wire pf_s2_change = (change_valid && (change_set == pf_s2_set_reg)) ||
      (install_valid && (install_set == pf_s2_set_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_s2_track_reg <= 1'b0;
      pf_s2_cancel_reg <= 1'b0;
      pf_s3_cancel_reg <= 1'b0;
      pf_s3_hit_reg <= 1'b0;
    end else begin
      pf_s2_track_reg <= s_pf_s1_valid;
      pf_s2_cancel_reg <= s_pf_s1_valid && pf_s1_change;
      pf_s3_cancel_reg <= pf_s2_track_reg && (pf_s2_cancel_reg || pf_s2_change);
      pf_s3_hit_reg <= pf_hit;
    end
  end

  always @(posedge clk) begin
    pf_s2_set_reg   <= s_pf_s1_set;
    pf_s2_row_reg   <= {{(SETS - 1) {1'b0}}, 1'b1} << s_pf_s1_set;
    pf_s3_set_reg   <= pf_s2_set_reg;
    pf_s3_state_reg <= pf_state;
    pf_s3_way_reg   <= pf_way;
  end

  // Keep only hints that still match the S2 lookup
  // The change strobe arrives last, so the rest of the hint is kept as a net
  // of its own and the strobe meets it at the last gate.
  (* keep *) wire pf_s3_change_hit, pf_s3_install_hit, pf_s3_hint;
  assign pf_s3_change_hit = change_set == s_pf_s3_set;
  assign pf_s3_install_hit = install_set == s_pf_s3_set;
  assign pf_s3_hint = s_pf_s3_valid && !pf_s3_cancel_reg && (s_pf_s3_set == pf_s3_set_reg) &&
      !(install_valid && pf_s3_install_hit) &&
      (s_pf_s3_upgrade ? (pf_s3_hit_reg && (pf_s3_state_reg == `BSK_MESI_S)) : !pf_s3_hit_reg);
  assign probe_valid = pf_s3_hint && !(change_valid && pf_s3_change_hit);
  assign probe_way = pf_s3_way_reg;
  assign s2_set = pf_s2_set_reg;

endmodule
