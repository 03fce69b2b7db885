// L1 control pipe

`include "bsk_defines.vh"

module bsk_l1_ctrl (
    input wire                    clk,
    input wire                    rst_n,
    input wire [`BSK_L1_WAYS-1:0] mode_way_en,

    // Way flush requests
    input  wire                     s_fl_valid,
    output wire                     s_fl_ready,
    input  wire [`BSK_L1_SET_W-1:0] s_fl_set,
    input  wire [`BSK_L1_WAY_W-1:0] s_fl_way,
    output wire                     m_fl_done_valid,

    // Tag write to every copy
    output wire                     tag_wr_en,
    output wire [`BSK_L1_SET_W-1:0] tag_wr_set,
    output wire [`BSK_L1_WAY_W-1:0] tag_wr_way,
    output wire [`BSK_L1_TAG_W-1:0] tag_wr_tag,

    // Line state and replacement
    output wire [`BSK_L1_SETS*`BSK_L1_WAYS*`BSK_MESI_W-1:0] line_state,
    input  wire [                                      1:0] touch_valid,
    input  wire [                      2*`BSK_L1_SET_W-1:0] touch_set,
    input  wire [                      2*`BSK_L1_WAY_W-1:0] touch_way,
    output reg                                              change_valid,
    output wire [                        `BSK_L1_SET_W-1:0] change_set,
    output wire [                        `BSK_L1_WAY_W-1:0] change_way,
    output wire                                             inst_change_valid,
    output wire [                        `BSK_L1_SET_W-1:0] inst_change_set,
    output wire [                        `BSK_L1_WAY_W-1:0] inst_change_way,
    output reg                                              m_ev_valid,
    output reg                                              m_ev_row,
    output reg  [                          `BSK_LINE_W-1:0] m_ev_line,

    // Line marks
    input wire [                     1:0] store_wr_valid,
    input wire [2*`BSK_L1_WORD_IDX_W-1:0] store_wr_slot,
    input wire [       `BSK_LQ_PTR_W-1:0] lq_tail,
    input wire [       `BSK_LQ_PTR_W-1:0] lq_commit,
    input wire                            sb_l1_ahead,
    input wire [                     1:0] ld_forward,

    // Snoop lookups
    input  wire                               snoop_req,
    input  wire [            `BSK_LINE_W-1:0] snoop_line,
    input  wire                               snoop_downgrade,
    output reg                                snoop_ack,
    output wire                               snoop_hit,
    output wire                               snoop_dirty,
    output reg                                snoop_data_valid,
    output wire [`BSK_L1_BANKS*`BSK_XLEN-1:0] snoop_data,

    // Drain lane lookups
    input  wire [                              1:0] lane_req,
    input  wire [                2*`BSK_LINE_W-1:0] lane_line,
    output reg  [                              1:0] lane_res_valid,
    output wire [                              1:0] lane_res_code,
    output wire [                `BSK_L1_WAY_W-1:0] lane_res_way,
    output wire [                  `BSK_MSHR_W-1:0] lane_res_id,
    input  wire                                     lane1_older,
    input  wire [                              1:0] lane_waiting,
    input  wire [                2*`BSK_MSHR_W-1:0] lane_wait_id,
    output reg  [                              1:0] install_grant,
    output wire [                `BSK_L1_WAY_W-1:0] install_way,
    input  wire [              2*`BSK_DR_SLOTS-1:0] lock_valid,
    input  wire [2*`BSK_DR_SLOTS*`BSK_L1_SET_W-1:0] lock_set,
    input  wire [2*`BSK_DR_SLOTS*`BSK_L1_WAY_W-1:0] lock_way,

    // MSHR file
    output wire [  `BSK_LINE_W-1:0] query_line,
    input  wire                     query_hit,
    input  wire [  `BSK_MSHR_W-1:0] query_id,
    input  wire                     query_pending,
    input  wire                     query_dirty,
    output wire                     snoop_mark_valid,
    output wire [  `BSK_MSHR_W-1:0] snoop_mark_id,
    output wire                     snoop_mark_drop,
    output wire [  `BSK_MSHR_W-1:0] mark_rd_id,
    input  wire                     mark_drop,
    input  wire                     mark_shared,
    output reg                      lane_alloc_valid,
    output wire [  `BSK_LINE_W-1:0] lane_alloc_line,
    output wire                     lane_alloc_upgrade,
    output wire [`BSK_L1_WAY_W-1:0] lane_alloc_way,
    input  wire                     lane_alloc_ack,
    input  wire [  `BSK_MSHR_W-1:0] lane_alloc_id,
    input  wire [ `BSK_L1_WAYS-1:0] pin_ways,
    input  wire                     fill_valid,
    input  wire [  `BSK_MSHR_W-1:0] fill_id,
    input  wire [  `BSK_LINE_W-1:0] fill_line,
    input  wire                     fill_upgrade,
    input  wire [ `BSK_GRANT_W-1:0] fill_state,
    input  wire [`BSK_L1_WAY_W-1:0] fill_way,
    output wire                     fill_take,
    output wire                     fill_done,
    output wire                     fill_defer,
    output wire [  `BSK_MSHR_W-1:0] fill_done_id,
    output wire [  `BSK_MSHR_W-1:0] fill_defer_id,
    output wire                     fill_rd_en,
    output wire [  `BSK_MSHR_W-1:0] fill_rd_id,
    output wire                     fill_rd_beat,
    input  wire [  `BSK_BEAT_W-1:0] fill_rd_data,

    // Writeback buffer
    output reg                                wbb_alloc_valid,
    output wire [            `BSK_LINE_W-1:0] wbb_alloc_line,
    input  wire                               wbb_full,
    output wire                               wbb_data_valid,
    output wire [`BSK_L1_BANKS*`BSK_XLEN-1:0] wbb_data,

    // Whole-line bank access
    output wire                               drain_urgent,
    input  wire                               drain_lost,
    input  wire                               load_blocked,
    input  wire                               load_starved,
    input  wire [          `BSK_L1_BANKS-1:0] maint_taken,
    output wire [          `BSK_L1_BANKS-1:0] maint_banks,
    output wire                               maint_yield,
    output wire [                        1:0] maint_valid,
    output wire [                        1:0] maint_write,
    output wire [   2*`BSK_L1_WORD_IDX_W-1:0] maint_addr,
    output wire [          2*`BSK_BEAT_W-1:0] maint_wdata,
    input  wire [`BSK_L1_BANKS*`BSK_XLEN-1:0] copy0_rdata,
    input  wire [`BSK_L1_BANKS*`BSK_XLEN-1:0] copy1_rdata
);

  localparam WAYS = `BSK_L1_WAYS;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam TW = `BSK_L1_TAG_W;
  localparam LW = `BSK_LINE_W;
  localparam MW = `BSK_MESI_W;
  localparam BW = `BSK_BEAT_W;

  // Control pipe requesters
  localparam SRC_FILL = 3'd0;
  localparam SRC_SNOOP = 3'd1;
  localparam SRC_LANE0 = 3'd2;
  localparam SRC_LANE1 = 3'd3;
  localparam SRC_FLUSH = 3'd4;
  // Source bit that tells the two drain lanes apart
  localparam SRC_LANE_BIT = 0;

  // Fill engine operations
  localparam OP_VICTIM = 2'd0;
  localparam OP_UPGRADE = 2'd2;

  // Lane results
  localparam RES_GRANT = 2'd0;
  localparam RES_WAIT = 2'd1;
  localparam RES_RETRY = 2'd2;

  // Lost arbitrations after which a requester goes ahead of those that have not
  // waited as long
  localparam WAIT_W = 2;
  localparam [WAIT_W-1:0] WAIT_LIMIT = 2'd3;

  // Control pipe stage 2
  reg c2_valid_reg;
  reg [2:0] c2_src_reg;
  reg [1:0] c2_op_reg;
  reg [LW-1:0] c2_line_reg;
  reg c2_downgrade_reg;
  reg [5*WAIT_W-1:0] wait_count_reg;

  // Fill engine
  wire fill_op_req;
  wire [1:0] fill_op;
  wire flush_req;
  wire [`BSK_MSHR_W-1:0] held_id;
  wire [WW-1:0] held_way;
  wire inst_valid;
  wire [`BSK_MSHR_W-1:0] inst_id;
  wire [SW-1:0] inst_set;
  wire [WW-1:0] inst_way;
  wire [`BSK_GRANT_W-1:0] inst_grant;
  wire inst_shared;
  wire [1:0] busy_valid;
  wire [2*SW-1:0] busy_set;
  wire [2*WW-1:0] busy_way;
  wire flush_pending;
  wire [SW-1:0] flush_set;
  wire [WW-1:0] flush_way;
  wire [TW-1:0] flush_tag;
  wire flush_tag_pass;
  wire flush_evict_pass;

  // Snoop line read
  reg snoop_read_reg;
  reg [`BSK_L1_WORD_IDX_W-1:0] snoop_addr_reg;
  reg snoop_bank_data_reg;

  // Snoop read of the fill buffer
  localparam SFB_IDLE = 2'd0;
  localparam SFB_BEAT0 = 2'd1;
  localparam SFB_BEAT1 = 2'd2;
  localparam SFB_DATA = 2'd3;
  reg [1:0] sfb_state_reg;
  reg [`BSK_MSHR_W-1:0] sfb_id_reg;
  reg [BW-1:0] sfb_beat0_reg;
  wire fill_rd_hold;
  wire engine_rd_en;
  wire [`BSK_MSHR_W-1:0] engine_rd_id;
  wire engine_rd_beat;
  reg snoop_lock_wait_reg;

  // Arbitrate the control pipe
  wire c2_live = c2_valid_reg && rst_n;
  wire [4:0] requests = {flush_req, lane_req[1], lane_req[0], snoop_req, fill_op_req};
  reg [4:0] waited;
  reg [4:0] eligible;
  reg c1_valid;
  reg [2:0] c1_src;
  reg [LW-1:0] c1_line;
  always @* begin : p_arbitrate
    integer k;
    eligible = requests;
    if (c2_valid_reg) begin
      eligible[c2_src_reg] = 1'b0;
    end

    // Let the older drain lane go first, because the younger cannot take a
    // grant before it
    if (lane1_older && eligible[SRC_LANE1]) begin
      eligible[SRC_LANE0] = 1'b0;
    end

    // Serve requesters that have waited their limit first
    // Fixed priority alone lets two requesters that retry in turn keep a third
    // out for good, for example a snoop and a drain lane that both wait on the
    // fill that a way flush holds back.
    for (k = 0; k < 5; k = k + 1) begin
      waited[k] = wait_count_reg[WAIT_W*k+:WAIT_W] == WAIT_LIMIT;
    end
    if (|(eligible & waited)) begin
      eligible = eligible & waited;
    end
    if (!rst_n) begin
      eligible = 5'd0;
    end
    c1_valid = |eligible;
    c1_src   = SRC_FILL;
    for (k = 4; k >= 0; k = k - 1) begin
      if (eligible[k]) begin
        c1_src = k[2:0];
      end
    end
    case (c1_src)
      SRC_FILL:  c1_line = fill_line;
      SRC_SNOOP: c1_line = snoop_line;
      SRC_LANE0: c1_line = lane_line[0+:LW];
      SRC_LANE1: c1_line = lane_line[LW+:LW];
      SRC_FLUSH: c1_line = {flush_tag, flush_set};
      default:   c1_line = fill_line;
    endcase
  end

  // Read the control tag copy
  wire [WAYS*TW-1:0] c2_tags;
  bsk_l1_tags u_tags (
      .clk    (clk),
      .rd_en  (c1_valid),
      .rd_set (c1_line[SW-1:0]),
      .rd_tags(c2_tags),
      .wr_en  (tag_wr_en),
      .wr_set (tag_wr_set),
      .wr_way (tag_wr_way),
      .wr_tag (tag_wr_tag)
  );

  // Look the set up in stage 2 and choose a victim
  wire [  SW-1:0] c2_set = c2_line_reg[SW-1:0];
  wire [WAYS-1:0] way_match;
  wire [WAYS-1:0] way_valid;
  wire [WAYS-1:0] way_locked;
  wire [WAYS-1:0] way_marked;
  wire [  WW-1:0] hit_way;
  wire            c2_hit;
  wire [  MW-1:0] hit_state;
  wire            no_candidate;
  wire [  WW-1:0] victim_way;
  wire [  MW-1:0] victim_state;
  reg             state_we;
  reg  [  WW-1:0] state_way;
  reg  [  MW-1:0] state_value;
  reg             plru_touch;
  wire [  MW-1:0] inst_state;
  bsk_l1_state u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .mode_way_en   (mode_way_en),
      .line_state    (line_state),
      .c2_line       (c2_line_reg),
      .c2_tags       (c2_tags),
      .lock_valid    (lock_valid),
      .lock_set      (lock_set),
      .lock_way      (lock_way),
      .busy_valid    (busy_valid),
      .busy_set      (busy_set),
      .busy_way      (busy_way),
      .pin_ways      (pin_ways),
      .way_match     (way_match),
      .way_valid     (way_valid),
      .way_locked    (way_locked),
      .hit_way       (hit_way),
      .c2_hit        (c2_hit),
      .hit_state     (hit_state),
      .no_candidate  (no_candidate),
      .victim_way    (victim_way),
      .victim_state  (victim_state),
      .state_we      (state_we),
      .state_way     (state_way),
      .state_value   (state_value),
      .plru_touch    (plru_touch),
      .inst_valid    (inst_valid),
      .inst_set      (inst_set),
      .inst_way      (inst_way),
      .inst_state    (inst_state),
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
  wire victim_valid = victim_state != `BSK_MESI_I;
  wire victim_dirty = victim_state == `BSK_MESI_M;

  // Decode the stage-2 operation
  wire c2_fill = c2_live && (c2_src_reg == SRC_FILL);
  wire c2_snoop = c2_live && (c2_src_reg == SRC_SNOOP);
  wire c2_lane = c2_live && ((c2_src_reg == SRC_LANE0) || (c2_src_reg == SRC_LANE1));
  wire c2_victim = c2_fill && (c2_op_reg == OP_VICTIM);
  wire c2_upgrade = c2_fill && (c2_op_reg == OP_UPGRADE);
  wire victim_retry = c2_victim && !mark_drop && !c2_hit &&
      (no_candidate || (victim_dirty && wbb_full));
  wire victim_ok = c2_victim && !mark_drop && !victim_retry;
  wire snoop_blocked = c2_hit && way_locked[hit_way];
  wire snoop_received = query_hit && query_pending;

  // Refuse new grants of a line that a waiting snoop needs
  wire lane_yield = snoop_lock_wait_reg && (c2_line_reg == snoop_line);
  wire lane_owned = c2_hit && ((hit_state == `BSK_MESI_E) || (hit_state == `BSK_MESI_M)) &&
      !lane_yield;

  // Decode the way flush passes
  wire c2_flush = c2_live && (c2_src_reg == SRC_FLUSH);
  wire flush_empty = flush_tag_pass && !way_valid[flush_way];
  wire flush_same = c2_hit && (hit_way == flush_way);
  wire flush_retry = flush_evict_pass && flush_same &&
      (way_locked[flush_way] || query_hit || (victim_dirty && wbb_full));
  wire flush_ok = flush_evict_pass && flush_same && !flush_retry;

  assign query_line = c2_line_reg;
  assign lane_alloc_line = c2_line_reg;
  assign lane_alloc_upgrade = c2_hit;
  assign lane_alloc_way = hit_way;

  // Find lanes that wait on the upgrade in stage 2 or on the install
  wire [1:0] upgrade_wait_match = {
    lane_waiting[1] && (lane_wait_id[`BSK_MSHR_W+:`BSK_MSHR_W] == held_id),
    lane_waiting[0] && (lane_wait_id[0+:`BSK_MSHR_W] == held_id)
  };
  wire [1:0] inst_wait_match = {
    lane_waiting[1] && (lane_wait_id[`BSK_MSHR_W+:`BSK_MSHR_W] == inst_id),
    lane_waiting[0] && (lane_wait_id[0+:`BSK_MSHR_W] == inst_id)
  };
  wire inst_owned = inst_valid && !inst_shared &&
      ((inst_grant == `BSK_GRANT_E) || (inst_grant == `BSK_GRANT_M));
  wire [1:0] inst_lane_grant = inst_owned ? inst_wait_match : 2'b00;
  assign install_way = (|inst_lane_grant) ? inst_way : held_way;

  // Act on the stage-2 operation
  reg snoop_read_next;
  always @* begin
    state_we = 1'b0;
    state_way = hit_way;
    state_value = `BSK_MESI_I;
    plru_touch = 1'b0;
    change_valid = 1'b0;
    m_ev_valid = 1'b0;
    m_ev_row = 1'b0;
    m_ev_line = c2_line_reg;
    snoop_ack = 1'b0;
    snoop_read_next = 1'b0;
    lane_res_valid = 2'b00;
    lane_alloc_valid = 1'b0;
    wbb_alloc_valid = 1'b0;
    install_grant = inst_lane_grant;

    // Snoop
    if (c2_snoop) begin
      if (!snoop_blocked) begin
        snoop_ack = 1'b1;
        if (c2_hit) begin
          m_ev_valid = 1'b1;
          m_ev_row = 1'b1;
          state_we = 1'b1;
          state_value = c2_downgrade_reg ? `BSK_MESI_S : `BSK_MESI_I;
          change_valid = state_value != hit_state;
          snoop_read_next = hit_state == `BSK_MESI_M;
        end else if (snoop_received) begin
          m_ev_valid = 1'b1;
          m_ev_row   = 1'b1;
        end
      end
    end

    // Drain lane
    if (c2_lane) begin
      lane_res_valid[c2_src_reg[SRC_LANE_BIT]] = 1'b1;
      if (lane_owned) begin
        state_we = 1'b1;
        state_value = `BSK_MESI_M;
      end else if (!query_hit && !lane_yield) begin
        lane_alloc_valid = 1'b1;
      end
    end

    // Victim
    if (victim_ok) begin
      state_way  = victim_way;
      plru_touch = 1'b1;
      if (victim_valid) begin
        state_we = 1'b1;
        state_value = `BSK_MESI_I;
        change_valid = 1'b1;
        m_ev_valid = 1'b1;
        m_ev_row = way_marked[victim_way];
        m_ev_line = {c2_tags[victim_way*TW+:TW], c2_set};
        wbb_alloc_valid = victim_dirty && !c2_hit;
      end
    end

    // Way flush eviction
    if (flush_ok) begin
      state_we = 1'b1;
      state_way = flush_way;
      state_value = `BSK_MESI_I;
      change_valid = 1'b1;
      m_ev_valid = 1'b1;
      m_ev_row = way_marked[flush_way];
      wbb_alloc_valid = victim_dirty;
    end

    // Upgrade
    // A lane waiting on this MSHR takes the line at once, unless the install
    // of this cycle grants a lane. A snoop mark leaves the line as it is.
    if (c2_upgrade) begin
      state_way = held_way;
      if (way_match[held_way] && (line_state[{c2_set, held_way}*MW+:MW] == `BSK_MESI_S) &&
          !mark_drop && !mark_shared) begin
        state_we = 1'b1;
        if (!(|inst_lane_grant) && (|upgrade_wait_match)) begin
          state_value   = `BSK_MESI_M;
          install_grant = upgrade_wait_match;
        end else begin
          state_value = `BSK_MESI_E;
        end
      end
    end
  end

  // Install the line of the fill pipeline's last stage
  // A lane waiting on this MSHR takes the line at once when it is owned, so
  // that other fills cannot evict it before the lane looks again. A snoop mark
  // installs it in S.
  assign inst_state = (|inst_lane_grant) ? `BSK_MESI_M :
      ((inst_grant == `BSK_GRANT_S) || inst_shared) ? `BSK_MESI_S : inst_grant;
  assign inst_change_valid = inst_valid;
  assign inst_change_set = inst_set;
  assign inst_change_way = inst_way;

  assign change_set = c2_set;
  assign change_way = state_way;
  assign wbb_alloc_line = {c2_tags[victim_way*TW+:TW], c2_set};
  assign snoop_hit = c2_hit || snoop_received;
  assign snoop_dirty = c2_hit ? (hit_state == `BSK_MESI_M) : (snoop_received && query_dirty);

  // Mark a received line that the snoop answers
  assign snoop_mark_valid = snoop_ack && snoop_received;
  assign snoop_mark_id = query_id;
  assign snoop_mark_drop = !c2_downgrade_reg;
  assign mark_rd_id = held_id;

  // Give lane results in the act cycle
  assign lane_res_code = lane_owned ? RES_GRANT :
      (query_hit || lane_alloc_ack) ? RES_WAIT : RES_RETRY;
  assign lane_res_way = hit_way;
  assign lane_res_id = query_hit ? query_id : lane_alloc_id;

  assign snoop_data = snoop_bank_data_reg ? copy1_rdata : {fill_rd_data, sfb_beat0_reg};

  // Read a received dirty line for the snoop answer
  // Fill takes wait meanwhile, and the reads start once the fill engine no
  // longer needs the port's output.
  wire sfb_start = snoop_ack && !c2_hit && snoop_received && query_dirty;
  wire sfb_read = ((sfb_state_reg == SFB_BEAT0) && !fill_rd_hold) || (sfb_state_reg == SFB_BEAT1);
  assign fill_rd_en   = sfb_read || engine_rd_en;
  assign fill_rd_id   = sfb_read ? sfb_id_reg : engine_rd_id;
  assign fill_rd_beat = sfb_read ? (sfb_state_reg == SFB_BEAT1) : engine_rd_beat;
  always @(posedge clk) begin
    if (!rst_n) begin
      sfb_state_reg <= SFB_IDLE;
    end else begin
      case (sfb_state_reg)
        SFB_IDLE: begin
          if (sfb_start) begin
            sfb_state_reg <= SFB_BEAT0;
          end
        end
        SFB_BEAT0: begin
          if (sfb_read) begin
            sfb_state_reg <= SFB_BEAT1;
          end
        end
        SFB_BEAT1: sfb_state_reg <= SFB_DATA;
        default:   sfb_state_reg <= SFB_IDLE;
      endcase
    end
  end
  always @(posedge clk) begin
    if (sfb_start) begin
      sfb_id_reg <= query_id;
    end
    if (sfb_state_reg == SFB_BEAT1) begin
      sfb_beat0_reg <= fill_rd_data;
    end
  end
  assign wbb_data = copy0_rdata;

  // Fill engine and way flushes
  bsk_l1_fill u_fill (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_fl_valid        (s_fl_valid),
      .s_fl_ready        (s_fl_ready),
      .s_fl_set          (s_fl_set),
      .s_fl_way          (s_fl_way),
      .m_fl_done_valid   (m_fl_done_valid),
      .fill_valid        (fill_valid),
      .fill_id           (fill_id),
      .fill_line         (fill_line),
      .fill_upgrade      (fill_upgrade),
      .fill_state        (fill_state),
      .fill_way          (fill_way),
      .fill_take         (fill_take),
      .fill_done         (fill_done),
      .fill_done_id      (fill_done_id),
      .fill_defer        (fill_defer),
      .fill_defer_id     (fill_defer_id),
      .fill_rd_en        (engine_rd_en),
      .fill_rd_id        (engine_rd_id),
      .fill_rd_beat      (engine_rd_beat),
      .fill_rd_hold      (fill_rd_hold),
      .fill_rd_data      (fill_rd_data),
      .take_block        (snoop_lock_wait_reg || (sfb_state_reg != SFB_IDLE)),
      .fill_op_req       (fill_op_req),
      .fill_op           (fill_op),
      .fill_picked       (c1_valid && (c1_src == SRC_FILL)),
      .flush_req         (flush_req),
      .v_id_reg          (held_id),
      .v_way_reg         (held_way),
      .flush_pending_reg (flush_pending),
      .flush_set_reg     (flush_set),
      .flush_way_reg     (flush_way),
      .flush_tag_reg     (flush_tag),
      .flush_tag_pass    (flush_tag_pass),
      .flush_evict_pass  (flush_evict_pass),
      .c2_flush          (c2_flush),
      .c2_tags           (c2_tags),
      .victim_ok         (victim_ok),
      .victim_retry      (victim_retry),
      .victim_evict_dirty(victim_valid && victim_dirty && !c2_hit),
      .victim_way        (victim_way),
      .victim_dirty      (victim_dirty),
      .flush_empty       (flush_empty),
      .flush_ok          (flush_ok),
      .flush_retry       (flush_retry),
      .snoop_mark_valid  (snoop_mark_valid),
      .snoop_mark_id     (snoop_mark_id),
      .snoop_mark_drop   (snoop_mark_drop),
      .mark_drop         (mark_drop),
      .mark_shared       (mark_shared),
      .tag_wr_en         (tag_wr_en),
      .tag_wr_set        (tag_wr_set),
      .tag_wr_way        (tag_wr_way),
      .tag_wr_tag        (tag_wr_tag),
      .inst_valid        (inst_valid),
      .inst_id           (inst_id),
      .inst_set          (inst_set),
      .inst_way          (inst_way),
      .inst_grant        (inst_grant),
      .inst_shared       (inst_shared),
      .busy_valid        (busy_valid),
      .busy_set          (busy_set),
      .busy_way          (busy_way),
      .snoop_read        (snoop_read_reg),
      .snoop_addr        (snoop_addr_reg),
      .drain_lost        (drain_lost),
      .load_blocked      (load_blocked),
      .load_starved      (load_starved),
      .maint_taken       (maint_taken),
      .maint_banks       (maint_banks),
      .maint_yield       (maint_yield),
      .maint_valid       (maint_valid),
      .maint_write       (maint_write),
      .maint_addr        (maint_addr),
      .maint_wdata       (maint_wdata),
      .wbb_data_valid    (wbb_data_valid)
  );

  // Ask the banks for the drain while a snoop or a fill waits on it
  reg victim_wait_reg;
  reg flush_wait_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_lock_wait_reg <= 1'b0;
      victim_wait_reg <= 1'b0;
      flush_wait_reg <= 1'b0;
    end else begin
      if (c2_snoop && c2_hit && way_locked[hit_way]) begin
        snoop_lock_wait_reg <= 1'b1;
      end else if (snoop_ack) begin
        snoop_lock_wait_reg <= 1'b0;
      end
      if (victim_retry) begin
        victim_wait_reg <= 1'b1;
      end else if (victim_ok) begin
        victim_wait_reg <= 1'b0;
      end
      if (flush_retry) begin
        flush_wait_reg <= 1'b1;
      end else if (flush_ok || !flush_pending) begin
        flush_wait_reg <= 1'b0;
      end
    end
  end
  assign drain_urgent = snoop_lock_wait_reg || victim_wait_reg || flush_wait_reg;

  // Advance the control pipe
  always @(posedge clk) begin
    if (!rst_n) begin
      c2_valid_reg <= 1'b0;
      snoop_read_reg <= 1'b0;
      snoop_data_valid <= 1'b0;
      snoop_bank_data_reg <= 1'b0;
    end else begin
      c2_valid_reg <= c1_valid;
      snoop_read_reg <= snoop_read_next;
      snoop_data_valid <= snoop_read_reg || (sfb_state_reg == SFB_BEAT1);
      snoop_bank_data_reg <= snoop_read_reg;
    end
  end

  // Count lost arbitrations of each requester
  always @(posedge clk) begin : p_wait_count
    integer k;
    for (k = 0; k < 5; k = k + 1) begin
      if (!rst_n || !requests[k] || (c1_valid && (c1_src == k[2:0]))) begin
        wait_count_reg[WAIT_W*k+:WAIT_W] <= {WAIT_W{1'b0}};
      end else if (wait_count_reg[WAIT_W*k+:WAIT_W] != WAIT_LIMIT) begin
        wait_count_reg[WAIT_W*k+:WAIT_W] <= wait_count_reg[WAIT_W*k+:WAIT_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    c2_src_reg <= c1_src;
    c2_op_reg <= fill_op;
    c2_line_reg <= c1_line;
    c2_downgrade_reg <= snoop_downgrade;
    if (snoop_ack) begin
      snoop_addr_reg <= {c2_set, hit_way};
    end
  end

endmodule
