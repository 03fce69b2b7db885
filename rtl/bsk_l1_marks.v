// L1 line marks

`include "bsk_defines.vh"

module bsk_l1_marks (
    input wire clk,
    input wire rst_n,

    // Stage-2 set
    input  wire [`BSK_L1_SET_W-1:0] c2_set,
    output reg  [ `BSK_L1_WAYS-1:0] way_marked,

    // Load reads, forwards and store writes
    input wire [                     1:0] touch_valid,
    input wire [     2*`BSK_L1_SET_W-1:0] touch_set,
    input wire [     2*`BSK_L1_WAY_W-1:0] touch_way,
    input wire [                     1:0] ld_forward,
    input wire [                     1:0] store_wr_valid,
    input wire [2*`BSK_L1_WORD_IDX_W-1:0] store_wr_slot,
    input wire                            sb_l1_ahead,

    // LQ pointers
    input wire [`BSK_LQ_PTR_W-1:0] lq_tail,
    input wire [`BSK_LQ_PTR_W-1:0] lq_commit
);

  localparam WAYS = `BSK_L1_WAYS;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam SLOTS = `BSK_L1_SETS * WAYS;
  localparam SLOT_W = `BSK_L1_WORD_IDX_W;
  localparam LQP = `BSK_LQ_PTR_W;

  // Planes of the current and the previous generation
  reg [SLOTS-1:0] mark0_reg;
  reg [SLOTS-1:0] mark1_reg;
  reg [1:0] forward_reg;
  reg [1:0] late_reg;
  reg plane_reg;
  reg [LQP-1:0] start_reg;

  // Advance once every load dispatched before this generation has committed
  // The start pointer is at most 256 entries ahead of lq_commit, so a distance
  // below 256 never reads as reached early.
  wire [LQP-1:0] commit_distance = lq_commit - start_reg;
  wire advance = !commit_distance[LQP-1];

  // Mark a store write only while a load that forwarded may be live
  // A load that forwards from a store already in the L1 sees sb_l1_ahead high,
  // and then every eviction writes its row until that load has committed.
  wire forward_now = |ld_forward;
  wire forward_live = (|forward_reg) || forward_now;
  wire late_live = (|late_reg) || (forward_now && sb_l1_ahead);

  // Collect this cycle's reads and writes
  reg [SLOTS-1:0] mark_set;
  always @* begin : p_mark_set
    integer t;
    mark_set = {SLOTS{1'b0}};
    for (t = 0; t < 2; t = t + 1) begin
      if (touch_valid[t]) mark_set[{touch_set[t*SW+:SW], touch_way[t*WW+:WW]}] = 1'b1;
      if (store_wr_valid[t] && forward_live) mark_set[store_wr_slot[t*SLOT_W+:SLOT_W]] = 1'b1;
    end
  end

  // Set marks in the current plane and clear the other one on an advance
  always @(posedge clk) begin
    if (!rst_n) begin
      mark0_reg   <= {SLOTS{1'b0}};
      mark1_reg   <= {SLOTS{1'b0}};
      forward_reg <= 2'b00;
      late_reg    <= 2'b00;
      plane_reg   <= 1'b0;
      start_reg   <= {LQP{1'b0}};
    end else begin
      mark0_reg <= (advance && plane_reg) ? {SLOTS{1'b0}} :
          plane_reg ? mark0_reg : (mark0_reg | mark_set);
      mark1_reg <= (advance && !plane_reg) ? {SLOTS{1'b0}} :
          plane_reg ? (mark1_reg | mark_set) : mark1_reg;
      if (advance) begin
        forward_reg[!plane_reg] <= 1'b0;
        late_reg[!plane_reg] <= 1'b0;
        plane_reg <= !plane_reg;
        start_reg <= lq_tail;
      end
      if (forward_now) begin
        forward_reg[plane_reg] <= 1'b1;
        if (sb_l1_ahead) late_reg[plane_reg] <= 1'b1;
      end
    end
  end

  // Read the marks of the stage-2 set
  // A read or write of the slot in this cycle counts as well.
  always @* begin : p_marked
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      way_marked[w] = late_live || mark0_reg[{c2_set, w[WW-1:0]}] ||
          mark1_reg[{c2_set, w[WW-1:0]}] || mark_set[{c2_set, w[WW-1:0]}];
    end
  end

endmodule
