// L1 miss status holding registers

`include "bsk_defines.vh"

module bsk_mshr (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`BSK_MSHR_W:0] mode_mshr_cap,

    // Tag-stage lookups (load pipe 0, load pipe 1, store probe)
    input  wire [              2:0] lookup_valid,
    input  wire [3*`BSK_LINE_W-1:0] lookup_line,
    output wire [              1:0] lookup_hit,
    output wire [2*`BSK_MSHR_W-1:0] lookup_id,
    output reg  [              1:0] lookup_err,

    // Load misses in S3
    input  wire [              1:0] miss_valid,
    input  wire [2*`BSK_LINE_W-1:0] miss_line,
    input  wire [              1:0] miss_unique,
    input  wire [              1:0] miss_block,
    output wire [              1:0] miss_ack,
    output wire [2*`BSK_MSHR_W-1:0] miss_id,
    output wire [              1:0] line_alloc,

    // LQ positions of the S3 misses
    input  wire [2*`BSK_LQ_IDX_W-1:0] miss_lq_idx,
    input  wire [  `BSK_LQ_IDX_W-1:0] lq_commit_idx,
    output wire [                1:0] miss_kept,

    // Store probe ownership hint
    input wire                     probe_valid,
    input wire [  `BSK_LINE_W-1:0] probe_line,
    input wire                     probe_upgrade,
    input wire [`BSK_L1_WAY_W-1:0] probe_way,

    // Drain lane ownership request
    input  wire                     lane_alloc_valid,
    input  wire [  `BSK_LINE_W-1:0] lane_alloc_line,
    input  wire                     lane_alloc_upgrade,
    input  wire [`BSK_L1_WAY_W-1:0] lane_alloc_way,
    output wire                     lane_alloc_ack,
    output wire [  `BSK_MSHR_W-1:0] lane_alloc_id,

    // Control pipe lookup
    input  wire [`BSK_LINE_W-1:0] query_line,
    output reg                    query_hit,
    output reg  [`BSK_MSHR_W-1:0] query_id,
    output reg                    query_pending,
    output reg                    query_dirty,

    // Snoops of received lines
    input  wire                   snoop_mark_valid,
    input  wire [`BSK_MSHR_W-1:0] snoop_mark_id,
    input  wire                   snoop_mark_drop,
    input  wire [`BSK_MSHR_W-1:0] mark_rd_id,
    output wire                   mark_drop,
    output wire                   mark_shared,

    // Ways held by outstanding upgrades in the set of the last offered fill
    output wire [`BSK_L1_WAYS-1:0] pin_ways,

    // Fill engine
    output reg                      fill_valid,
    output reg  [  `BSK_MSHR_W-1:0] fill_id,
    output wire [  `BSK_LINE_W-1:0] fill_line,
    output wire                     fill_upgrade,
    output wire [ `BSK_GRANT_W-1:0] fill_state,
    output wire [`BSK_L1_WAY_W-1:0] fill_way,
    input  wire                     fill_take,
    input  wire                     fill_done,
    input  wire                     fill_defer,
    input  wire [  `BSK_MSHR_W-1:0] fill_done_id,
    input  wire [  `BSK_MSHR_W-1:0] fill_defer_id,
    input  wire                     fill_rd_en,
    input  wire [  `BSK_MSHR_W-1:0] fill_rd_id,
    input  wire                     fill_rd_beat,
    output wire [  `BSK_BEAT_W-1:0] fill_rd_data,

    // Writeback buffer lines not yet acknowledged
    input wire [`BSK_WBB_N*`BSK_LINE_W-1:0] wbb_line,
    input wire [            `BSK_WBB_N-1:0] wbb_pending,

    // Uncached store
    input  wire                      s_uc_valid,
    output wire                      s_uc_ready,
    input  wire [     `BSK_PA_W-1:0] s_uc_addr,
    input  wire [   `BSK_SIZE_W-1:0] s_uc_size,
    input  wire [     `BSK_XLEN-1:0] s_uc_data,
    input  wire [`BSK_L1_MASK_W-1:0] s_uc_mask,
    output wire                      s_uc_done_valid,
    output reg                       s_uc_done_error,

    // Uncached load of the atomic engine
    input  wire                   s_ucl_valid,
    output wire                   s_ucl_ready,
    input  wire [  `BSK_PA_W-1:0] s_ucl_addr,
    input  wire [`BSK_SIZE_W-1:0] s_ucl_size,
    output wire                   m_ucl_done_valid,
    output reg  [  `BSK_XLEN-1:0] m_ucl_done_data,
    output reg                    m_ucl_done_error,

    // Request channel
    output wire                      m_creq_valid,
    input  wire                      m_creq_ready,
    output reg  [   `BSK_CREQ_W-1:0] m_creq_op,
    output reg  [  `BSK_CL_ID_W-1:0] m_creq_id,
    output reg  [     `BSK_PA_W-1:0] m_creq_addr,
    output reg  [   `BSK_SIZE_W-1:0] m_creq_size,
    output reg  [     `BSK_XLEN-1:0] m_creq_data,
    output reg  [`BSK_L1_MASK_W-1:0] m_creq_mask,

    // Response channel
    input wire                    s_cresp_valid,
    input wire [ `BSK_CRSP_W-1:0] s_cresp_op,
    input wire [`BSK_CL_ID_W-1:0] s_cresp_id,
    input wire                    s_cresp_beat,
    input wire [`BSK_GRANT_W-1:0] s_cresp_state,
    input wire [ `BSK_BEAT_W-1:0] s_cresp_data,

    // Fill wake
    output reg                    m_wake_fill_valid,
    output reg  [`BSK_MSHR_W-1:0] m_wake_fill_mshr,
    output wire                   m_wake_mshr_free,
    output wire                   wake_error,
    output wire                   wake_own
);

  localparam N = `BSK_MSHR_N;
  localparam IW = `BSK_MSHR_W;
  localparam LW = `BSK_LINE_W;
  localparam SW = `BSK_L1_SET_W;
  localparam WAYS = `BSK_L1_WAYS;

  // Request kinds
  localparam KIND_READ = 2'd0;
  localparam KIND_OWN = 2'd1;
  localparam KIND_UPGRADE = 2'd2;
  localparam KIND_UNCACHED = 2'd3;

  // Entry phases
  localparam PHASE_REQ = 2'd0;
  localparam PHASE_SENT = 2'd1;
  localparam PHASE_RESP = 2'd2;
  localparam PHASE_FILL = 2'd3;

  // Entry state
  reg [             N-1:0] busy_reg;
  reg [             N-1:0] err_reg;
  reg [             N-1:0] wake_reg;
  reg [             N-1:0] wake_error_reg;
  reg [             N-1:0] wait_wb_reg;
  reg [               1:0] kind_reg           [0:N-1];
  reg [               1:0] phase_reg          [0:N-1];
  reg [            LW-1:0] line_reg           [0:N-1];
  reg [    `BSK_WBB_W-1:0] wait_idx_reg       [0:N-1];
  reg [  `BSK_GRANT_W-1:0] grant_reg          [0:N-1];
  reg [             N-1:0] upgrade_ack_reg;
  reg [             N-1:0] deferred_reg;
  reg [             N-1:0] mark_drop_reg;
  reg [             N-1:0] mark_shared_reg;
  reg [ `BSK_L1_WAY_W-1:0] way_reg            [0:N-1];
  reg [              IW:0] occupied_count_reg;

  // Uncached access in flight
  reg                      uc_busy_reg;
  reg                      uc_read_reg;
  reg                      uc_done_reg;
  reg                      ucl_done_reg;
  reg                      creq_valid_reg;
  reg [     `BSK_PA_W-1:0] uc_addr_reg;
  reg [   `BSK_SIZE_W-1:0] uc_size_reg;
  reg [     `BSK_XLEN-1:0] uc_data_reg;
  reg [`BSK_L1_MASK_W-1:0] uc_mask_reg;

  // Registered tag-stage matches for S3
  reg [               2:0] s3_hit_reg;
  reg [          3*IW-1:0] s3_id_reg;

  // Allocations of the previous cycle
  reg [               1:0] last_valid_reg;
  reg [          2*LW-1:0] last_line_reg;
  reg [          2*IW-1:0] last_id_reg;


  // Decode per-entry flags
  reg [             N-1:0] line_kind;
  reg [             N-1:0] upgrade_kind;
  reg [             N-1:0] uncached_kind;
  reg [             N-1:0] sendable;
  reg [             N-1:0] response_ready;
  always @* begin : p_decode
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      uncached_kind[i] = kind_reg[i] == KIND_UNCACHED;
      upgrade_kind[i] = kind_reg[i] == KIND_UPGRADE;
      line_kind[i] = !uncached_kind[i];
      sendable[i] = busy_reg[i] && (phase_reg[i] == PHASE_REQ) && !wait_wb_reg[i];
      response_ready[i] = busy_reg[i] && (phase_reg[i] == PHASE_RESP);
    end
  end

  // Match tag-stage lines
  reg [LW-1:0] look_line;
  reg [2:0] look_hit;
  reg [3*IW-1:0] look_id;
  always @* begin : p_lookup
    integer i;
    integer r;
    look_hit = 3'd0;
    look_id = {3 * IW{1'b0}};
    lookup_err = 2'd0;
    for (r = 0; r < 3; r = r + 1) begin
      look_line = lookup_line[r*LW+:LW];
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (line_reg[i] == look_line) begin
          if (busy_reg[i] && line_kind[i]) begin
            look_hit[r] = lookup_valid[r];
            look_id[r*IW+:IW] = i[IW-1:0];
          end
          if (!busy_reg[i] && err_reg[i] && (r < 2)) begin
            lookup_err[r] = lookup_valid[r];
          end
        end
      end
    end

    // A new request for the line hides an older error record
    lookup_err = lookup_err & ~look_hit[1:0];
  end
  assign lookup_hit = look_hit[1:0];
  assign lookup_id  = look_id[2*IW-1:0];

  // Match the control pipe line
  always @* begin : p_query
    integer i;
    query_hit = 1'b0;
    query_id = {IW{1'b0}};
    query_pending = 1'b0;
    query_dirty = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (busy_reg[i] && line_kind[i] && (line_reg[i] == query_line)) begin
        query_hit = 1'b1;
        query_id = i[IW-1:0];
        query_pending = (phase_reg[i] == PHASE_RESP) || (phase_reg[i] == PHASE_FILL);
        query_dirty = query_pending && !upgrade_ack_reg[i] && (grant_reg[i] == `BSK_GRANT_M) &&
            !mark_drop_reg[i] && !mark_shared_reg[i];
      end
    end
  end

  // Give the fill engine the snoop marks of its fill
  assign mark_drop   = mark_drop_reg[mark_rd_id];
  assign mark_shared = mark_shared_reg[mark_rd_id];

  // Choose this cycle's allocations
  wire keep_valid_reg;
  wire [LW-1:0] keep_line_reg;
  wire wake_free;
  wire [IW-1:0] slot_a;
  wire [IW-1:0] slot_b;
  wire slot_a_ok;
  wire budget_one;
  wire uc_ok;
  wire uc_take;
  wire ucl_take;
  wire lane_take;
  wire probe_take;
  wire [SW-1:0] other_set;
  wire [`BSK_L1_WAY_W-1:0] other_way;
  wire alloc_a;
  wire alloc_b;
  wire [LW-1:0] alloc_a_line;
  wire [LW-1:0] alloc_b_line;
  wire [1:0] alloc_a_kind;
  wire [1:0] alloc_b_kind;
  bsk_mshr_alloc u_alloc (
      .rst_n             (rst_n),
      .mode_mshr_cap     (mode_mshr_cap),
      .busy_reg          (busy_reg),
      .wake_reg          (wake_reg),
      .err_reg           (err_reg),
      .occupied_count_reg(occupied_count_reg),
      .uc_busy_reg       (uc_busy_reg),
      .s3_hit_reg        (s3_hit_reg),
      .s3_id_reg         (s3_id_reg),
      .last_valid_reg    (last_valid_reg),
      .last_line_reg     (last_line_reg),
      .last_id_reg       (last_id_reg),
      .keep_valid_reg    (keep_valid_reg),
      .keep_line_reg     (keep_line_reg),
      .miss_valid        (miss_valid),
      .miss_line         (miss_line),
      .miss_unique       (miss_unique),
      .miss_block        (miss_block),
      .miss_ack          (miss_ack),
      .miss_id           (miss_id),
      .line_alloc        (line_alloc),
      .probe_valid       (probe_valid),
      .probe_line        (probe_line),
      .probe_upgrade     (probe_upgrade),
      .probe_way         (probe_way),
      .lane_alloc_valid  (lane_alloc_valid),
      .lane_alloc_line   (lane_alloc_line),
      .lane_alloc_upgrade(lane_alloc_upgrade),
      .lane_alloc_way    (lane_alloc_way),
      .s_uc_valid        (s_uc_valid),
      .s_ucl_valid       (s_ucl_valid),
      .slot_a            (slot_a),
      .slot_b            (slot_b),
      .slot_a_ok         (slot_a_ok),
      .budget_one        (budget_one),
      .wake_free         (wake_free),
      .uc_ok             (uc_ok),
      .uc_take           (uc_take),
      .ucl_take          (ucl_take),
      .lane_take         (lane_take),
      .probe_take        (probe_take),
      .other_set         (other_set),
      .other_way         (other_way),
      .alloc_a           (alloc_a),
      .alloc_b           (alloc_b),
      .alloc_a_line      (alloc_a_line),
      .alloc_b_line      (alloc_b_line),
      .alloc_a_kind      (alloc_a_kind),
      .alloc_b_kind      (alloc_b_kind)
  );

  // Keep an entry for the oldest refused load
  bsk_mshr_keep u_keep (
      .clk             (clk),
      .rst_n           (rst_n),
      .miss_valid      (miss_valid),
      .miss_line       (miss_line),
      .miss_lq_idx     (miss_lq_idx),
      .miss_block      (miss_block),
      .miss_ack        (miss_ack),
      .lq_commit_idx   (lq_commit_idx),
      .lane_alloc_valid(lane_alloc_valid),
      .lane_alloc_line (lane_alloc_line),
      .lane_take       (lane_take),
      .alloc_a         (alloc_a),
      .alloc_a_uncached(alloc_a_kind == KIND_UNCACHED),
      .alloc_a_line    (alloc_a_line),
      .alloc_b         (alloc_b),
      .alloc_b_line    (alloc_b_line),
      .entry_free      (budget_one && slot_a_ok),
      .keep_valid_reg  (keep_valid_reg),
      .keep_line_reg   (keep_line_reg),
      .keep_s4_reg     (miss_kept)
  );
  assign s_uc_ready = uc_ok;
  assign s_ucl_ready = uc_ok && !s_uc_valid;
  assign lane_alloc_ack = lane_take;
  assign lane_alloc_id = slot_a;

  // Match lines against the writeback buffer
  function automatic [`BSK_WBB_W:0] wbb_match;
    input [LW-1:0] line;
    input [`BSK_WBB_N*LW-1:0] lines;
    input [`BSK_WBB_N-1:0] pending;
    integer k;
    begin
      wbb_match = {(`BSK_WBB_W + 1) {1'b0}};
      for (k = 0; k < `BSK_WBB_N; k = k + 1) begin
        if (pending[k] && (lines[k*LW+:LW] == line)) begin
          wbb_match = {1'b1, k[`BSK_WBB_W-1:0]};
        end
      end
    end
  endfunction

  // Pick round robin from a pointer
  // New misses take the low entries first, so a fixed priority would starve
  // the high ones under steady traffic.
  function automatic [IW-1:0] round_robin;
    input [N-1:0] requests;
    input [IW-1:0] pointer;
    reg [2*N-1:0] doubled;
    integer k;
    begin
      doubled = {requests, requests} >> pointer;
      round_robin = {IW{1'b0}};
      for (k = N - 1; k >= 0; k = k - 1) begin
        if (doubled[k]) begin
          round_robin = k[IW-1:0] + pointer;
        end
      end
    end
  endfunction

  // Pick the next request
  reg [IW-1:0] send_pointer_reg;
  reg [IW-1:0] fill_pointer_reg;
  wire [IW-1:0] send_id = round_robin(sendable, send_pointer_reg);
  wire send_load = (|sendable) && (!creq_valid_reg || m_creq_ready);

  // Offer one received response to the fill engine
  // A fill that found no victim is deferred behind the other responses, so
  // that an upgrade or fill which frees a way in its set can go first.
  wire [N-1:0] fresh_ready = response_ready & ~deferred_reg;
  wire [N-1:0] offer = (|fresh_ready) ? fresh_ready : response_ready;
  always @* begin : p_fill_offer
    fill_valid = |offer;
    fill_id = round_robin(offer, fill_pointer_reg);
  end
  assign fill_line = line_reg[fill_id];
  assign fill_upgrade = upgrade_ack_reg[fill_id];
  assign fill_state = grant_reg[fill_id];
  assign fill_way = way_reg[fill_id];

  // Pick the next wake
  always @* begin : p_wake
    integer i;
    m_wake_fill_valid = 1'b0;
    m_wake_fill_mshr  = {IW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (wake_reg[i]) begin
        m_wake_fill_valid = rst_n;
        m_wake_fill_mshr  = i[IW-1:0];
      end
    end
  end
  assign wake_error = wake_error_reg[m_wake_fill_mshr];
  assign wake_own = (kind_reg[m_wake_fill_mshr] == KIND_OWN) ||
      (kind_reg[m_wake_fill_mshr] == KIND_UPGRADE);
  assign m_wake_mshr_free = wake_free;

  // Keep channel valids low during reset
  assign m_creq_valid = creq_valid_reg && rst_n;
  assign s_uc_done_valid = uc_done_reg && rst_n;
  assign m_ucl_done_valid = ucl_done_reg && rst_n;

  // Decode the response
  wire resp_data = s_cresp_valid && (s_cresp_op == `BSK_CRSP_DATA);
  wire resp_upgrade = s_cresp_valid && (s_cresp_op == `BSK_CRSP_UPG_ACK);
  wire resp_write_ack = s_cresp_valid && (s_cresp_op == `BSK_CRSP_WR_ACK);
  wire resp_uc_data = s_cresp_valid && (s_cresp_op == `BSK_CRSP_UNC_DATA);
  wire resp_error = s_cresp_valid && (s_cresp_op == `BSK_CRSP_ERROR);
  wire [IW-1:0] resp_id = s_cresp_id[IW-1:0];
  wire resp_uncached = uncached_kind[resp_id] && busy_reg[resp_id];
  wire uc_free = (resp_write_ack || resp_uc_data || resp_error) && resp_uncached;

  // Count occupied entries
  wire [1:0] alloc_count = {1'b0, alloc_a} + {1'b0, alloc_b};
  wire [1:0] free_count = {1'b0, m_wake_fill_valid} + {1'b0, uc_free};

  // Collect pinned ways for the next stage 2
  // The mask is formed from the offered fill one cycle early and registered,
  // so that the victim choice starts from a flop. This cycle's upgrade
  // allocation and frees are applied here because stage 2 would see them in
  // the entry flops.
  wire [SW-1:0] pin_set = fill_line[SW-1:0];
  wire upgrade_take = (lane_take && lane_alloc_upgrade) || (probe_take && probe_upgrade);
  wire upgrade_pin = upgrade_take && (other_set == pin_set) && (slot_a != fill_id);
  reg [N-1:0] pin_drop;
  reg [WAYS-1:0] pin_ways_next;
  reg [WAYS-1:0] pin_ways_reg;
  always @* begin : p_pins
    integer i;
    pin_ways_next = {WAYS{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      pin_drop[i] = (fill_done && (fill_done_id == i[IW-1:0])) ||
          (resp_error && (resp_id == i[IW-1:0]));
      if (busy_reg[i] && upgrade_kind[i] && (line_reg[i][SW-1:0] == pin_set) &&
          (i[IW-1:0] != fill_id) && !pin_drop[i]) begin
        pin_ways_next[way_reg[i]] = 1'b1;
      end
    end
    if (upgrade_pin) begin
      pin_ways_next[other_way] = 1'b1;
    end
  end
  assign pin_ways = pin_ways_reg;

  // Write incoming beats into the fill buffer
  bsk_ram_1r1w #(
      .DEPTH(2 * N),
      .WIDTH(`BSK_BEAT_W)
  ) u_fill_buffer (
      .clk    (clk),
      .rd_en  (fill_rd_en),
      .rd_addr({fill_rd_id, fill_rd_beat}),
      .rd_data(fill_rd_data),
      .wr_en  (resp_data && rst_n),
      .wr_addr({resp_id, s_cresp_beat}),
      .wr_data(s_cresp_data)
  );

  // Update entries
  reg [`BSK_WBB_W:0] wbb_hit_a;
  reg [`BSK_WBB_W:0] wbb_hit_b;
  always @* begin : p_wbb_hit
    wbb_hit_a = wbb_match(alloc_a_line, wbb_line, wbb_pending);
    wbb_hit_b = wbb_match(alloc_b_line, wbb_line, wbb_pending);
  end

  always @(posedge clk) begin : p_entries
    integer i;
    if (!rst_n) begin
      busy_reg <= {N{1'b0}};
      err_reg <= {N{1'b0}};
      wake_reg <= {N{1'b0}};
      wake_error_reg <= {N{1'b0}};
      wait_wb_reg <= {N{1'b0}};
      upgrade_ack_reg <= {N{1'b0}};
      deferred_reg <= {N{1'b0}};
      mark_drop_reg <= {N{1'b0}};
      mark_shared_reg <= {N{1'b0}};
      send_pointer_reg <= {IW{1'b0}};
      fill_pointer_reg <= {IW{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        phase_reg[i] <= PHASE_REQ;
        kind_reg[i]  <= KIND_READ;
      end
      occupied_count_reg <= {(IW + 1) {1'b0}};
      uc_busy_reg <= 1'b0;
      uc_read_reg <= 1'b0;
      uc_done_reg <= 1'b0;
      ucl_done_reg <= 1'b0;
      s_uc_done_error <= 1'b0;
      m_ucl_done_error <= 1'b0;
      creq_valid_reg <= 1'b0;
      s3_hit_reg <= 3'd0;
      last_valid_reg <= 2'b00;
      pin_ways_reg <= {WAYS{1'b0}};
    end else begin
      occupied_count_reg <= occupied_count_reg + {{(IW - 1) {1'b0}}, alloc_count} -
          {{(IW - 1) {1'b0}}, free_count};
      s3_hit_reg <= look_hit;
      pin_ways_reg <= pin_ways_next;
      last_valid_reg <= {
        alloc_b && (alloc_b_kind != KIND_UNCACHED), alloc_a && (alloc_a_kind != KIND_UNCACHED)
      };
      uc_done_reg <= 1'b0;
      ucl_done_reg <= 1'b0;
      s_uc_done_error <= 1'b0;
      m_ucl_done_error <= 1'b0;

      // Release writeback waits
      for (i = 0; i < N; i = i + 1) begin
        if (wait_wb_reg[i] && !wbb_pending[wait_idx_reg[i]]) begin
          wait_wb_reg[i] <= 1'b0;
        end
      end

      // Allocate slot A
      if (alloc_a) begin
        busy_reg[slot_a] <= 1'b1;
        err_reg[slot_a] <= 1'b0;
        wake_error_reg[slot_a] <= 1'b0;
        kind_reg[slot_a] <= alloc_a_kind;
        phase_reg[slot_a] <= PHASE_REQ;
        upgrade_ack_reg[slot_a] <= 1'b0;
        mark_drop_reg[slot_a] <= 1'b0;
        mark_shared_reg[slot_a] <= 1'b0;
        wait_wb_reg[slot_a] <= wbb_hit_a[`BSK_WBB_W] && (alloc_a_kind != KIND_UNCACHED);
        wait_idx_reg[slot_a] <= wbb_hit_a[`BSK_WBB_W-1:0];
      end
      if (alloc_b) begin
        busy_reg[slot_b] <= 1'b1;
        err_reg[slot_b] <= 1'b0;
        wake_error_reg[slot_b] <= 1'b0;
        kind_reg[slot_b] <= alloc_b_kind;
        phase_reg[slot_b] <= PHASE_REQ;
        upgrade_ack_reg[slot_b] <= 1'b0;
        mark_drop_reg[slot_b] <= 1'b0;
        mark_shared_reg[slot_b] <= 1'b0;
        wait_wb_reg[slot_b] <= wbb_hit_b[`BSK_WBB_W];
        wait_idx_reg[slot_b] <= wbb_hit_b[`BSK_WBB_W-1:0];
      end

      // Drop error records of a line that is requested again
      // The line may come back through the new request, and a stale record
      // would fault later loads that hit or miss on it. An entry whose wake is
      // still pending keeps its error in wake_error_reg, which is not dropped.
      for (i = 0; i < N; i = i + 1) begin
        if ((alloc_a && (alloc_a_kind != KIND_UNCACHED) && (line_reg[i] == alloc_a_line)) ||
            (alloc_b && (alloc_b_kind != KIND_UNCACHED) && (line_reg[i] == alloc_b_line))) begin
          err_reg[i] <= 1'b0;
        end
      end
      if (uc_take) begin
        uc_busy_reg <= 1'b1;
        uc_read_reg <= ucl_take;
      end

      // Send a request
      if (send_load) begin
        send_pointer_reg <= send_id + 1'b1;
        creq_valid_reg <= 1'b1;
        phase_reg[send_id] <= PHASE_SENT;
      end else if (m_creq_ready) begin
        creq_valid_reg <= 1'b0;
      end

      // Take responses
      if (resp_data && busy_reg[resp_id] && s_cresp_beat) begin
        phase_reg[resp_id] <= PHASE_RESP;
        upgrade_ack_reg[resp_id] <= 1'b0;
      end
      if (resp_upgrade && busy_reg[resp_id]) begin
        phase_reg[resp_id] <= PHASE_RESP;
        upgrade_ack_reg[resp_id] <= 1'b1;
      end
      if (uc_free) begin
        busy_reg[resp_id] <= 1'b0;
        uc_busy_reg <= 1'b0;
        if (uc_read_reg) begin
          ucl_done_reg <= 1'b1;
          m_ucl_done_error <= resp_error;
        end else begin
          uc_done_reg <= 1'b1;
          s_uc_done_error <= resp_error;
        end
      end
      if (resp_error && busy_reg[resp_id] && !uncached_kind[resp_id]) begin
        busy_reg[resp_id] <= 1'b0;
        err_reg[resp_id] <= 1'b1;
        wake_reg[resp_id] <= 1'b1;
        wake_error_reg[resp_id] <= 1'b1;
      end

      // Mark a received line that a snoop has answered
      if (snoop_mark_valid) begin
        if (snoop_mark_drop) begin
          mark_drop_reg[snoop_mark_id] <= 1'b1;
        end else begin
          mark_shared_reg[snoop_mark_id] <= 1'b1;
        end
      end

      // Hand over to the fill engine and finish
      if (fill_take) begin
        fill_pointer_reg   <= fill_id + 1'b1;
        phase_reg[fill_id] <= PHASE_FILL;
        if (!(|fresh_ready)) begin
          deferred_reg <= {N{1'b0}};
        end
      end
      if (fill_defer) begin
        phase_reg[fill_defer_id] <= PHASE_RESP;
        deferred_reg[fill_defer_id] <= 1'b1;
      end
      if (fill_done) begin
        busy_reg[fill_done_id] <= 1'b0;
        wake_reg[fill_done_id] <= 1'b1;
      end

      // Retry deferred fills once another fill has changed the sets
      if (fill_done && !fill_defer) begin
        deferred_reg <= {N{1'b0}};
      end
      if (m_wake_fill_valid) begin
        wake_reg[m_wake_fill_mshr] <= 1'b0;
      end
    end
  end

  // Payload registers
  always @(posedge clk) begin : p_payload
    s3_id_reg <= look_id;
    last_line_reg <= {alloc_b_line, alloc_a_line};
    last_id_reg <= {slot_b, slot_a};
    if (alloc_a) begin
      line_reg[slot_a] <= alloc_a_line;
      way_reg[slot_a]  <= other_way;
    end
    if (alloc_b) begin
      line_reg[slot_b] <= alloc_b_line;
    end
    if (resp_data && busy_reg[resp_id] && !s_cresp_beat) begin
      grant_reg[resp_id] <= s_cresp_state;
    end
    if (resp_upgrade) begin
      grant_reg[resp_id] <= `BSK_GRANT_E;
    end
    if (uc_take) begin
      uc_addr_reg <= ucl_take ? s_ucl_addr : s_uc_addr;
      uc_size_reg <= ucl_take ? s_ucl_size : s_uc_size;
      uc_data_reg <= ucl_take ? {`BSK_XLEN{1'b0}} : s_uc_data;
      uc_mask_reg <= ucl_take ? {`BSK_L1_MASK_W{1'b0}} : s_uc_mask;
    end
    if (uc_free) begin
      m_ucl_done_data <= s_cresp_data[`BSK_XLEN-1:0];
    end
    if (send_load) begin
      m_creq_id <= {{(`BSK_CL_ID_W - IW) {1'b0}}, send_id};
      case (kind_reg[send_id])
        KIND_READ: m_creq_op <= `BSK_CREQ_READ_SHARED;
        KIND_OWN: m_creq_op <= `BSK_CREQ_READ_UNIQUE;
        KIND_UPGRADE: m_creq_op <= `BSK_CREQ_CLEAN_UNIQUE;
        default: m_creq_op <= uc_read_reg ? `BSK_CREQ_READ_NOSNOOP : `BSK_CREQ_WRITE_NOSNOOP;
      endcase
      if (uncached_kind[send_id]) begin
        m_creq_addr <= uc_addr_reg;
        m_creq_size <= uc_size_reg;
        m_creq_data <= uc_data_reg;
        m_creq_mask <= uc_mask_reg;
      end else begin
        m_creq_addr <= {line_reg[send_id], {`BSK_L1_LINE_LSB{1'b0}}};
        m_creq_size <= `BSK_SIZE_D;
        m_creq_data <= {`BSK_XLEN{1'b0}};
        m_creq_mask <= 8'd0;
      end
    end
  end

endmodule
