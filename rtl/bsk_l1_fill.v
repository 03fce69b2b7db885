// L1 fill engine

`include "bsk_defines.vh"

module bsk_l1_fill (
    input wire clk,
    input wire rst_n,

    // Way flush requests
    input  wire                     s_fl_valid,
    output wire                     s_fl_ready,
    input  wire [`BSK_L1_SET_W-1:0] s_fl_set,
    input  wire [`BSK_L1_WAY_W-1:0] s_fl_way,
    output reg                      m_fl_done_valid,

    // MSHR fills
    input  wire                     fill_valid,
    input  wire [  `BSK_MSHR_W-1:0] fill_id,
    input  wire [  `BSK_LINE_W-1:0] fill_line,
    input  wire                     fill_upgrade,
    input  wire [ `BSK_GRANT_W-1:0] fill_state,
    input  wire [`BSK_L1_WAY_W-1:0] fill_way,
    output wire                     fill_take,
    output wire                     fill_done,
    output wire [  `BSK_MSHR_W-1:0] fill_done_id,
    output wire                     fill_defer,
    output wire [  `BSK_MSHR_W-1:0] fill_defer_id,
    output wire                     fill_rd_en,
    output wire [  `BSK_MSHR_W-1:0] fill_rd_id,
    output wire                     fill_rd_beat,
    output wire                     fill_rd_hold,
    input  wire [  `BSK_BEAT_W-1:0] fill_rd_data,
    input  wire                     take_block,

    // Control pipe
    output wire       fill_op_req,
    output wire [1:0] fill_op,
    input  wire       fill_picked,
    output wire       flush_req,

    // Fill in the victim pass
    output reg [  `BSK_MSHR_W-1:0] v_id_reg,
    output reg [`BSK_L1_WAY_W-1:0] v_way_reg,

    // Held flush
    output reg                      flush_pending_reg,
    output reg  [`BSK_L1_SET_W-1:0] flush_set_reg,
    output reg  [`BSK_L1_WAY_W-1:0] flush_way_reg,
    output reg  [`BSK_L1_TAG_W-1:0] flush_tag_reg,
    output wire                     flush_tag_pass,
    output wire                     flush_evict_pass,

    // Stage-2 results
    input wire                                  c2_flush,
    input wire [`BSK_L1_WAYS*`BSK_L1_TAG_W-1:0] c2_tags,
    input wire                                  victim_ok,
    input wire                                  victim_retry,
    input wire                                  victim_evict_dirty,
    input wire [             `BSK_L1_WAY_W-1:0] victim_way,
    input wire                                  victim_dirty,
    input wire                                  flush_empty,
    input wire                                  flush_ok,
    input wire                                  flush_retry,

    // Snoop marks and the marks of the fill in its victim pass
    input wire                   snoop_mark_valid,
    input wire [`BSK_MSHR_W-1:0] snoop_mark_id,
    input wire                   snoop_mark_drop,
    input wire                   mark_drop,
    input wire                   mark_shared,

    // Tag write
    output wire                     tag_wr_en,
    output wire [`BSK_L1_SET_W-1:0] tag_wr_set,
    output wire [`BSK_L1_WAY_W-1:0] tag_wr_way,
    output wire [`BSK_L1_TAG_W-1:0] tag_wr_tag,

    // Install
    output wire                     inst_valid,
    output wire [  `BSK_MSHR_W-1:0] inst_id,
    output wire [`BSK_L1_SET_W-1:0] inst_set,
    output wire [`BSK_L1_WAY_W-1:0] inst_way,
    output wire [ `BSK_GRANT_W-1:0] inst_grant,
    output wire                     inst_shared,

    // Ways between victim pass and install
    output wire [                1:0] busy_valid,
    output wire [2*`BSK_L1_SET_W-1:0] busy_set,
    output wire [2*`BSK_L1_WAY_W-1:0] busy_way,

    // Whole-line bank access
    input  wire                            snoop_read,
    input  wire [  `BSK_L1_WORD_IDX_W-1:0] snoop_addr,
    input  wire                            drain_lost,
    input  wire                            load_blocked,
    input  wire                            load_starved,
    input  wire [       `BSK_L1_BANKS-1:0] maint_taken,
    output reg  [       `BSK_L1_BANKS-1:0] maint_banks,
    output wire                            maint_yield,
    output reg  [                     1:0] maint_valid,
    output reg  [                     1:0] maint_write,
    output reg  [2*`BSK_L1_WORD_IDX_W-1:0] maint_addr,
    output wire [       2*`BSK_BEAT_W-1:0] maint_wdata,
    output wire                            wbb_data_valid
);

  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam TW = `BSK_L1_TAG_W;
  localparam LW = `BSK_LINE_W;
  localparam IW = `BSK_MSHR_W;
  localparam GW = `BSK_GRANT_W;
  localparam AW = `BSK_L1_WORD_IDX_W;
  localparam BW = `BSK_BEAT_W;

  // Fill engine operations
  localparam OP_VICTIM = 2'd0;
  localparam OP_UPGRADE = 2'd2;

  // Way flush states
  localparam FLUSH_IDLE = 3'd0;
  localparam FLUSH_TAG = 3'd1;
  localparam FLUSH_EVICT = 3'd2;
  localparam FLUSH_VREAD = 3'd3;
  localparam FLUSH_VCAPTURE = 3'd4;

  reg [2:0] flush_state_reg;
  reg flush_turn_reg;
  reg drain_lost_reg;
  reg skip_take_reg;

  // Victim pass
  reg v_valid_reg;
  reg [LW-1:0] v_line_reg;
  reg [GW-1:0] v_grant_reg;

  // Write stage, the cycle after the victim pass
  reg w_valid_reg;
  reg w_line_op_reg;
  reg w_dirty_reg;
  reg w_shared_reg;
  reg [IW-1:0] w_id_reg;
  reg [LW-1:0] w_line_reg;
  reg [GW-1:0] w_grant_reg;
  reg [WW-1:0] w_way_reg;

  // Install stage
  reg i_valid_reg;
  reg i_line_op_reg;
  reg i_dirty_reg;
  reg i_shared_reg;
  reg [IW-1:0] i_id_reg;
  reg [SW-1:0] i_set_reg;
  reg [GW-1:0] i_grant_reg;
  reg [WW-1:0] i_way_reg;
  reg [`BSK_L1_BANKS-1:0] i_taken_reg;

  // Both beats of the line in flight
  reg [BW-1:0] beat0_reg;
  reg [BW-1:0] beat1_reg;

  // Take a fill when the control pipe picks it
  // A waiting flush takes the engine after each fill, and it starts only once
  // the pipeline is empty.
  wire pipe_empty = !v_valid_reg && !w_valid_reg && !i_valid_reg;
  wire flush_waits = flush_pending_reg && flush_turn_reg;
  wire take_ready = fill_valid && rst_n && (flush_state_reg == FLUSH_IDLE) && !flush_waits &&
      !take_block && !drain_lost_reg && !skip_take_reg && !load_starved;
  assign fill_op_req = take_ready;
  assign fill_op = fill_upgrade ? OP_UPGRADE : OP_VICTIM;
  assign fill_take = take_ready && fill_picked;
  wire flush_start = (flush_state_reg == FLUSH_IDLE) && flush_pending_reg && pipe_empty &&
      !fill_take && (flush_turn_reg || !fill_valid);
  assign flush_req = (flush_state_reg == FLUSH_TAG) || (flush_state_reg == FLUSH_EVICT);

  // Tell the two flush passes apart
  // The first pass reads the way's tag. The second looks the whole line up, so
  // that the MSHR query finds an outstanding upgrade, and evicts it.
  assign flush_tag_pass = c2_flush && (flush_state_reg == FLUSH_TAG);
  assign flush_evict_pass = c2_flush && (flush_state_reg == FLUSH_EVICT);

  // Read the fill buffer, beat 0 at the take and beat 1 in the victim pass
  assign fill_rd_en = fill_take || v_valid_reg;
  assign fill_rd_id = fill_take ? fill_id : v_id_reg;
  assign fill_rd_beat = !fill_take;
  assign fill_rd_hold = fill_rd_en;

  // Pass the fill down the pipeline
  // A fill that a snoop has dropped, and an upgrade, go through without bank
  // or tag writes and end at the install stage like any other. A drop mark
  // seen in the victim pass clears the line operation there, so later stages
  // check only the marks that arrive in their own cycle.
  wire v_line_op = victim_ok && !mark_drop;
  wire w_mark_drop = snoop_mark_valid && snoop_mark_drop && (snoop_mark_id == w_id_reg);
  wire w_mark_shared = snoop_mark_valid && !snoop_mark_drop && (snoop_mark_id == w_id_reg);
  wire i_mark_drop = snoop_mark_valid && snoop_mark_drop && (snoop_mark_id == i_id_reg);
  wire i_mark_shared = snoop_mark_valid && !snoop_mark_drop && (snoop_mark_id == i_id_reg);
  wire v_ends = v_valid_reg && !victim_retry;
  assign fill_defer = v_valid_reg && victim_retry;
  assign fill_defer_id = v_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v_valid_reg <= 1'b0;
      w_valid_reg <= 1'b0;
      i_valid_reg <= 1'b0;
      i_taken_reg <= {`BSK_L1_BANKS{1'b0}};
    end else begin
      v_valid_reg <= fill_take;
      w_valid_reg <= v_ends;
      i_valid_reg <= w_valid_reg;
      i_taken_reg <= maint_taken;
    end
  end

  always @(posedge clk) begin
    if (fill_take) begin
      v_id_reg <= fill_id;
      v_line_reg <= fill_line;
      v_grant_reg <= fill_state;
      v_way_reg <= fill_way;
    end
    w_id_reg <= v_id_reg;
    w_line_reg <= v_line_reg;
    w_grant_reg <= v_grant_reg;
    w_way_reg <= victim_way;
    w_line_op_reg <= v_line_op;
    w_dirty_reg <= victim_evict_dirty;
    w_shared_reg <= mark_shared;
    i_id_reg <= w_id_reg;
    i_set_reg <= w_line_reg[SW-1:0];
    i_grant_reg <= w_grant_reg;
    i_way_reg <= w_way_reg;
    i_line_op_reg <= w_line_op_reg && !w_mark_drop;
    i_dirty_reg <= w_line_op_reg && w_dirty_reg;
    i_shared_reg <= w_shared_reg || w_mark_shared;
    if (v_valid_reg) begin
      beat0_reg <= fill_rd_data;
    end
    if (w_valid_reg) begin
      beat1_reg <= fill_rd_data;
    end
  end

  // Write the tag in the write stage
  assign tag_wr_en = w_valid_reg && w_line_op_reg;
  assign tag_wr_set = w_line_reg[SW-1:0];
  assign tag_wr_way = w_way_reg;
  assign tag_wr_tag = w_line_reg[LW-1:SW];

  // Install in the install stage
  // A snoop of this cycle still drops the fill or makes it Shared.
  assign inst_valid = i_valid_reg && i_line_op_reg && !i_mark_drop;
  assign inst_id = i_id_reg;
  assign inst_set = i_set_reg;
  assign inst_way = i_way_reg;
  assign inst_grant = i_grant_reg;
  assign inst_shared = i_shared_reg || i_mark_shared;
  assign fill_done = i_valid_reg;
  assign fill_done_id = i_id_reg;

  // Report ways that other victim passes must skip
  assign busy_valid = {i_valid_reg && i_line_op_reg, w_valid_reg && w_line_op_reg};
  assign busy_set = {i_set_reg, w_line_reg[SW-1:0]};
  assign busy_way = {i_way_reg, w_way_reg};

  // Drive the two copies
  // Copy 1 is written in the write stage. A clean victim has copy 0 written
  // there too, except for the banks that loads take, which follow in the
  // install stage. A dirty one is read from copy 0 in the write stage, and
  // copy 0 is written whole a cycle later. The snoop read of copy 1 comes a
  // cycle after the snoop's stage 2, which is never the write stage, because
  // the cycle before it holds the victim pass.
  wire [AW-1:0] w_addr = {w_line_reg[SW-1:0], w_way_reg};
  wire [AW-1:0] i_addr = {i_set_reg, i_way_reg};
  wire [AW-1:0] flush_addr = {flush_set_reg, flush_way_reg};
  wire w_bank_op = w_valid_reg && w_line_op_reg;
  wire i_bank_op = i_valid_reg && i_dirty_reg;
  wire flush_read = flush_state_reg == FLUSH_VREAD;
  assign maint_yield = w_bank_op && !w_dirty_reg;
  always @* begin
    maint_valid = 2'b00;
    maint_write = 2'b00;
    maint_addr  = {w_addr, w_addr};
    maint_banks = {`BSK_L1_BANKS{1'b1}};

    // Copy 0
    if (w_bank_op) begin
      maint_valid[0] = 1'b1;
      maint_write[0] = !w_dirty_reg;
    end else if (i_bank_op) begin
      maint_valid[0] = 1'b1;
      maint_write[0] = 1'b1;
      maint_addr[0+:AW] = i_addr;
    end else if (|i_taken_reg) begin
      maint_valid[0] = 1'b1;
      maint_write[0] = 1'b1;
      maint_addr[0+:AW] = i_addr;
      maint_banks = i_taken_reg;
    end else if (flush_read) begin
      maint_valid[0] = 1'b1;
      maint_addr[0+:AW] = flush_addr;
    end

    // Copy 1
    if (snoop_read) begin
      maint_valid[1] = 1'b1;
      maint_addr[AW+:AW] = snoop_addr;
    end else if (w_bank_op) begin
      maint_valid[1] = 1'b1;
      maint_write[1] = 1'b1;
    end
  end
  assign maint_wdata = w_valid_reg ? {fill_rd_data, beat0_reg} : {beat1_reg, beat0_reg};

  // Skip a take after a load found its bank held in both copies
  // The skip waits for the next cycle in which a take could happen, so that
  // the bank cycles of the fills behind it move by one cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      skip_take_reg <= 1'b0;
    end else if (load_blocked) begin
      skip_take_reg <= 1'b1;
    end else if (!v_valid_reg) begin
      skip_take_reg <= 1'b0;
    end
  end
  assign wbb_data_valid = i_bank_op || (flush_state_reg == FLUSH_VCAPTURE);

  // Step the way flush
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_state_reg <= FLUSH_IDLE;
    end else begin
      case (flush_state_reg)
        FLUSH_IDLE: begin
          if (flush_start) begin
            flush_state_reg <= FLUSH_TAG;
          end
        end
        FLUSH_TAG: begin
          if (flush_empty) begin
            flush_state_reg <= FLUSH_IDLE;
          end else if (flush_tag_pass) begin
            flush_state_reg <= FLUSH_EVICT;
          end
        end
        FLUSH_EVICT: begin
          if (flush_ok) begin
            flush_state_reg <= victim_dirty ? FLUSH_VREAD : FLUSH_IDLE;
          end else if (flush_retry) begin
            flush_state_reg <= FLUSH_IDLE;
          end else if (flush_evict_pass) begin
            flush_state_reg <= FLUSH_TAG;
          end
        end
        FLUSH_VREAD: flush_state_reg <= FLUSH_VCAPTURE;
        default: flush_state_reg <= FLUSH_IDLE;
      endcase
    end
  end

  // Hold the flush
  always @(posedge clk) begin
    if (s_fl_valid && s_fl_ready) begin
      flush_set_reg <= s_fl_set;
      flush_way_reg <= s_fl_way;
    end
    if (flush_tag_pass) begin
      flush_tag_reg <= c2_tags[flush_way_reg*TW+:TW];
    end
  end

  // Finish way flushes
  // A clean or empty way is done in its lookup cycle, and a dirty one once its
  // data has been captured for the writeback buffer.
  always @* begin
    m_fl_done_valid = flush_empty || (flush_ok && !victim_dirty) ||
        (flush_state_reg == FLUSH_VCAPTURE);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_pending_reg <= 1'b0;
      flush_turn_reg <= 1'b0;
      drain_lost_reg <= 1'b0;
    end else begin
      drain_lost_reg <= drain_lost;
      if (fill_take) begin
        flush_turn_reg <= 1'b1;
      end else if (flush_start) begin
        flush_turn_reg <= 1'b0;
      end
      if (s_fl_valid && s_fl_ready) begin
        flush_pending_reg <= 1'b1;
      end else if (m_fl_done_valid) begin
        flush_pending_reg <= 1'b0;
      end
    end
  end
  assign s_fl_ready = !flush_pending_reg && rst_n;

endmodule
