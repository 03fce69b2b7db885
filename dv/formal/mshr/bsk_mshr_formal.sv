// MSHR no-loss proof harness

`include "bsk_defines.vh"

module bsk_mshr_formal (
    input logic clk,
    input logic rst_n,

    // Watched MSHR, held from the first cycle
    input logic [`BSK_MSHR_W-1:0] watch_id,

    // Tag-stage lookups and load misses of the cycle after
    input logic [2:0] lookup_valid,
    input logic [5:0] lookup_line,
    input logic [1:0] miss_valid,
    input logic [1:0] miss_unique,
    input logic [1:0] miss_block,
    input logic [2*`BSK_LQ_IDX_W-1:0] miss_lq_idx,
    input logic [`BSK_LQ_IDX_W-1:0] lq_commit_idx,

    // Store probe, drain lane and uncached accesses
    input logic       probe_valid,
    input logic       probe_upgrade,
    input logic       lane_valid,
    input logic [1:0] lane_line,
    input logic       lane_upgrade,
    input logic       uc_valid,
    input logic       ucl_valid,

    // L2 and fill engine
    input logic                   creq_ready,
    input logic                   resp_valid,
    input logic [`BSK_CRSP_W-1:0] resp_op,
    input logic [`BSK_MSHR_W-1:0] resp_id,
    input logic                   fill_finish
);

  localparam int IW = `BSK_MSHR_W;
  localparam int N = `BSK_MSHR_N;
  localparam int LINE = `BSK_LINE_W;

  // Set the environment deadlines and the progress bounds
  localparam int RESPONSE_LIMIT = 4;
  localparam int FILL_LIMIT = 2;
  localparam int SEND_BOUND = 6;
  localparam int ANSWER_BOUND = 6;
  localparam int WAKE_BOUND = 4;

  // Name the reference states of the watched MSHR
  localparam logic [2:0] WATCH_FREE = 3'd0;
  localparam logic [2:0] WATCH_ALLOCATED = 3'd1;
  localparam logic [2:0] WATCH_SENT = 3'd2;
  localparam logic [2:0] WATCH_ANSWERED = 3'd3;
  localparam logic [2:0] WATCH_FILLED = 3'd4;
  localparam logic [2:0] WATCH_FAILED = 3'd5;
  localparam logic [2:0] WATCH_UNCACHED = 3'd6;

  // The proof tools start from the declaration value, so it stands in for a reset
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [IW-1:0] watch_id_reg;
  always_ff @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    watch_id_reg <= watch_id;
  end

  // Hold reset in the first cycle only, and the watched MSHR after it
  always_comb begin
    assume (rst_n == !first_cycle_reg);
    if (!first_cycle_reg) assume (watch_id == watch_id_reg);
  end

  // Follow each miss with the tag-stage lookup of the cycle before, on the same line
  logic [2:0] lookup_valid_reg;
  logic [5:0] lookup_line_reg;
  always_ff @(posedge clk) begin
    lookup_valid_reg <= rst_n ? lookup_valid : 3'd0;
    lookup_line_reg  <= lookup_line;
  end
  always_comb begin
    assume (!miss_valid[0] || lookup_valid_reg[0]);
    assume (!miss_valid[1] || lookup_valid_reg[1]);
    assume (!probe_valid || lookup_valid_reg[2]);
  end

  function automatic logic [LINE-1:0] wide_line(input logic [1:0] line);
    return {{(LINE - 2) {1'b0}}, line};
  endfunction

  // Hold the uncached store and load until they are taken
  logic uc_valid_reg;
  logic uc_ready;
  logic ucl_valid_reg;
  logic ucl_ready;
  always_ff @(posedge clk) begin
    uc_valid_reg  <= rst_n && uc_valid && !uc_ready;
    ucl_valid_reg <= rst_n && ucl_valid && !ucl_ready;
  end
  always_comb begin
    if (uc_valid_reg) assume (uc_valid);
    if (ucl_valid_reg) assume (ucl_valid);
  end

  // Model the fill engine, one fill at a time
  logic fill_valid;
  logic [IW-1:0] fill_id;
  logic fill_busy_reg;
  logic [IW-1:0] fill_id_reg;
  logic [1:0] fill_age_reg;
  wire fill_take = fill_valid && !fill_busy_reg;
  wire fill_done = fill_busy_reg && fill_finish;
  always_comb begin
    if (fill_busy_reg && fill_age_reg == 2'(FILL_LIMIT - 1)) assume (fill_finish);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_busy_reg <= 1'b0;
      fill_age_reg  <= 2'd0;
    end else if (fill_take) begin
      fill_busy_reg <= 1'b1;
      fill_id_reg   <= fill_id;
      fill_age_reg  <= 2'd0;
    end else if (fill_done) begin
      fill_busy_reg <= 1'b0;
    end else if (fill_busy_reg) begin
      fill_age_reg <= fill_age_reg + 2'd1;
    end
  end

  // Instantiate the MSHR file
  logic creq_valid;
  logic [`BSK_CREQ_W-1:0] creq_op;
  logic [`BSK_CL_ID_W-1:0] creq_id;
  logic [1:0] miss_ack;
  logic [2*IW-1:0] miss_id;
  logic lane_ack;
  logic [IW-1:0] lane_id;
  logic uc_done_valid;
  logic uc_done_error;
  logic ucl_done_valid;
  logic ucl_done_error;
  logic wake_valid;
  logic [IW-1:0] wake_mshr;
  logic wake_error;

  // Send the second data beat right after the first
  logic beat_reg;
  wire resp_beat = beat_reg;

  // Leave the outputs outside the property open
  /* verilator lint_off PINCONNECTEMPTY */
  bsk_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .mode_mshr_cap(6'd2),
      .lookup_valid(lookup_valid),
      .lookup_line({
        wide_line(lookup_line[5:4]), wide_line(lookup_line[3:2]), wide_line(lookup_line[1:0])
      }),
      .lookup_hit(),
      .lookup_id(),
      .lookup_err(),
      .miss_valid(miss_valid),
      .miss_line({wide_line(lookup_line_reg[3:2]), wide_line(lookup_line_reg[1:0])}),
      .miss_unique(miss_unique),
      .miss_block(miss_block),
      .miss_ack(miss_ack),
      .miss_id(miss_id),
      .line_alloc(),
      .miss_lq_idx(miss_lq_idx),
      .lq_commit_idx(lq_commit_idx),
      .miss_kept(),
      .probe_valid(probe_valid),
      .probe_line(wide_line(lookup_line_reg[5:4])),
      .probe_upgrade(probe_upgrade),
      .probe_way(3'd0),
      .lane_alloc_valid(lane_valid),
      .lane_alloc_line(wide_line(lane_line)),
      .lane_alloc_upgrade(lane_upgrade),
      .lane_alloc_way(3'd0),
      .lane_alloc_ack(lane_ack),
      .lane_alloc_id(lane_id),
      .query_line({LINE{1'b0}}),
      .query_hit(),
      .query_id(),
      .query_pending(),
      .pin_ways(),
      .fill_valid(fill_valid),
      .fill_id(fill_id),
      .fill_line(),
      .fill_upgrade(),
      .fill_state(),
      .fill_way(),
      .fill_take(fill_take),
      .fill_done(fill_done),
      .fill_defer(1'b0),
      .fill_done_id(fill_id_reg),
      .fill_rd_en(1'b0),
      .fill_rd_id({IW{1'b0}}),
      .fill_rd_beat(1'b0),
      .fill_rd_data(),
      .wbb_line({(`BSK_WBB_N * LINE) {1'b0}}),
      .wbb_pending({`BSK_WBB_N{1'b0}}),
      .s_uc_valid(uc_valid),
      .s_uc_ready(uc_ready),
      .s_uc_addr(48'd0),
      .s_uc_size(2'd3),
      .s_uc_data(64'd0),
      .s_uc_mask(8'hFF),
      .s_uc_done_valid(uc_done_valid),
      .s_uc_done_error(uc_done_error),
      .s_ucl_valid(ucl_valid),
      .s_ucl_ready(ucl_ready),
      .s_ucl_addr(48'd0),
      .s_ucl_size(2'd3),
      .m_ucl_done_valid(ucl_done_valid),
      .m_ucl_done_data(),
      .m_ucl_done_error(ucl_done_error),
      .m_creq_valid(creq_valid),
      .m_creq_ready(creq_ready),
      .m_creq_op(creq_op),
      .m_creq_id(creq_id),
      .m_creq_addr(),
      .m_creq_size(),
      .m_creq_data(),
      .m_creq_mask(),
      .s_cresp_valid(resp_valid),
      .s_cresp_op(resp_op),
      .s_cresp_id({{(`BSK_CL_ID_W - IW) {1'b0}}, resp_id}),
      .s_cresp_beat(resp_beat),
      .s_cresp_state(`BSK_GRANT_E),
      .s_cresp_data({`BSK_BEAT_W{1'b0}}),
      .m_wake_fill_valid(wake_valid),
      .m_wake_fill_mshr(wake_mshr),
      .m_wake_mshr_free(),
      .wake_error(wake_error),
      .wake_own()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Model the L2 with one answer per request
  logic [N-1:0] open_reg;
  logic [`BSK_CREQ_W-1:0] open_op_reg[N];
  logic [IW-1:0] beat_id_reg;
  wire request_sent = creq_valid && creq_ready;
  wire [IW-1:0] request_id = creq_id[IW-1:0];
  wire [`BSK_CREQ_W-1:0] open_op = open_op_reg[resp_id];
  wire line_read = open_op == `BSK_CREQ_READ_SHARED || open_op == `BSK_CREQ_READ_UNIQUE;
  wire upgrade = open_op == `BSK_CREQ_CLEAN_UNIQUE;
  wire uncached_write = open_op == `BSK_CREQ_WRITE_NOSNOOP;
  wire uncached_read = open_op == `BSK_CREQ_READ_NOSNOOP;
  wire final_response = resp_valid && (resp_op != `BSK_CRSP_DATA || beat_reg);

  always_comb begin
    if (beat_reg) assume (resp_valid && resp_op == `BSK_CRSP_DATA && resp_id == beat_id_reg);
    if (resp_valid && !beat_reg) begin
      assume (open_reg[resp_id]);
      assume (resp_op == `BSK_CRSP_ERROR ||
              (resp_op == `BSK_CRSP_DATA && (line_read || upgrade)) ||
              (resp_op == `BSK_CRSP_UPG_ACK && upgrade) ||
              (resp_op == `BSK_CRSP_WR_ACK && uncached_write) ||
              (resp_op == `BSK_CRSP_UNC_DATA && uncached_read));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
      beat_reg <= 1'b0;
    end else begin
      beat_reg <= resp_valid && resp_op == `BSK_CRSP_DATA && !beat_reg;
      if (resp_valid) beat_id_reg <= resp_id;
      if (final_response) open_reg[resp_id] <= 1'b0;
      if (request_sent) begin
        open_reg[request_id] <= 1'b1;
        open_op_reg[request_id] <= creq_op;
      end
    end
  end

  // Answer the watched request in time and accept requests often enough
  logic [2:0] watch_wait_reg;
  logic creq_stalled_reg;
  always_comb begin
    if (open_reg[watch_id] && watch_wait_reg == 3'(RESPONSE_LIMIT) && !beat_reg) begin
      assume (resp_valid && resp_id == watch_id);
    end
    if (creq_stalled_reg) assume (creq_ready);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_wait_reg   <= 3'd0;
      creq_stalled_reg <= 1'b0;
    end else begin
      watch_wait_reg   <= open_reg[watch_id] ? watch_wait_reg + 3'd1 : 3'd0;
      creq_stalled_reg <= creq_valid && !creq_ready;
    end
  end

  // Expect each uncached answer on the done port of its kind the cycle after
  logic uc_answer_reg;
  logic ucl_answer_reg;
  logic uc_error_reg;
  always_ff @(posedge clk) begin
    uc_answer_reg  <= rst_n && final_response && uncached_write;
    ucl_answer_reg <= rst_n && final_response && uncached_read;
    uc_error_reg   <= resp_op == `BSK_CRSP_ERROR;
  end

  always_comb begin
    if (rst_n) assert (uc_done_valid == uc_answer_reg);
    if (rst_n && uc_done_valid) assert (uc_done_error == uc_error_reg);
    if (rst_n) assert (ucl_done_valid == ucl_answer_reg);
    if (rst_n && ucl_done_valid) assert (ucl_done_error == uc_error_reg);
  end

  // Track the watched MSHR
  logic [2:0] watch_state_reg;
  logic [3:0] watch_age_reg;
  logic [2:0] watch_state_next;

  wire watch_acked = (miss_ack[0] && miss_id[0+:IW] == watch_id) ||
      (miss_ack[1] && miss_id[IW+:IW] == watch_id) || (lane_ack && lane_id == watch_id);
  wire watch_request = request_sent && request_id == watch_id;
  wire watch_response = final_response && resp_id == watch_id;
  wire watch_fill_done = fill_done && fill_id_reg == watch_id;
  wire watch_wake = wake_valid && wake_mshr == watch_id;

  always_comb begin
    watch_state_next = watch_state_reg;
    case (watch_state_reg)
      WATCH_FREE: begin
        if (watch_request) begin
          watch_state_next = (creq_op == `BSK_CREQ_WRITE_NOSNOOP ||
                              creq_op == `BSK_CREQ_READ_NOSNOOP) ? WATCH_UNCACHED : WATCH_SENT;
        end else if (watch_acked) begin
          watch_state_next = WATCH_ALLOCATED;
        end
      end
      WATCH_ALLOCATED: if (watch_request) watch_state_next = WATCH_SENT;
      WATCH_SENT: begin
        if (watch_response) begin
          watch_state_next = resp_op == `BSK_CRSP_ERROR ? WATCH_FAILED : WATCH_ANSWERED;
        end
      end
      WATCH_ANSWERED: if (watch_fill_done) watch_state_next = WATCH_FILLED;
      WATCH_UNCACHED: if (watch_response) watch_state_next = WATCH_FREE;
      default: if (watch_wake) watch_state_next = WATCH_FREE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_state_reg <= WATCH_FREE;
      watch_age_reg   <= 4'd0;
    end else begin
      watch_state_reg <= watch_state_next;
      if (watch_state_next != watch_state_reg) watch_age_reg <= 4'd0;
      else if (watch_age_reg != 4'hF) watch_age_reg <= watch_age_reg + 4'd1;
    end
  end

  // Check requests, fills and wakes of the watched MSHR
  always_comb begin
    if (rst_n && watch_request) begin
      assert (watch_state_reg == WATCH_FREE || watch_state_reg == WATCH_ALLOCATED);
    end
    if (rst_n && watch_acked) begin
      assert (watch_state_reg != WATCH_UNCACHED);
    end
    if (rst_n && watch_wake) begin
      assert (watch_state_reg == WATCH_FILLED || watch_state_reg == WATCH_FAILED);
      assert (wake_error == (watch_state_reg == WATCH_FAILED));
    end
    if (rst_n && watch_fill_done) begin
      assert (watch_state_reg == WATCH_ANSWERED);
    end
    if (rst_n && fill_take && fill_id == watch_id) begin
      assert (watch_state_reg == WATCH_ANSWERED);
    end
  end

  // Check progress of the watched MSHR
  always_comb begin
    if (rst_n && watch_state_reg == WATCH_ALLOCATED) begin
      assert (watch_age_reg < 4'(SEND_BOUND));
    end
    if (rst_n && watch_state_reg == WATCH_ANSWERED) begin
      assert (watch_age_reg < 4'(ANSWER_BOUND));
    end
    if (rst_n && (watch_state_reg == WATCH_FILLED || watch_state_reg == WATCH_FAILED)) begin
      assert (watch_age_reg < 4'(WAKE_BOUND));
    end
  end

  // Strengthen the induction
  // These look inside the MSHR file so that k-induction closes. They are
  // asserted like the properties, so a wrong one fails the proof.
  localparam logic [1:0] PHASE_REQ = 2'd0;
  localparam logic [1:0] PHASE_SENT = 2'd1;
  localparam logic [1:0] PHASE_RESP = 2'd2;
  localparam logic [1:0] PHASE_FILL = 2'd3;
  localparam logic [1:0] KIND_READ = 2'd0;
  localparam logic [1:0] KIND_OWN = 2'd1;
  localparam logic [1:0] KIND_UPGRADE = 2'd2;
  localparam logic [1:0] KIND_UNCACHED = 2'd3;

  wire [N-1:0] busy = u_mshr.busy_reg;
  wire [N-1:0] wake = u_mshr.wake_reg;
  wire [N-1:0] uncached = u_mshr.uncached_kind;
  wire held_valid = u_mshr.creq_valid_reg;
  wire [IW-1:0] held_id = creq_id[IW-1:0];

  // Name the request a kind sends
  function automatic logic [`BSK_CREQ_W-1:0] kind_request(input logic [1:0] kind, input logic read);
    case (kind)
      KIND_READ: return `BSK_CREQ_READ_SHARED;
      KIND_OWN: return `BSK_CREQ_READ_UNIQUE;
      KIND_UPGRADE: return `BSK_CREQ_CLEAN_UNIQUE;
      default: return read ? `BSK_CREQ_READ_NOSNOOP : `BSK_CREQ_WRITE_NOSNOOP;
    endcase
  endfunction

  // Count occupied and uncached entries
  logic [IW:0] occupied;
  logic [IW:0] uncached_busy;
  always_comb begin
    occupied = '0;
    uncached_busy = '0;
    for (int id = 0; id < N; id++) begin
      occupied = occupied + (IW + 1)'(busy[id] || wake[id]);
      uncached_busy = uncached_busy + (IW + 1)'(busy[id] && uncached[id]);
    end
  end

  // Check entries against the models
  always_comb begin
    if (rst_n && !first_cycle_reg) begin
      assert (u_mshr.occupied_count_reg == occupied);
      assert (occupied <= (IW + 1)'(2));
      assert ((wake & busy) == '0);
      assert ((u_mshr.err_reg & busy) == '0);
      assert (u_mshr.wait_wb_reg == '0 && u_mshr.deferred_reg == '0);
      assert (uncached_busy <= (IW + 1)'(1));
      assert (u_mshr.uc_busy_reg == (uncached_busy != '0));
      if (held_valid) begin
        assert (busy[held_id] && u_mshr.phase_reg[held_id] == PHASE_SENT);
        assert (creq_op == kind_request(u_mshr.kind_reg[held_id], u_mshr.uc_read_reg));
      end
      for (int id = 0; id < N; id++) begin
        if (busy[id] && u_mshr.phase_reg[id] == PHASE_SENT &&
            !(held_valid && held_id == IW'(id))) begin
          assert (open_reg[id]);
        end
        if (open_reg[id]) begin
          assert (busy[id] && u_mshr.phase_reg[id] == PHASE_SENT);
          assert (!(held_valid && held_id == IW'(id)));
          assert (open_op_reg[id] == kind_request(u_mshr.kind_reg[id], u_mshr.uc_read_reg));
        end
        if (busy[id] && uncached[id]) begin
          assert (u_mshr.phase_reg[id] == PHASE_REQ || u_mshr.phase_reg[id] == PHASE_SENT);
        end
        if (busy[id] && u_mshr.phase_reg[id] == PHASE_FILL) begin
          assert (fill_busy_reg && fill_id_reg == IW'(id));
        end
      end
      if (fill_busy_reg) begin
        assert (busy[fill_id_reg] && u_mshr.phase_reg[fill_id_reg] == PHASE_FILL);
        assert (fill_age_reg < 2'(FILL_LIMIT));
      end
      if (beat_reg) begin
        assert (open_reg[beat_id_reg] && !uncached[beat_id_reg]);
      end
      for (int port = 0; port < 2; port++) begin
        if (u_mshr.last_valid_reg[port]) begin
          assert (busy[u_mshr.last_id_reg[port*IW+:IW]] &&
                  !uncached[u_mshr.last_id_reg[port*IW+:IW]]);
        end
      end
      for (int port = 0; port < 3; port++) begin
        if (u_mshr.s3_hit_reg[port] && busy[u_mshr.s3_id_reg[port*IW+:IW]]) begin
          assert (!uncached[u_mshr.s3_id_reg[port*IW+:IW]]);
        end
      end
    end
  end

  // Check the watched entry
  wire watch_held = held_valid && held_id == watch_id;
  wire [1:0] watch_phase = u_mshr.phase_reg[watch_id];
  wire watch_waiting = (watch_phase == PHASE_REQ && !watch_held) ||
      (watch_phase == PHASE_SENT && watch_held);
  always_comb begin
    if (rst_n && !first_cycle_reg) begin
      case (watch_state_reg)
        WATCH_FREE: assert (!wake[watch_id] && (!busy[watch_id] || watch_waiting));
        WATCH_ALLOCATED: begin
          assert (busy[watch_id] && !uncached[watch_id] && watch_waiting);
          assert (!u_mshr.wake_error_reg[watch_id]);
        end
        WATCH_SENT: begin
          assert (busy[watch_id] && !uncached[watch_id] && watch_phase == PHASE_SENT);
          assert (!watch_held);
          assert (!u_mshr.wake_error_reg[watch_id]);
        end
        WATCH_ANSWERED: begin
          assert (busy[watch_id] && !uncached[watch_id]);
          assert (!u_mshr.wake_error_reg[watch_id]);
          assert (watch_phase == PHASE_RESP || watch_phase == PHASE_FILL);
        end
        WATCH_FILLED: begin
          assert (wake[watch_id] && !u_mshr.err_reg[watch_id]);
          assert (!u_mshr.wake_error_reg[watch_id]);
        end
        WATCH_FAILED: assert (wake[watch_id] && u_mshr.wake_error_reg[watch_id]);
        WATCH_UNCACHED: begin
          assert (busy[watch_id] && uncached[watch_id] && watch_phase == PHASE_SENT);
          assert (!watch_held);
        end
        default: assert (1'b0);
      endcase
    end
  end

  // Cover the main cases at the proof depth
  always_comb begin
    if (rst_n) cover (watch_wake && watch_state_reg == WATCH_FILLED);
    if (rst_n) cover (watch_wake && watch_state_reg == WATCH_FAILED);
    if (rst_n) cover (watch_response && watch_state_reg == WATCH_UNCACHED);
    if (rst_n) cover (ucl_done_valid && !ucl_done_error);
    if (rst_n) cover (watch_acked && watch_state_reg == WATCH_SENT);
  end

endmodule
