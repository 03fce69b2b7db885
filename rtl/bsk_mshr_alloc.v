// L1 miss allocation

`include "bsk_defines.vh"

module bsk_mshr_alloc (
    input wire                 rst_n,
    input wire [`BSK_MSHR_W:0] mode_mshr_cap,

    // Entry state
    input wire [`BSK_MSHR_N-1:0] busy_reg,
    input wire [`BSK_MSHR_N-1:0] wake_reg,
    input wire [`BSK_MSHR_N-1:0] err_reg,
    input wire [  `BSK_MSHR_W:0] occupied_count_reg,
    input wire                   uc_busy_reg,

    // Tag-stage matches and allocations of the previous cycle
    input wire [              2:0] s3_hit_reg,
    input wire [3*`BSK_MSHR_W-1:0] s3_id_reg,
    input wire [              1:0] last_valid_reg,
    input wire [2*`BSK_LINE_W-1:0] last_line_reg,
    input wire [2*`BSK_MSHR_W-1:0] last_id_reg,

    // Entry kept for the oldest refused load
    input wire                   keep_valid_reg,
    input wire [`BSK_LINE_W-1:0] keep_line_reg,

    // Load misses in S3
    input  wire [              1:0] miss_valid,
    input  wire [2*`BSK_LINE_W-1:0] miss_line,
    input  wire [              1:0] miss_unique,
    input  wire [              1:0] miss_block,
    output wire [              1:0] miss_ack,
    output wire [2*`BSK_MSHR_W-1:0] miss_id,
    output wire [              1:0] line_alloc,

    // Other requesters
    input wire                     probe_valid,
    input wire [  `BSK_LINE_W-1:0] probe_line,
    input wire                     probe_upgrade,
    input wire [`BSK_L1_WAY_W-1:0] probe_way,
    input wire                     lane_alloc_valid,
    input wire [  `BSK_LINE_W-1:0] lane_alloc_line,
    input wire                     lane_alloc_upgrade,
    input wire [`BSK_L1_WAY_W-1:0] lane_alloc_way,
    input wire                     s_uc_valid,
    input wire                     s_ucl_valid,

    // Choice
    output reg  [  `BSK_MSHR_W-1:0] slot_a,
    output reg  [  `BSK_MSHR_W-1:0] slot_b,
    output wire                     slot_a_ok,
    output wire                     budget_one,
    output wire                     wake_free,
    output wire                     uc_ok,
    output wire                     uc_take,
    output wire                     ucl_take,
    output wire                     lane_take,
    output wire                     probe_take,
    output wire [`BSK_L1_SET_W-1:0] other_set,
    output wire [`BSK_L1_WAY_W-1:0] other_way,
    output wire                     alloc_a,
    output wire                     alloc_b,
    output reg  [  `BSK_LINE_W-1:0] alloc_a_line,
    output reg  [  `BSK_LINE_W-1:0] alloc_b_line,
    output reg  [              1:0] alloc_a_kind,
    output reg  [              1:0] alloc_b_kind
);

  localparam N = `BSK_MSHR_N;
  localparam IW = `BSK_MSHR_W;
  localparam LW = `BSK_LINE_W;
  // Lookup port of the store probe
  localparam LOOK_PROBE = 2;

  // Request kinds
  localparam KIND_READ = 2'd0;
  localparam KIND_OWN = 2'd1;
  localparam KIND_UPGRADE = 2'd2;
  localparam KIND_UNCACHED = 2'd3;

  // Find free entries
  // An entry is free once its wake is out. Free entries without an error
  // record are taken first, so that a record lives as long as possible.
  wire [N-1:0] free = ~(busy_reg | wake_reg);
  wire [N-1:0] clean_free = free & ~err_reg;
  wire [N-1:0] pool = (|clean_free) ? clean_free : free;
  always @* begin : p_slots
    integer i;
    slot_a = {IW{1'b0}};
    slot_b = {IW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (pool[i]) begin
        slot_a = i[IW-1:0];
      end
    end
    for (i = 0; i < N; i = i + 1) begin
      if (pool[i]) begin
        slot_b = i[IW-1:0];
      end
    end
  end
  assign slot_a_ok = |pool;
  wire slot_b_ok = slot_a_ok && (slot_b != slot_a);

  // Apply the mode cap
  wire [IW:0] cap = ((mode_mshr_cap == {(IW + 1) {1'b0}}) || (mode_mshr_cap > N[IW:0])) ?
      N[IW:0] : mode_mshr_cap;
  assign budget_one = occupied_count_reg < cap;
  wire budget_two = (occupied_count_reg + 1'b1) < cap;
  wire room_one = slot_a_ok && budget_one;
  wire room_two = slot_b_ok && budget_two;

  // Keep one entry for the holder's line
  // The hint and a load miss on another line leave one free entry behind. Two
  // such allocations would need three entries, which are not counted here.
  wire [1:0] keep_match = {miss_line[LW+:LW] == keep_line_reg, miss_line[0+:LW] == keep_line_reg};
  wire [1:0] keep_use = keep_match | {2{!keep_valid_reg}};
  wire probe_room = keep_valid_reg ? room_two : room_one;
  assign wake_free = probe_room && rst_n;

  // Choose the single other allocation
  // The drain lane comes first, then the uncached store, the uncached load and
  // the probe hint. The hint is dropped when a load misses on its line in the
  // same cycle.
  wire other_ok = slot_a_ok && budget_one && rst_n;
  assign uc_ok = other_ok && !lane_alloc_valid && !uc_busy_reg;
  assign ucl_take = s_ucl_valid && uc_ok && !s_uc_valid;
  assign uc_take = (s_uc_valid && uc_ok) || ucl_take;
  wire probe_clash = (miss_valid[0] && (miss_line[0+:LW] == probe_line)) ||
      (miss_valid[1] && (miss_line[LW+:LW] == probe_line)) ||
      (last_valid_reg[0] && (last_line_reg[0+:LW] == probe_line)) ||
      (last_valid_reg[1] && (last_line_reg[LW+:LW] == probe_line));
  assign probe_take = probe_valid && !s3_hit_reg[LOOK_PROBE] && !probe_clash && probe_room &&
      rst_n && !lane_alloc_valid && !uc_take;
  assign lane_take = lane_alloc_valid && other_ok;
  wire other_take = lane_take || uc_take || probe_take;
  wire other_line_kind = lane_take || probe_take;
  wire [LW-1:0] other_line = lane_take ? lane_alloc_line : probe_line;
  wire [1:0] other_kind = lane_take ? (lane_alloc_upgrade ? KIND_UPGRADE : KIND_OWN) :
      uc_take ? KIND_UNCACHED : (probe_upgrade ? KIND_UPGRADE : KIND_OWN);
  assign other_way = lane_take ? lane_alloc_way : probe_way;
  assign other_set = other_line[`BSK_L1_SET_W-1:0];

  // Merge or allocate load misses
  reg [1:0] merged;
  reg [1:0] need;
  reg share;
  reg [1:0] first_ok;
  reg second_ok;
  reg [1:0] load_new;
  reg alloc_a_load;
  reg alloc_b_load;
  reg [LW-1:0] miss_line_p;
  reg [LW-1:0] first_line;
  reg [1:0] first_kind;
  always @* begin : p_loads
    integer r;
    for (r = 0; r < 2; r = r + 1) begin
      miss_line_p = miss_line[r*LW+:LW];
      merged[r]   = 1'b0;
      if (s3_hit_reg[r] && busy_reg[s3_id_reg[r*IW+:IW]]) begin
        merged[r] = 1'b1;
      end
      if (last_valid_reg[0] && (last_line_reg[0+:LW] == miss_line_p)) begin
        merged[r] = 1'b1;
      end
      if (last_valid_reg[1] && (last_line_reg[LW+:LW] == miss_line_p)) begin
        merged[r] = 1'b1;
      end
      if (other_take && other_line_kind && (other_line == miss_line_p)) begin
        merged[r] = 1'b1;
      end
      need[r] = miss_valid[r] && !miss_block[r] && !merged[r] && rst_n;
    end
    share = need[0] && need[1] && (miss_line[0+:LW] == miss_line[LW+:LW]);

    // Loads get slot B behind another allocation, else slots A and B
    for (r = 0; r < 2; r = r + 1) begin
      if (other_take) begin
        first_ok[r] = keep_use[r] && room_two;
      end else begin
        first_ok[r] = keep_use[r] ? room_one : room_two;
      end
    end
    second_ok = !other_take && room_two && (|keep_use);

    load_new[0] = need[0] && first_ok[0];
    load_new[1] = need[1] && !share && (load_new[0] ? second_ok : first_ok[1]);

    // Map load allocations onto the two slots
    first_line = load_new[0] ? miss_line[0+:LW] : miss_line[LW+:LW];
    first_kind = (load_new[0] ? (miss_unique[0] || (share && miss_unique[1])) : miss_unique[1]) ?
        KIND_OWN : KIND_READ;
    if (other_take) begin
      alloc_a_load = 1'b0;
      alloc_a_line = other_line;
      alloc_a_kind = other_kind;
      alloc_b_load = |load_new;
      alloc_b_line = first_line;
      alloc_b_kind = first_kind;
    end else begin
      alloc_a_load = |load_new;
      alloc_a_line = first_line;
      alloc_a_kind = first_kind;
      alloc_b_load = &load_new;
      alloc_b_line = miss_line[LW+:LW];
      alloc_b_kind = miss_unique[1] ? KIND_OWN : KIND_READ;
    end
  end

  // Answer the S3 slots for each pair of miss valids
  // The miss valids come late from the S3 access checks. Each pair's answer is
  // formed from early signals, so the valids only select one of the four.
  wire [LW-1:0] miss_line_0 = miss_line[0+:LW];
  wire [LW-1:0] miss_line_1 = miss_line[LW+:LW];
  wire same_line = miss_line_0 == miss_line_1;
  wire last_clash = (last_valid_reg[0] && (last_line_reg[0+:LW] == probe_line)) ||
      (last_valid_reg[1] && (last_line_reg[LW+:LW] == probe_line));
  wire probe_ready = probe_valid && !s3_hit_reg[LOOK_PROBE] && probe_room && rst_n &&
      !lane_alloc_valid && !uc_take;
  wire [1:0] probe_match = {miss_line_1 == probe_line, miss_line_0 == probe_line};
  wire [1:0] lane_match = {miss_line_1 == lane_alloc_line, miss_line_0 == lane_alloc_line};

  // Merge on the tag stage and the last allocations
  reg [1:0] early_merged;
  reg [IW-1:0] early_id[0:1];
  always @* begin : p_early_merge
    integer r;
    for (r = 0; r < 2; r = r + 1) begin
      early_merged[r] = s3_hit_reg[r] && busy_reg[s3_id_reg[r*IW+:IW]];
      early_id[r] = s3_id_reg[r*IW+:IW];
      if (last_valid_reg[0] && (last_line_reg[0+:LW] == miss_line[r*LW+:LW])) begin
        early_merged[r] = 1'b1;
        early_id[r] = last_id_reg[0+:IW];
      end
      if (last_valid_reg[1] && (last_line_reg[LW+:LW] == miss_line[r*LW+:LW])) begin
        early_merged[r] = 1'b1;
        early_id[r] = last_id_reg[IW+:IW];
      end
    end
  end

  wire [4*2-1:0] pair_ack;
  wire [4*2*IW-1:0] pair_id;
  genvar pair;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      localparam [1:0] VALID = pair;

      // Take the probe unless a valid miss shares its line
      wire clash = (VALID[0] && probe_match[0]) || (VALID[1] && probe_match[1]) || last_clash;
      wire take_probe = probe_ready && !clash;
      wire take_other = lane_take || uc_take || take_probe;
      wire [1:0] other_match = lane_take ? lane_match : (take_probe ? probe_match : 2'b00);

      // Merge or allocate
      wire [1:0] merge = early_merged | other_match;
      wire [IW-1:0] merge_id_0 = other_match[0] ? slot_a : early_id[0];
      wire [IW-1:0] merge_id_1 = other_match[1] ? slot_a : early_id[1];
      wire [1:0] want = VALID & ~miss_block & ~merge & {2{rst_n}};
      wire both = want[0] && want[1] && same_line;
      wire [1:0] ok_first = take_other ? (keep_use & {2{room_two}}) :
          ((keep_use & {2{room_one}}) | (~keep_use & {2{room_two}}));
      wire ok_second = !take_other && room_two && (|keep_use);
      wire [IW-1:0] slot_first = take_other ? slot_b : slot_a;
      wire new_0 = want[0] && ok_first[0];
      wire new_1 = want[1] && !both && (new_0 ? ok_second : ok_first[1]);

      // Answer both slots
      assign pair_ack[pair*2+:2] = VALID & ~miss_block & {2{rst_n}} &
          (merge | {new_1 || (both && new_0), new_0});
      assign pair_id[pair*2*IW+:IW] = new_0 ? slot_first : merge_id_0;
      assign pair_id[pair*2*IW+IW+:IW] = !want[1] ? merge_id_1 :
          (!both && new_0) ? slot_b : slot_first;
    end
  endgenerate

  // Select the answer by the miss valids
  assign miss_ack = pair_ack[miss_valid*2+:2];
  assign miss_id  = pair_id[miss_valid*2*IW+:2*IW];

  // Count line requests allocated this cycle
  assign alloc_a  = other_take || alloc_a_load;
  assign alloc_b  = alloc_b_load;
  wire alloc_a_line_kind = alloc_a && (alloc_a_kind != KIND_UNCACHED);
  assign line_alloc = {alloc_a_line_kind && alloc_b, alloc_a_line_kind ^ alloc_b};

endmodule
