// L1 data cache unit test

`include "bsk_defines.vh"

module tb_bsk_l1d;

  localparam int LW = `BSK_LINE_W;
  localparam int TW = `BSK_L1_TAG_W;
  localparam int SW = `BSK_L1_SET_W;
  localparam int WW = `BSK_L1_WAY_W;
  localparam int IW = `BSK_MSHR_W;
  localparam int BW = `BSK_BEAT_W;
  localparam int MAX_CYCLES = 400000;
  localparam int LOAD_TIMEOUT = 20000;
  localparam logic [47:0] UC_BASE = 48'h0000_0000_1000;

  logic clk;
  logic rst_n = 1'b0;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT ports
  logic [1:0] lp_s1_valid;
  logic [2*SW-1:0] lp_s1_set;
  logic [1:0] lp_s2_valid;
  logic [2*TW-1:0] lp_s2_ptag;
  logic [1:0] lp_s2_hit;
  logic [5:0] lp_s2_way;
  logic [1:0] lp_s2_mshr_hit;
  logic [2*IW-1:0] lp_s2_mshr_id;
  logic [1:0] lp_s2_err;
  logic [1:0] lp_s3_rd_valid;
  logic [2*SW-1:0] lp_s3_set;
  logic [5:0] lp_s3_way;
  logic [5:0] lp_s3_bank;
  logic [1:0] lp_s3_grant;
  logic [1:0] lp_s3_miss_valid;
  logic [2*LW-1:0] lp_s3_miss_line;
  logic [1:0] lp_s3_miss_unique;
  logic [1:0] lp_s3_miss_ack;
  logic [2*IW-1:0] lp_s3_miss_id;
  logic [127:0] lp_s4_data;
  logic [1:0] lp_s4_cancel;
  logic pf_s1_valid;
  logic [SW-1:0] pf_s1_set;
  logic pf_s2_valid;
  logic [TW-1:0] pf_s2_ptag;
  logic pf_s2_hit;
  logic [1:0] pf_s2_state;
  logic pf_s3_valid;
  logic [LW-1:0] pf_s3_line;
  logic pf_s3_upgrade;
  logic [1:0] dr_req_valid;
  logic [2*LW-1:0] dr_req_line;
  logic [1:0] dr_grant_valid;
  logic [5:0] dr_grant_way;
  logic [1:0] dr_grant_error;
  logic [1:0] dr_wr_valid;
  logic [5:0] dr_wr_bank;
  logic [127:0] dr_wr_data;
  logic [15:0] dr_wr_mask;
  logic [1:0] dr_wr_ready;
  logic [1:0] dr_release;
  logic sb_full;
  logic uc_valid;
  logic uc_ready;
  logic [47:0] uc_addr;
  logic [1:0] uc_size;
  logic [63:0] uc_data;
  logic [7:0] uc_mask;
  logic uc_done_valid;
  logic uc_done_error;
  logic ev_valid;
  logic ev_row;
  logic sb_ahead = 1'b0;
  logic [1:0] ld_forward = 2'b00;
  logic [LW-1:0] ev_line;
  logic wake_fill_valid;
  logic [IW-1:0] wake_fill_mshr;
  logic wake_mshr_free;
  logic [7:0] mode_way_en;
  logic [5:0] mode_mshr_cap;
  logic fl_valid;
  logic fl_ready;
  logic [SW-1:0] fl_set;
  logic [2:0] fl_way;
  logic fl_done_valid;
  logic creq_valid;
  logic creq_ready;
  logic [2:0] creq_op;
  logic [4:0] creq_id;
  logic [47:0] creq_addr;
  logic [1:0] creq_size;
  logic [63:0] creq_data;
  logic [7:0] creq_mask;
  logic cresp_valid;
  logic [2:0] cresp_op;
  logic [4:0] cresp_id;
  logic cresp_beat;
  logic [1:0] cresp_state;
  logic [BW-1:0] cresp_data;
  logic csnp_valid;
  logic csnp_ready;
  logic csnp_op;
  logic [3:0] csnp_id;
  logic [47:0] csnp_addr;
  logic cwb_valid;
  logic cwb_ready;
  logic [1:0] cwb_op;
  logic [4:0] cwb_id;
  logic [47:0] cwb_addr;
  logic cwb_beat;
  logic [BW-1:0] cwb_data;
  logic [1:0] l1_miss_count;
  logic at_valid = 1'b0;
  logic [1:0] at_kind = `BSK_AT_AMO;
  logic [3:0] at_func = `BSK_AMO_SWAP;
  logic [47:0] at_addr = 48'd0;
  logic [1:0] at_size = `BSK_SIZE_D;
  logic [63:0] at_data = 64'd0;
  logic resv_set = 1'b0;
  logic [LW-1:0] resv_line = '0;
  logic resv_clear = 1'b0;

  // LQ pointers and dispatch
  // They stay tied together outside the line-mark case, so no LQ entry is live.
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  logic [LQP-1:0] lq_tail = '0;
  logic [LQP-1:0] lq_commit = '0;
  logic [`BSK_DISP_SLOTS-1:0] disp_lq_alloc = '0;
  logic [`BSK_DISP_SLOTS*LQP-1:0] disp_lq_ptr = '0;
  logic [1:0] lp_s3_lq_valid;
  logic [2*LQI-1:0] lp_s3_lq_idx;
  logic [1:0] lp_s4_value;
  logic [2*LQI-1:0] lp_s4_lq_idx;

  // Atomic traffic state
  // +atomics hands AMOs and SCs to the L1 while the drain lanes release their
  // last entries. at_window is set from the request until two cycles after its
  // done pulse, while a load or writeback of the word may carry either value.
  bit atomics = $test$plusargs("atomics");
  bit at_enabled;
  bit at_hold_stores;
  int at_phase;
  bit at_window;
  logic [63:0] at_old_word;
  logic [63:0] at_new_word;
  logic at_ready;
  logic at_done_valid;
  logic [63:0] at_done_data;
  logic at_done_error;

  bsk_l1d dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_lp_s1_valid      (lp_s1_valid),
      .s_lp_s1_set        (lp_s1_set),
      .s_lp_s2_valid      (lp_s2_valid),
      .s_lp_s2_ptag       (lp_s2_ptag),
      .s_lp_s2_hit        (lp_s2_hit),
      .s_lp_s2_way        (lp_s2_way),
      .s_lp_s2_mshr_hit   (lp_s2_mshr_hit),
      .s_lp_s2_mshr_id    (lp_s2_mshr_id),
      .s_lp_s2_err        (lp_s2_err),
      .s_lp_s3_rd_valid   (lp_s3_rd_valid),
      .s_lp_s3_set        (lp_s3_set),
      .s_lp_s3_way        (lp_s3_way),
      .s_lp_s3_bank       (lp_s3_bank),
      .s_lp_s3_grant      (lp_s3_grant),
      .s_lp_s3_miss_valid (lp_s3_miss_valid),
      .s_lp_s3_miss_line  (lp_s3_miss_line),
      .s_lp_s3_miss_unique(lp_s3_miss_unique),
      .s_lp_s3_lq_idx     (lp_s3_lq_idx),
      .s_lp_s4_kept       (),
      .s_lp_s3_miss_ack   (lp_s3_miss_ack),
      .s_lp_s3_miss_id    (lp_s3_miss_id),
      .s_lp_s4_data       (lp_s4_data),
      .s_lp_s4_cancel     (lp_s4_cancel),
      .s_pf_s1_valid      (pf_s1_valid),
      .s_pf_s1_set        (pf_s1_set),
      .s_pf_s2_valid      (pf_s2_valid),
      .s_pf_s2_ptag       (pf_s2_ptag),
      .s_pf_s2_hit        (pf_s2_hit),
      .s_pf_s2_state      (pf_s2_state),
      .s_pf_s3_valid      (pf_s3_valid),
      .s_pf_s3_line       (pf_s3_line),
      .s_pf_s3_upgrade    (pf_s3_upgrade),
      .s_dr_req_valid     (dr_req_valid),
      .s_dr_req_line      (dr_req_line),
      .s_dr_req_slot      (4'd0),
      .s_dr_grant_valid   (dr_grant_valid),
      .s_dr_grant_way     (dr_grant_way),
      .s_dr_grant_error   (dr_grant_error),
      .s_dr_wr_valid      (dr_wr_valid),
      .s_dr_wr_slot       (4'd0),
      .s_dr_wr_bank       (dr_wr_bank),
      .s_dr_wr_data       (dr_wr_data),
      .s_dr_wr_mask       (dr_wr_mask),
      .s_dr_wr_ready      (dr_wr_ready),
      .s_dr_release       ({3'd0, dr_release[1], 3'd0, dr_release[0]}),
      .sb_full            (sb_full),
      .s_uc_valid         (uc_valid),
      .s_uc_ready         (uc_ready),
      .s_uc_addr          (uc_addr),
      .s_uc_size          (uc_size),
      .s_uc_data          (uc_data),
      .s_uc_mask          (uc_mask),
      .s_uc_done_valid    (uc_done_valid),
      .s_uc_done_error    (uc_done_error),
      .m_ev_valid         (ev_valid),
      .m_ev_row           (ev_row),
      .m_ev_line          (ev_line),
      .lq_tail            (lq_tail),
      .lq_commit          (lq_commit),
      .sb_l1_ahead        (sb_ahead),
      .ld_forward         (ld_forward),
      .m_wake_fill_valid  (wake_fill_valid),
      .m_wake_fill_mshr   (wake_fill_mshr),
      .m_wake_mshr_free   (wake_mshr_free),
      .mode_way_en        (mode_way_en),
      .mode_mshr_cap      (mode_mshr_cap),
      .s_fl_valid         (fl_valid),
      .s_fl_ready         (fl_ready),
      .s_fl_set           (fl_set),
      .s_fl_way           (fl_way),
      .m_fl_done_valid    (fl_done_valid),
      .m_creq_valid       (creq_valid),
      .m_creq_ready       (creq_ready),
      .m_creq_op          (creq_op),
      .m_creq_id          (creq_id),
      .m_creq_addr        (creq_addr),
      .m_creq_size        (creq_size),
      .m_creq_data        (creq_data),
      .m_creq_mask        (creq_mask),
      .s_cresp_valid      (cresp_valid),
      .s_cresp_op         (cresp_op),
      .s_cresp_id         (cresp_id),
      .s_cresp_beat       (cresp_beat),
      .s_cresp_state      (cresp_state),
      .s_cresp_data       (cresp_data),
      .s_csnp_valid       (csnp_valid),
      .s_csnp_ready       (csnp_ready),
      .s_csnp_op          (csnp_op),
      .s_csnp_id          (csnp_id),
      .s_csnp_addr        (csnp_addr),
      .m_cwb_valid        (cwb_valid),
      .m_cwb_ready        (cwb_ready),
      .m_cwb_op           (cwb_op),
      .m_cwb_id           (cwb_id),
      .m_cwb_addr         (cwb_addr),
      .m_cwb_beat         (cwb_beat),
      .m_cwb_data         (cwb_data),
      .s_at_valid         (at_valid),
      .s_at_ready         (at_ready),
      .s_at_kind          (at_kind),
      .s_at_func          (at_func),
      .s_at_addr          (at_addr),
      .s_at_size          (at_size),
      .s_at_data          (at_data),
      .m_at_done_valid    (at_done_valid),
      .m_at_done_data     (at_done_data),
      .m_at_done_error    (at_done_error),
      .s_resv_set         (resv_set),
      .s_resv_line        (resv_line),
      .s_resv_clear       (resv_clear),
      .l1_miss_count      (l1_miss_count)
  );

  // Check the SSBF row writes against the reads of live LQ entries
  // Only loads that hold an LQ entry count as reads. The model takes a load's
  // value in S4, one cycle after the grant.
  bsk_l1_marks_sva #(
      .VALUE_DELAY(1)
  ) u_marks_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .lq_tail      (lq_tail),
      .lq_commit    (lq_commit),
      .disp_lq_alloc(disp_lq_alloc),
      .s_disp_lq_ptr(disp_lq_ptr),
      .read_grant   (lp_s3_grant & lp_s3_lq_valid),
      .read_late    (2'b00),
      .read_lq_idx  (lp_s3_lq_idx),
      .read_line    (lp_s3_miss_line),
      .value_valid  (lp_s4_value),
      .value_lq_idx (lp_s4_lq_idx),
      .ev_valid     (ev_valid),
      .ev_row       (ev_row),
      .ev_line      (ev_line),
      .advance      (dut.u_ctrl.u_state.u_marks.advance),
      .store_marked (|dut.u_ctrl.u_state.u_marks.store_wr_valid && dut.u_ctrl.u_state.u_marks.forward_live)
  );

  // Memory model

  // The L2 copy of every line and the value every line must have
  logic [511:0] l2_mem [logic [LW-1:0]];
  logic [511:0] ref_mem[logic [LW-1:0]];

  function automatic logic [511:0] initial_line(logic [LW-1:0] line);
    logic [511:0] value;
    for (int w = 0; w < 8; w++) begin
      value[w*64+:64] = {line[31:0] ^ 32'h5a5a_0000, 24'h0, 5'd0, w[2:0]} * 64'h9e37_79b9_7f4a_7c15;
    end
    return value;
  endfunction

  function automatic logic [511:0] l2_line(logic [LW-1:0] line);
    if (!l2_mem.exists(line)) l2_mem[line] = initial_line(line);
    return l2_mem[line];
  endfunction

  function automatic logic [511:0] ref_line(logic [LW-1:0] line);
    if (!ref_mem.exists(line)) ref_mem[line] = l2_line(line);
    return ref_mem[line];
  endfunction

  // Address pool
  // Twenty lines share set 3 and ten share set 5, so fills evict and write
  // back. Lines with tag 0xE00 and above answer every request with Error.
  logic [LW-1:0] pool[$];
  logic [LW-1:0] error_lines[$];

  function automatic logic is_error_line(logic [LW-1:0] line);
    return line[LW-1:SW] >= 36'hE00;
  endfunction

  // Send all traffic to these lines while the list is not empty
  logic [LW-1:0] hot_lines[$];
  bit check_priority;
  bit priority_broken;
  int priority_loads;

  function automatic logic [LW-1:0] pick_line(int error_percent);
    if (hot_lines.size() > 0) return hot_lines[$urandom_range(hot_lines.size()-1)];
    if ($urandom_range(99) < error_percent)
      return error_lines[$urandom_range(error_lines.size()-1)];
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  // L2 model

  typedef struct {
    int due;
    logic [2:0] op;
    logic [4:0] id;
    logic [LW-1:0] line;
    logic [1:0] kind;  // 0 ReadShared, 1 ReadUnique, 2 CleanUnique, 3 other
  } resp_t;

  // Directory view of the L1: 0 I, 1 S, 2 E or M
  int dir_state[logic [LW-1:0]];
  bit line_pending[logic [LW-1:0]];
  logic [IW-1:0] line_mshr[logic [LW-1:0]];
  bit wb_pending[logic [LW-1:0]];
  bit ev_seen[logic [LW-1:0]];
  bit mshr_busy[32];
  bit wbb_busy[`BSK_WBB_N];
  resp_t resp_queue[$];
  int cycle;

  // Response channel in flight
  bit resp_second_beat;
  resp_t resp_current;
  logic [511:0] resp_line_data;
  logic [1:0] resp_grant;

  // Snoop in flight
  bit snoop_issued;
  bit snoop_waiting;
  logic [LW-1:0] snoop_line;
  logic snoop_downgrade;
  logic [3:0] snoop_id;
  bit snoop_ev_seen;
  logic [3:0] csnp_id_sent;

  // Writeback channel collection
  bit wb_first_seen;
  logic [1:0] wb_first_op;
  logic [4:0] wb_first_id;
  logic [47:0] wb_first_addr;
  logic [BW-1:0] wb_first_data;

  // Last uncached write seen
  bit uc_seen;
  logic [47:0] uc_seen_addr;
  logic [63:0] uc_seen_data;
  logic [7:0] uc_seen_mask;
  logic [1:0] uc_seen_size;

  int count_fills;
  int count_misses;
  int count_line_requests;
  int count_writebacks;
  int count_snoops;
  int count_snoop_data;
  int count_upgrades;
  int count_errors;
  int creq_ready_percent;
  int cwb_ready_percent;
  int snoop_per_mille;
  int resp_latency_min = 4;
  int resp_latency_max = 40;
  int wb_ack_latency_max = 30;

  // Snoops sent in the cycle after the last beat of a fill
  int fill_snoop_percent = 30;
  bit fill_snoop_pending;
  int fill_snoop_due;
  logic [LW-1:0] fill_snoop_line;
  int count_fill_snoops;
  int count_early_answers;
  int count_buffer_answers;

  function automatic int dir_of(logic [LW-1:0] line);
    return dir_state.exists(line) ? dir_state[line] : 0;
  endfunction

  task automatic l2_take_request();
    resp_t resp;
    logic [LW-1:0] line;
    line = creq_addr[47:6];
    if (mshr_busy[creq_id]) $fatal(1, "request with busy id %0d", creq_id);
    mshr_busy[creq_id] = 1;
    resp.due = cycle + $urandom_range(resp_latency_min, resp_latency_max);
    resp.id = creq_id;
    resp.line = line;
    if (creq_op == `BSK_CREQ_WRITE_NOSNOOP) begin
      uc_seen = 1;
      uc_seen_addr = creq_addr;
      uc_seen_data = creq_data;
      uc_seen_mask = creq_mask;
      uc_seen_size = creq_size;
      resp.kind = 3;
      resp.op = (creq_addr[47:12] == 36'hE00) ? `BSK_CRSP_ERROR : `BSK_CRSP_WR_ACK;
      resp_queue.push_back(resp);
      return;
    end
    if (creq_addr[5:0] != 0) $fatal(1, "line request not aligned: %h", creq_addr);
    if (line_pending.exists(line) && line_pending[line])
      $fatal(1, "second request for line %h", line);
    if (wb_pending.exists(line) && wb_pending[line])
      $fatal(1, "request for line %h with writeback not acknowledged", line);
    line_pending[line] = 1;
    line_mshr[line] = creq_id;
    case (creq_op)
      `BSK_CREQ_READ_SHARED: resp.kind = 0;
      `BSK_CREQ_READ_UNIQUE: resp.kind = 1;
      `BSK_CREQ_CLEAN_UNIQUE: resp.kind = 2;
      default: $fatal(1, "unexpected request op %0d", creq_op);
    endcase
    resp.op = is_error_line(line) ? `BSK_CRSP_ERROR : `BSK_CRSP_DATA;
    resp_queue.push_back(resp);
  endtask

  // Drive the response channel for this cycle
  task automatic l2_drive_response();
    cresp_valid = 0;
    cresp_op = 0;
    cresp_id = 0;
    cresp_beat = 0;
    cresp_state = 0;
    cresp_data = '0;
    if (resp_second_beat) begin
      cresp_valid = 1;
      cresp_op = `BSK_CRSP_DATA;
      cresp_id = resp_current.id;
      cresp_beat = 1;
      cresp_state = resp_grant;
      cresp_data = resp_line_data[511:256];
      resp_second_beat = 0;
      line_pending[resp_current.line] = 0;
      mshr_busy[resp_current.id] = 0;
      count_fills++;
      if (!fill_snoop_pending && $urandom_range(99) < fill_snoop_percent) begin
        fill_snoop_pending = 1;
        fill_snoop_due = cycle + 1;
        fill_snoop_line = resp_current.line;
      end
      return;
    end
    for (int k = 0; k < resp_queue.size(); k++) begin
      resp_t resp;
      resp = resp_queue[k];
      if (resp.due > cycle) continue;
      if (snoop_issued && resp.kind != 3 && resp.line == snoop_line) continue;
      resp_queue.delete(k);
      cresp_valid = 1;
      cresp_id = resp.id;
      if (resp.op == `BSK_CRSP_DATA && resp.kind == 2 && dir_of(resp.line) == 1) begin
        cresp_op = `BSK_CRSP_UPG_ACK;
        dir_state[resp.line] = 2;
        line_pending[resp.line] = 0;
        mshr_busy[resp.id] = 0;
        count_upgrades++;
      end else if (resp.op == `BSK_CRSP_DATA) begin
        resp_current   = resp;
        resp_line_data = l2_line(resp.line);
        if (resp.kind == 0) resp_grant = ($urandom_range(99) < 30) ? `BSK_GRANT_S : `BSK_GRANT_E;
        else if (resp.kind == 1)
          resp_grant = ($urandom_range(99) < 20) ? `BSK_GRANT_M : `BSK_GRANT_E;
        else resp_grant = `BSK_GRANT_E;
        dir_state[resp.line] = (resp_grant == `BSK_GRANT_S) ? 1 : 2;
        ev_seen[resp.line] = 0;
        cresp_op = `BSK_CRSP_DATA;
        cresp_beat = 0;
        cresp_state = resp_grant;
        cresp_data = resp_line_data[255:0];
        resp_second_beat = 1;
      end else begin
        cresp_op = resp.op;
        if (resp.op == `BSK_CRSP_WB_ACK) begin
          wbb_busy[resp.id[`BSK_WBB_W-1:0]] = 0;
          wb_pending[resp.line]  = 0;
        end else begin
          mshr_busy[resp.id] = 0;
          if (resp.kind != 3) line_pending[resp.line] = 0;
          if (resp.op == `BSK_CRSP_ERROR) count_errors++;
        end
      end
      return;
    end
  endtask

  // Requests in flight never pass the MSHR cap
  // Misses from before a lower cap finish first, so the check waits until the
  // unit reports a free MSHR under the new cap.
  logic [5:0] cap_seen;
  bit cap_settled;

  task automatic check_cap();
    int outstanding;
    int cap;
    outstanding = 0;
    foreach (mshr_busy[k]) outstanding += int'(mshr_busy[k]);
    cap = (mode_mshr_cap == 0) ? 32 : int'(mode_mshr_cap);
    if (mode_mshr_cap != cap_seen) cap_settled = 0;
    cap_seen = mode_mshr_cap;
    if (!cap_settled) begin
      cap_settled = wake_mshr_free;
      return;
    end
    if (outstanding > cap) $fatal(1, "%0d requests in flight with a cap of %0d", outstanding, cap);
    if (outstanding == cap && wake_mshr_free)
      $fatal(1, "MSHR free reported with %0d requests in flight at the cap", outstanding);
  endtask

  // Check a line that has just left the L1 or been cleaned
  task automatic check_l2_line(logic [LW-1:0] line, string what);
    logic [511:0] after;
    after = ref_line(line);
    after[at_addr[5:3]*64+:64] = at_new_word;
    if (l2_line(line) !== ref_line(line) && !(at_window && line == at_addr[47:6] && l2_line(line) === after))
      $fatal(
          1,
          "%s: L2 copy of line %h differs from the expected value\n  l2  %h\n  ref %h",
          what,
          line,
          l2_line(
              line
          ),
          ref_line(
              line
          )
      );
  endtask

  // Take a writeback channel beat
  task automatic l2_take_writeback();
    logic [LW-1:0] line;
    line = cwb_addr[47:6];
    if (cwb_op == `BSK_CWB_SNP_ACK) begin
      if (!snoop_waiting || cwb_id[3:0] != snoop_id || line != snoop_line)
        $fatal(1, "unexpected SnoopAck for line %h", line);
      if (wb_first_seen) $fatal(1, "SnoopAck between writeback beats");
      finish_snoop(0);
      return;
    end
    if (!wb_first_seen) begin
      if (cwb_beat != 0) $fatal(1, "writeback beat 1 without beat 0");
      wb_first_seen = 1;
      wb_first_op   = cwb_op;
      wb_first_id   = cwb_id;
      wb_first_addr = cwb_addr;
      wb_first_data = cwb_data;
      return;
    end
    if (cwb_beat != 1 || cwb_op != wb_first_op || cwb_id != wb_first_id || cwb_addr != wb_first_addr)
      $fatal(1, "writeback beats do not match");
    wb_first_seen = 0;
    if (cwb_op == `BSK_CWB_WRITEBACK) begin
      resp_t resp;
      if (cwb_id >= `BSK_WBB_N || wbb_busy[cwb_id[`BSK_WBB_W-1:0]]) $fatal(1, "writeback with busy id %0d", cwb_id);
      if (!ev_seen.exists(line) || !ev_seen[line])
        $fatal(1, "writeback of line %h without an SSBF event", line);
      wbb_busy[cwb_id[`BSK_WBB_W-1:0]] = 1;
      wb_pending[line] = 1;
      l2_mem[line] = {cwb_data, wb_first_data};
      dir_state[line] = 0;
      check_l2_line(line, "Writeback");
      count_writebacks++;
      resp.due  = cycle + $urandom_range(2, wb_ack_latency_max);
      resp.op   = `BSK_CRSP_WB_ACK;
      resp.id   = cwb_id;
      resp.line = line;
      resp.kind = 3;
      resp_queue.push_back(resp);
    end else if (cwb_op == `BSK_CWB_SNP_DATA) begin
      if (!snoop_waiting || cwb_id[3:0] != snoop_id || line != snoop_line)
        $fatal(1, "unexpected SnoopData for line %h", line);
      if (dir_of(line) != 2) $fatal(1, "SnoopData for line %h that was not granted E or M", line);
      if (!snoop_ev_seen) $fatal(1, "SnoopData for line %h without an SSBF event", line);
      l2_mem[line] = {cwb_data, wb_first_data};
      count_snoop_data++;
      finish_snoop(1);
    end else begin
      $fatal(1, "unexpected writeback op %0d", cwb_op);
    end
  endtask

  // Close a snoop and let another agent write the line
  task automatic finish_snoop(bit with_data);
    logic [511:0] other;
    check_l2_line(snoop_line, with_data ? "SnoopData" : "SnoopAck");
    if (snoop_downgrade) begin
      if (dir_of(snoop_line) != 0) dir_state[snoop_line] = 1;
    end else begin
      dir_state[snoop_line] = 0;
      if ($urandom_range(99) < 50 && !is_error_line(snoop_line)) begin
        other = l2_line(snoop_line);
        other[$urandom_range(7)*64+:64] = {$urandom, $urandom};
        l2_mem[snoop_line] = other;
        ref_mem[snoop_line] = other;
      end
    end
    snoop_waiting = 0;
    snoop_issued  = 0;
    count_snoops++;
  endtask

  // Start a snoop on a line with no response still to be sent
  task automatic l2_start_snoop(logic [LW-1:0] line, logic downgrade);
    if (at_phase >= 2 && line == at_addr[47:6]) return;
    foreach (resp_queue[k]) if (resp_queue[k].kind != 3 && resp_queue[k].line == line) return;
    if (resp_second_beat && resp_current.line == line) return;
    snoop_issued = 1;
    snoop_waiting = 1;
    snoop_line = line;
    snoop_downgrade = downgrade;
    snoop_id = snoop_id + 1;
    snoop_ev_seen = 0;
  endtask

  // Load pipes

  typedef struct {
    bit valid;
    logic [47:0] addr;
    int start;
    bit hit;
    logic [2:0] way;
    bit err;
    bit granted;
    bit acked;
    logic [IW-1:0] mshr;
    logic [63:0] expect_data;
    bit alt_valid;
    logic [63:0] alt_data;
    bit wake_seen;
    bit lq_valid;
    logic [LQP-1:0] lq_ptr;
    bit dropped;
  } load_t;

  typedef struct {
    logic [47:0] addr;
    logic [IW-1:0] mshr;
    int start;
  } waiter_t;

  load_t st1[2], st2[2], st3[2], st4[2];
  int wake_pipe = -1;
  logic [47:0] replay_queue[2][$];
  int replay_start[2][$];
  waiter_t waiters[$];
  int load_percent;
  bit loads_enabled;
  int count_loads;
  int count_load_faults;
  int count_replays;

  function automatic logic [63:0] ref_word(logic [47:0] addr);
    logic [511:0] value;
    value = ref_line(addr[47:6]);
    return value[addr[5:3]*64+:64];
  endfunction

  task automatic drive_loads();
    for (int p = 0; p < 2; p++) begin
      lp_s1_valid[p] = st1[p].valid;
      lp_s1_set[p*SW+:SW] = st1[p].addr[11:6];
      lp_s2_valid[p] = st2[p].valid;
      lp_s2_ptag[p*TW+:TW] = st2[p].addr[47:12];
      lp_s3_rd_valid[p] = st3[p].valid && st3[p].hit;
      lp_s3_set[p*SW+:SW] = st3[p].addr[11:6];
      lp_s3_way[p*3+:3] = st3[p].way;
      lp_s3_bank[p*3+:3] = st3[p].addr[5:3];
      lp_s3_miss_valid[p] = st3[p].valid && !st3[p].hit && !st3[p].err;
      lp_s3_miss_line[p*LW+:LW] = st3[p].addr[47:6];
      lp_s3_miss_unique[p] = st3[p].addr[3] ^ st3[p].addr[9];
      lp_s3_lq_valid[p] = st3[p].valid && st3[p].lq_valid;
      lp_s3_lq_idx[p*LQI+:LQI] = st3[p].lq_ptr[LQI-1:0];
    end
  endtask

  // Put a replayed load back in age order, as an oldest-first scheduler would
  task automatic requeue(int p, logic [47:0] addr, int start);
    int k;
    k = 0;
    while (k < replay_start[p].size() && replay_start[p][k] <= start) k++;
    replay_queue[p].insert(k, addr);
    replay_start[p].insert(k, start);
    count_replays++;
  endtask

  // Sample the S2 and S3 answers and retire S4
  task automatic sample_loads();
    for (int p = 0; p < 2; p++) begin
      if (st2[p].valid) begin
        logic [LW-1:0] line;
        line = st2[p].addr[47:6];
        if (lp_s2_mshr_hit[p] && line_pending.exists(
                line
            ) && line_pending[line] && lp_s2_mshr_id[p*IW+:IW] != line_mshr[line])
          $fatal(
              1,
              "S2 names MSHR %0d for line %h, the request went out as %0d",
              lp_s2_mshr_id[p*IW+:IW],
              line,
              line_mshr[line]
          );
        st2[p].hit = lp_s2_hit[p];
        st2[p].way = lp_s2_way[p*3+:3];
        if (lp_s2_hit[p]) begin
          last_hit_line = line;
          last_hit_way  = lp_s2_way[p*3+:3];
        end
        st2[p].err = lp_s2_err[p] && !lp_s2_hit[p];
      end
      if (st3[p].valid) begin
        st3[p].granted = lp_s3_grant[p];
        st3[p].acked = lp_s3_miss_ack[p];
        st3[p].mshr = lp_s3_miss_id[p*IW+:IW];
        st3[p].expect_data = ref_word(st3[p].addr);
        if (at_window && st3[p].addr[47:3] == at_addr[47:3]) begin
          st3[p].alt_valid = 1;
          st3[p].alt_data  = at_new_word;
        end
        if (st3[p].hit && !lp_s3_rd_valid[p]) $fatal(1, "tb: hit without read");
        if (check_priority && !priority_broken && st3[p].hit) begin
          if (!lp_s3_grant[p] && !sb_full)
            $fatal(1, "load %h lost its bank while the store buffer had room", st3[p].addr);
          priority_loads++;
        end
      end
    end

    // Catch fill wakes in S3, S4 and the wait list
    if (wake_fill_valid) begin
      for (int p = 0; p < 2; p++) begin
        if (st3[p].valid && st3[p].acked && st3[p].mshr == wake_fill_mshr) st3[p].wake_seen = 1;
        if (st4[p].valid && st4[p].acked && st4[p].mshr == wake_fill_mshr) st4[p].wake_seen = 1;
      end
      for (int k = waiters.size() - 1; k >= 0; k--) begin
        if (waiters[k].mshr == wake_fill_mshr) begin
          requeue(wake_pipe >= 0 ? wake_pipe : int'(waiters[k].addr[3]), waiters[k].addr,
                  waiters[k].start);
          waiters.delete(k);
        end
      end
    end

    // Report the loads that take their S4 data, for the line-mark checker
    // The report holds until the next sample, because the stages move on before the clock edge.
    for (int p = 0; p < 2; p++) begin
      lp_s4_value[p] = st4[p].valid && !st4[p].dropped && st4[p].lq_valid && st4[p].hit &&
          st4[p].granted && !lp_s4_cancel[p];
      lp_s4_lq_idx[p*LQI+:LQI] = st4[p].lq_ptr[LQI-1:0];
    end

    for (int p = 0; p < 2; p++) begin
      if (!st4[p].valid || st4[p].dropped) continue;
      if (watch && st4[p].addr == watch_addr)
        $display(
            "[%0d] watch p%0d cancel %0d hit %0d grant %0d err %0d ack %0d mshr %0d woken %0d",
            cycle,
            p,
            lp_s4_cancel[p],
            st4[p].hit,
            st4[p].granted,
            st4[p].err,
            st4[p].acked,
            st4[p].mshr,
            st4[p].wake_seen
        );
      if (cycle - st4[p].start > LOAD_TIMEOUT)
        $fatal(1, "load %h made no progress for %0d cycles", st4[p].addr, LOAD_TIMEOUT);
      if (lp_s4_cancel[p]) begin
        requeue(p, st4[p].addr, st4[p].start);
      end else if (st4[p].hit && st4[p].granted) begin
        if (lp_s4_data[p*64+:64] !== st4[p].expect_data &&
            !(st4[p].alt_valid && lp_s4_data[p*64+:64] === st4[p].alt_data))
          $fatal(
              1,
              "pipe %0d load %h returned %h, expected %h",
              p,
              st4[p].addr,
              lp_s4_data[p*64+:64],
              st4[p].expect_data
          );
        count_loads++;
      end else if (st4[p].hit) begin
        requeue(p, st4[p].addr, st4[p].start);
      end else if (st4[p].err) begin
        if (!is_error_line(st4[p].addr[47:6]))
          $fatal(1, "load %h reported a bus error record", st4[p].addr);
        count_load_faults++;
      end else if (st4[p].acked) begin
        if (st4[p].wake_seen) begin
          requeue(p, st4[p].addr, st4[p].start);
        end else begin
          waiter_t waiter;
          waiter.addr  = st4[p].addr;
          waiter.mshr  = st4[p].mshr;
          waiter.start = st4[p].start;
          waiters.push_back(waiter);
        end
      end else begin
        requeue(p, st4[p].addr, st4[p].start);
      end
    end
  endtask

  task automatic advance_loads();
    for (int p = 0; p < 2; p++) begin
      st4[p] = st3[p];
      st3[p] = st2[p];
      st2[p] = st1[p];
      st1[p] = '{default: 0};
      if (replay_queue[p].size() > 0 && $urandom_range(99) < 80) begin
        st1[p].valid = 1;
        st1[p].addr  = replay_queue[p].pop_front();
        st1[p].start = replay_start[p].pop_front();
      end else if (loads_enabled && $urandom_range(99) < load_percent) begin
        logic [LW-1:0] line;
        line = pick_line(2);
        st1[p].valid = 1;
        st1[p].addr = {line, 3'($urandom_range(7)), 3'b000};
        st1[p].addr[3] = p[0];
        st1[p].start = cycle;
      end
    end
  endtask

  function automatic bit loads_idle();
    for (int p = 0; p < 2; p++) begin
      if (st1[p].valid || st2[p].valid || st3[p].valid || st4[p].valid) return 0;
      if (replay_queue[p].size() > 0) return 0;
    end
    return waiters.size() == 0;
  endfunction

  // Drain lanes

  typedef enum int {
    LANE_IDLE,
    LANE_REQ,
    LANE_WRITE,
    LANE_RELEASE
  } lane_phase_t;

  lane_phase_t lane_phase[2];
  logic [LW-1:0] lane_line[2];
  logic [2:0] lane_way[2];
  int lane_words_left[2];
  logic [2:0] lane_bank[2];
  logic [63:0] lane_data[2];
  logic [7:0] lane_mask[2];
  int lane_start[2];
  bit lane_fast[2];
  int lane_hold[2];
  longint lane_entry[2];
  longint next_entry;
  bit stores_enabled;
  int store_percent;
  int count_entries;
  int count_words;
  int count_grant_errors;

  // Entry lines taken in order before any drawn line, and an optional fixed
  // bank with full words for every new word
  logic [LW-1:0] store_queue[$];
  int word_bank = -1;
  int entry_words = 0;

  task automatic new_word(int l);
    lane_bank[l] = 3'($urandom_range(7));
    lane_data[l] = {$urandom, $urandom};
    lane_mask[l] = ($urandom_range(99) < 50) ? 8'hFF : 8'($urandom_range(1, 254));
    if (word_bank >= 0) begin
      lane_bank[l] = 3'(word_bank);
      lane_mask[l] = 8'hFF;
    end
  endtask

  // Release in entry order
  // The younger lane may release beside the older one in the same cycle.
  function automatic bit lane_oldest(int l);
    return lane_phase[1-l] == LANE_IDLE || lane_entry[1-l] > lane_entry[l] || dr_release[1-l];
  endfunction

  task automatic drive_lanes();
    for (int l = 0; l < 2; l++) begin
      dr_req_valid[l] = lane_phase[l] == LANE_REQ;
      dr_req_line[l*LW+:LW] = lane_line[l];
      dr_wr_valid[l] = lane_phase[l] == LANE_WRITE;
      dr_wr_bank[l*3+:3] = lane_bank[l];
      dr_wr_data[l*64+:64] = lane_data[l];
      dr_wr_mask[l*8+:8] = lane_mask[l];
      dr_release[l] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      for (int l = 0; l < 2; l++)
        dr_release[l] = lane_phase[l] == LANE_RELEASE && lane_oldest(l) && lane_hold[l] == 0;
    end
  endtask

  // Write in the grant cycle and release with the last word on some entries
  task automatic drive_early_writes();
    for (int l = 0; l < 2; l++) begin
      if (dr_grant_valid[l]) dr_req_valid[l] = 0;
      if (lane_fast[l] && lane_phase[l] == LANE_REQ && dr_grant_valid[l] && !dr_grant_error[l])
        dr_wr_valid[l] = 1;
    end
  endtask

  task automatic drive_early_release();
    for (int l = 0; l < 2; l++) begin
      if (lane_fast[l] && dr_wr_valid[l] && dr_wr_ready[l] && lane_words_left[l] == 1 &&
          lane_oldest(l) && lane_hold[l] == 0)
        dr_release[l] = 1;
    end

    // Let a waiting younger lane go with the older one
    for (int l = 0; l < 2; l++) begin
      if (lane_phase[l] == LANE_RELEASE && lane_oldest(l) && lane_hold[l] == 0) dr_release[l] = 1;
    end
  endtask

  // Merge a taken word into the model
  task automatic take_word(int l);
    logic [511:0] value;
    value = ref_line(lane_line[l]);
    for (int b = 0; b < 8; b++) begin
      if (lane_mask[l][b]) value[lane_bank[l]*64+b*8+:8] = lane_data[l][b*8+:8];
    end
    ref_mem[lane_line[l]] = value;
    count_words++;
    lane_words_left[l]--;
    if (lane_words_left[l] != 0) new_word(l);
  endtask

  task automatic sample_lanes();
    bit wanted[2];
    int chosen;
    logic [LW-1:0] line;

    // Draw new entries and start at most one of them per cycle
    for (int l = 0; l < 2; l++)
      wanted[l] = lane_phase[l] == LANE_IDLE && stores_enabled && !at_hold_stores &&
          $urandom_range(99) < store_percent;
    chosen = (wanted[0] && wanted[1]) ? $urandom_range(1) : (wanted[1] ? 1 : 0);

    for (int l = 0; l < 2; l++) begin
      case (lane_phase[l])
        LANE_IDLE: begin
          if (wanted[l] && l == chosen)
            line = (store_queue.size() > 0) ? store_queue[0] : pick_line(3);

          // Skip the cycle when the other lane holds the drawn line
          if (wanted[l] && l == chosen &&
              !(lane_phase[1-l] != LANE_IDLE && lane_line[1-l] == line)) begin
            lane_line[l] = line;
            lane_words_left[l] = (entry_words > 0) ? entry_words : $urandom_range(1, 4);
            lane_start[l] = cycle;
            lane_fast[l] = $urandom_range(99) < 50;
            lane_hold[l] = atomics ? $urandom_range(6) : 0;
            lane_entry[l] = next_entry++;
            new_word(l);
            lane_phase[l] = LANE_REQ;
            if (store_queue.size() > 0 && store_queue[0] == line) void'(store_queue.pop_front());
          end
        end
        LANE_REQ: begin
          if (cycle - lane_start[l] > LOAD_TIMEOUT)
            $fatal(1, "drain lane %0d got no grant for line %h", l, lane_line[l]);
          if (dr_grant_valid[l]) begin
            lane_way[l] = dr_grant_way[l*3+:3];
            if (!dr_grant_error[l] && lane_phase[1-l] == LANE_WRITE &&
                lane_line[1-l] == lane_line[l] && lane_way[1-l] != lane_way[l])
              $fatal(1, "lanes hold line %h in two ways", lane_line[l]);
            if (dr_grant_error[l]) begin
              if (!is_error_line(lane_line[l])) $fatal(1, "grant error on line %h", lane_line[l]);
              count_grant_errors++;
              lane_phase[l] = LANE_IDLE;
            end else begin
              if (is_error_line(lane_line[l])) $fatal(1, "grant on error line %h", lane_line[l]);
              lane_phase[l] = LANE_WRITE;
              if (dr_wr_valid[l] && dr_wr_ready[l]) begin
                take_word(l);
                if (dr_release[l]) begin
                  count_entries++;
                  lane_phase[l] = LANE_IDLE;
                end else if (lane_words_left[l] == 0) begin
                  lane_phase[l] = LANE_RELEASE;
                end
              end
            end
          end
        end
        LANE_WRITE: begin
          if (dr_wr_ready[l]) begin
            take_word(l);
            if (dr_release[l]) begin
              count_entries++;
              lane_phase[l] = LANE_IDLE;
            end else if (lane_words_left[l] == 0) begin
              lane_phase[l] = LANE_RELEASE;
            end
          end
        end
        default: begin
          if (dr_release[l]) begin
            count_entries++;
            lane_phase[l] = LANE_IDLE;
          end else if (lane_hold[l] > 0) begin
            lane_hold[l]--;
          end
        end
      endcase
    end
  endtask

  // Atomic port

  int at_wait;
  int at_start;
  int at_window_left;
  bit at_is_sc;
  bit at_error_line;
  bit resv_present;
  bit resv_lost;
  bit at_granted;
  localparam logic [3:0] ENGINE_OWN = 4'd2;
  bit line_held[logic [LW-1:0]];
  int count_amos;
  int count_sc_pass;
  int count_sc_fail;
  int count_at_errors;
  int count_release_waits;

  // Compute an AMO result apart from the RTL
  function automatic logic [63:0] amo_result(logic [3:0] func, bit word, logic [63:0] old_value,
                                             logic [63:0] operand);
    longint signed a;
    longint signed b;
    longint unsigned ua;
    longint unsigned ub;
    logic [63:0] result;
    if (word) begin
      a  = longint'(signed'(old_value[31:0]));
      b  = longint'(signed'(operand[31:0]));
      ua = {32'd0, old_value[31:0]};
      ub = {32'd0, operand[31:0]};
    end else begin
      a  = signed'(old_value);
      b  = signed'(operand);
      ua = old_value;
      ub = operand;
    end
    case (func)
      `BSK_AMO_SWAP: result = operand;
      `BSK_AMO_ADD: result = a + b;
      `BSK_AMO_XOR: result = old_value ^ operand;
      `BSK_AMO_AND: result = old_value & operand;
      `BSK_AMO_OR: result = old_value | operand;
      `BSK_AMO_MIN: result = (a < b) ? a : b;
      `BSK_AMO_MAX: result = (a > b) ? a : b;
      `BSK_AMO_MINU: result = (ua < ub) ? ua : ub;
      `BSK_AMO_MAXU: result = (ua > ub) ? ua : ub;
      default: $fatal(1, "bad AMO function %0d", func);
    endcase
    return word ? {32'd0, result[31:0]} : result;
  endfunction

  // Every store handed to the L1 has been written
  function automatic bit stores_written();
    for (int l = 0; l < 2; l++)
      if (lane_phase[l] != LANE_IDLE && lane_phase[l] != LANE_RELEASE) return 0;
    return uc_phase == 0;
  endfunction

  // Start an AMO or an SC, the SC behind a reservation of its own
  // About half of the requests go to the line that drain lane 0 still holds.
  task automatic start_atomic();
    logic [LW-1:0] line;
    int choice;
    choice = $urandom_range(99);
    if (choice < 8) line = error_lines[$urandom_range(error_lines.size()-1)];
    else if (choice < 55 && lane_phase[0] != LANE_IDLE) line = lane_line[0];
    else line = pool[$urandom_range(pool.size()-1)];
    at_error_line = is_error_line(line);
    at_is_sc = !at_error_line && $urandom_range(99) < 30;
    at_kind = at_is_sc ? `BSK_AT_SC : `BSK_AT_AMO;
    at_func = 4'($urandom_range(8));
    at_size = ($urandom_range(1) == 0) ? `BSK_SIZE_W4 : `BSK_SIZE_D;
    at_addr = {line, 3'($urandom_range(7)), 3'b000};
    if (at_size == `BSK_SIZE_W4) at_addr[2] = 1'($urandom_range(1));
    at_data = {$urandom, $urandom};
    at_wait = 0;
    if (at_is_sc) begin
      resv_set = 1;
      resv_line = line;
      resv_present = line_held.exists(line) && line_held[line];
      resv_lost = 0;
      at_granted = 0;
      at_wait = $urandom_range(1, 20);
    end
    at_hold_stores = 1;
    at_start = cycle;
    at_phase = 1;
  endtask

  // Compute the word the atomic leaves when it writes
  task automatic predict_atomic();
    logic [63:0] operand;
    logic [63:0] result;
    at_old_word = ref_word(at_addr);
    if (at_size == `BSK_SIZE_W4) begin
      operand = {32'd0, at_data[31:0]};
      result = at_is_sc ? operand : amo_result(at_func, 1, {32'd0, at_old_word[at_addr[2]*32+:32]},
                                                operand);
      at_new_word = at_old_word;
      at_new_word[at_addr[2]*32+:32] = result[31:0];
    end else begin
      at_new_word = at_is_sc ? at_data : amo_result(at_func, 0, at_old_word, at_data);
    end
  endtask

  task automatic drive_atomics();
    resv_set   = 0;
    resv_clear = 0;
    if (at_phase != 2) at_valid = 0;
    if (at_window_left > 0 && --at_window_left == 0) at_window = 0;
    case (at_phase)
      0: if (at_enabled && !at_window && $urandom_range(99) < 20) start_atomic();
      1: begin
        if (at_wait > 0) begin
          at_wait--;
          if (at_is_sc && $urandom_range(99) < 2) begin
            resv_clear = 1;
            resv_lost  = 1;
          end
        end else if (stores_written() && !(snoop_issued && snoop_line == at_addr[47:6])) begin
          if (lane_phase[0] == LANE_RELEASE) count_release_waits++;
          predict_atomic();
          at_window = 1;
          at_window_left = 0;
          at_valid = 1;
          at_phase = 2;
        end
      end
      default: ;
    endcase
  endtask

  task automatic write_atomic(logic [LW-1:0] line);
    logic [511:0] value;
    value = ref_line(line);
    value[at_addr[5:3]*64+:64] = at_new_word;
    ref_mem[line] = value;
  endtask

  // Check the done pulse against the model and apply the write
  task automatic sample_atomics();
    logic [LW-1:0] line;
    logic [63:0] expect_data;
    line = at_addr[47:6];

    // Note the lines known present, from a grant or an atomic write to the next line event
    for (int l = 0; l < 2; l++)
      if (dr_grant_valid[l] && !dr_grant_error[l]) line_held[lane_line[l]] = 1;
    if (ev_valid) begin
      line_held[ev_line] = 0;
      if (at_is_sc && at_phase >= 1 && !at_granted && ev_line == line) resv_lost = 1;
    end

    // Note the grant of the SC's line
    // The SC is decided at its grant in M. The engine releases the line in the
    // cycle before its done pulse, so an eviction in the done cycle is legal.
    if (at_is_sc && at_phase == 3 && dut.u_lanes.u_atomic.state_reg == ENGINE_OWN &&
        dut.u_lanes.u_atomic.lane_grant_valid && !dut.u_lanes.u_atomic.lane_grant_error)
      at_granted = 1;

    if (at_phase >= 2 && cycle - at_start > LOAD_TIMEOUT) begin
      $display("[%0d] atomic kind %0d phase %0d, engine state %0d, lane 0 idle %0b, lanes %0d %0d",
               cycle, at_kind, at_phase, dut.u_lanes.u_atomic.state_reg, dut.u_lanes.lane0_idle,
               lane_phase[0], lane_phase[1]);
      $fatal(1, "atomic to %h not done after %0d cycles", at_addr, LOAD_TIMEOUT);
    end
    if (trace && at_valid && at_ready) $display("[%0d] atomic kind %0d to %h", cycle, at_kind, at_addr);
    if (trace && at_done_valid)
      $display("[%0d] atomic done data %h error %0b", cycle, at_done_data, at_done_error);
    if (at_phase == 2 && at_valid && at_ready) begin
      at_phase = 3;
      return;
    end
    if (!at_done_valid) return;
    if (at_phase != 3) $fatal(1, "atomic done pulse without a request");
    if (at_error_line) begin
      if (!at_done_error) $fatal(1, "atomic to error line %h done without an error", at_addr);
      count_at_errors++;
    end else if (at_done_error) begin
      $fatal(1, "atomic to %h done with an error", at_addr);
    end else if (at_is_sc) begin
      if (at_done_data > 1) $fatal(1, "SC to %h returned %h", at_addr, at_done_data);
      if (at_done_data == 0 && resv_lost)
        $fatal(1, "SC to %h succeeded after its reservation was ended", at_addr);
      if (at_done_data != 0 && resv_present && !resv_lost)
        $fatal(1, "SC to %h failed with a valid reservation on a held line", at_addr);
      if (at_done_data == 0) begin
        write_atomic(line);
        line_held[line] = 1;
        count_sc_pass++;
      end else begin
        count_sc_fail++;
      end
    end else begin
      expect_data = at_size == `BSK_SIZE_W4 ? {32'd0, at_old_word[at_addr[2]*32+:32]} : at_old_word;
      if (at_done_data !== expect_data)
        $fatal(1, "AMO %0d to %h returned %h, expected %h", at_func, at_addr, at_done_data,
               expect_data);
      write_atomic(line);
      line_held[line] = 1;
      count_amos++;
    end
    at_phase = 0;
    at_hold_stores = 0;
    at_window_left = 2;
  endtask

  // Run AMOs and SCs beside loads, drains, snoops and way flushes
  task automatic atomic_check(string name);
    loads_enabled = 1;
    stores_enabled = 1;
    load_percent = 40;
    store_percent = 40;
    snoop_per_mille = 20;
    flush_per_mille = 5;
    at_enabled = 1;
    run_phase(name, 30000);
    at_enabled = 0;
    quiesce(name);
    flush_check(name);
    $display("[%0d] %s: AMOs %0d, SCs passed %0d failed %0d, errors %0d, lane 0 releasing %0d",
             cycle, name, count_amos, count_sc_pass, count_sc_fail, count_at_errors,
             count_release_waits);
    if (count_amos < 100 || count_sc_pass < 10 || count_sc_fail < 3 || count_at_errors < 3 ||
        count_release_waits < 10)
      $fatal(1, "%s: too few atomics of some kind", name);
  endtask

  // Store probe and uncached stores

  bit pf1_valid, pf2_valid, pf3_valid;
  logic [LW-1:0] pf1_line, pf2_line, pf3_line;
  bit pf3_hint;
  bit pf3_upgrade;
  bit probe_req;
  logic [LW-1:0] probe_line;
  int clean_unique_count;
  int uc_phase;
  int count_uncached;

  task automatic drive_probe_uc();
    pf_s1_valid = pf1_valid;
    pf_s1_set = pf1_line[SW-1:0];
    pf_s2_valid = pf2_valid;
    pf_s2_ptag = pf2_line[LW-1:SW];
    pf_s3_valid = pf3_valid && pf3_hint;
    pf_s3_line = pf3_line;
    pf_s3_upgrade = pf3_upgrade;
    uc_valid = uc_phase == 1;
  endtask

  task automatic sample_probe_uc();
    bit hit;
    logic [1:0] state;
    hit = pf_s2_hit;
    state = pf_s2_state;
    pf3_valid = pf2_valid;
    pf3_line = pf2_line;
    pf3_hint = pf2_valid && (!hit || state == `BSK_MESI_S);
    pf3_upgrade = hit;
    pf2_valid = pf1_valid;
    pf2_line = pf1_line;
    if (probe_req) begin
      pf1_valid = 1;
      pf1_line  = probe_line;
      probe_req = 0;
    end else begin
      pf1_valid = stores_enabled && $urandom_range(99) < 10;
      pf1_line  = pick_line(0);
    end

    case (uc_phase)
      0: begin
        if (stores_enabled && !at_hold_stores && $urandom_range(999) < 3) begin
          uc_addr = UC_BASE + 48'($urandom_range(255) * 8);
          if ($urandom_range(99) < 10) uc_addr = 48'hE00_0000 + 48'($urandom_range(255) * 8);
          uc_size  = 2'd3;
          uc_data  = {$urandom, $urandom};
          uc_mask  = 8'($urandom_range(1, 255));
          uc_seen  = 0;
          uc_phase = 1;
        end
      end
      1: if (uc_ready) uc_phase = 2;
      default: begin
        if (uc_done_valid) begin
          if (!uc_seen || uc_seen_addr != uc_addr || uc_seen_data != uc_data ||
              uc_seen_mask != uc_mask || uc_seen_size != uc_size)
            $fatal(1, "uncached store %h not sent as written", uc_addr);
          if (uc_done_error != (uc_addr[47:12] == 36'hE00))
            $fatal(1, "uncached store %h done with wrong error flag", uc_addr);
          count_uncached++;
          uc_phase = 0;
        end
      end
    endcase
  endtask

  // Way flush requests
  // A flushed way must be empty when its done pulse arrives. With expect_absent
  // set, no line may be present, so a snoop must find nothing to stamp.

  bit fl_requesting;
  int fl_outstanding;
  int fl_accept_cycle;
  int flush_per_mille;
  int count_flushes;
  bit expect_absent;

  task automatic drive_flush();
    fl_valid = fl_requesting;
  endtask

  task automatic sample_flush();
    if (fl_done_valid) begin
      if (fl_outstanding == 0) $fatal(1, "way flush done without a request");
      fl_outstanding--;
      count_flushes++;
    end
    if (fl_valid && fl_ready) begin
      fl_requesting = 0;
      fl_outstanding++;
      fl_accept_cycle = cycle;
    end
    if (fl_outstanding > 0 && cycle - fl_accept_cycle > LOAD_TIMEOUT)
      $fatal(1, "way flush of set %0d way %0d not done", fl_set, fl_way);
    if (!fl_requesting && fl_outstanding == 0 && $urandom_range(999) < flush_per_mille) begin
      logic [LW-1:0] line;
      line = pick_line(0);
      fl_set = ($urandom_range(99) < 70) ? line[SW-1:0] : 6'($urandom_range(63));
      fl_way = 3'($urandom_range(7));
      fl_requesting = 1;
    end
  endtask

  // Snoop a dirty line while a way flush of its way is between its two passes
  // The line is written and loaded first, so that its way is known from the
  // load's hit. The snoop follows the flush request by 0 to 8 cycles, and some
  // snoops take the line between the flush's tag pass and its evict pass.
  logic [LW-1:0] last_hit_line;
  logic [2:0] last_hit_way;
  int count_flush_repeats;
  always @(posedge clk) begin
    if (rst_n && dut.u_ctrl.flush_evict_pass && !dut.u_ctrl.flush_ok && !dut.u_ctrl.flush_retry)
      count_flush_repeats <= count_flush_repeats + 1;
  end

  task automatic flush_race_check(string name, int rounds);
    logic [LW-1:0] line;
    int start;
    for (int round = 0; round < rounds; round++) begin
      line = pool[20+round%10];

      // Dirty the line and find its way
      hot_lines = '{line};
      stores_enabled = 1;
      store_percent = 50;
      for (int k = 0; k < 20; k++) run_cycle();
      quiesce_quiet(name);
      hot_lines.delete();
      last_hit_line = '0;
      load_and_wait(line, name);
      if (last_hit_line != line) continue;

      // Flush its way and snoop it
      fl_set = line[SW-1:0];
      fl_way = last_hit_way;
      fl_requesting = 1;
      for (int k = $urandom_range(8); k > 0; k--) run_cycle();
      while (snoop_issued) run_cycle();
      l2_start_snoop(line, 1'($urandom_range(1)));
      start = cycle;
      while (fl_requesting || fl_outstanding > 0 || snoop_issued) begin
        run_cycle();
        if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: flush and snoop of %h stalled", name, line);
      end
    end
    quiesce(name);
    flush_check(name);
    $display("[%0d] %s: %0d rounds, %0d evict passes found another line and went back", cycle,
             name, rounds, count_flush_repeats);
    if (count_flush_repeats < 1) $fatal(1, "%s: no flush saw its line leave between passes", name);
  endtask

  // Wait for the lanes and the L2 without the final settling cycles
  task automatic quiesce_quiet(string name);
    int start;
    start = cycle;
    stores_enabled = 0;
    while (!(loads_idle() && lane_phase[0] == LANE_IDLE && lane_phase[1] == LANE_IDLE &&
             resp_queue.size() == 0 && !resp_second_beat && !snoop_issued && !creq_valid &&
             !cwb_valid)) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: traffic did not drain", name);
    end
  endtask

  // Flush every way of every set with nothing else running
  task automatic flush_all_ways(string name);
    int start;
    start = cycle;
    flush_per_mille = 0;
    for (int set = 0; set < 64; set++) begin
      for (int way = 0; way < 8; way++) begin
        fl_set = 6'(set);
        fl_way = 3'(way);
        fl_requesting = 1;
        while (fl_requesting || fl_outstanding > 0) begin
          run_cycle();
          if (cycle - start > 40000) $fatal(1, "%s: flush walk stalled", name);
        end
      end
    end
    $display("[%0d] %s: 512 ways flushed in %0d cycles, %0d writebacks so far", cycle, name,
             cycle - start, count_writebacks);
  endtask

  // Cycle loop

  task automatic clear_traffic();
    for (int p = 0; p < 2; p++) begin
      st1[p] = '{default: 0};
      st2[p] = '{default: 0};
      st3[p] = '{default: 0};
      st4[p] = '{default: 0};
      replay_queue[p].delete();
      replay_start[p].delete();
    end
    waiters.delete();
    lane_phase[0] = LANE_IDLE;
    lane_phase[1] = LANE_IDLE;
    pf1_valid = 0;
    pf2_valid = 0;
    pf3_valid = 0;
    uc_phase = 0;
    fl_requesting = 0;
    fl_outstanding = 0;
    resp_queue.delete();
    resp_second_beat = 0;
    snoop_issued = 0;
    snoop_waiting = 0;
    wb_first_seen = 0;
    foreach (mshr_busy[k]) mshr_busy[k] = 0;
    foreach (wbb_busy[k]) wbb_busy[k] = 0;
    dir_state.delete();
    line_pending.delete();
    wb_pending.delete();
    ev_seen.delete();
  endtask

  task automatic drive_idle();
    lp_s1_valid = 0;
    lp_s2_valid = 0;
    lp_s3_rd_valid = 0;
    lp_s3_miss_valid = 0;
    pf_s1_valid = 0;
    pf_s2_valid = 0;
    pf_s3_valid = 0;
    dr_req_valid = 0;
    dr_wr_valid = 0;
    dr_release = 0;
    uc_valid = 0;
    fl_valid = 0;
    cresp_valid = 0;
    csnp_valid = 0;
    creq_ready = 0;
    cwb_ready = 0;
  endtask

  // Check that no valid or ready leaves the unit during reset
  task automatic check_reset_outputs();
    if (creq_valid || cwb_valid || csnp_ready || uc_ready || uc_done_valid || ev_valid ||
        wake_fill_valid || (|dr_grant_valid) || (|dr_wr_ready) || (|lp_s3_grant) ||
        (|lp_s3_miss_ack) || fl_ready || fl_done_valid)
      $fatal(1, "valid or ready output during reset");
  endtask

  bit release_reset;
  bit trace = $test$plusargs("trace");
  logic [47:0] watch_addr;
  bit watch = $value$plusargs("watch=%h", watch_addr);

  // Mode inputs change only at the start of a cycle, like the CSR outputs
  logic [7:0] next_way_en;
  logic [5:0] next_mshr_cap;

  // LQ pointers and dispatch for the next cycle
  logic [LQP-1:0] next_lq_tail = '0;
  logic [LQP-1:0] next_lq_commit = '0;
  bit next_disp_valid;
  logic [LQP-1:0] next_disp_ptr;

  // Lines named by eviction events while watch_evictions is set
  bit watch_evictions;
  logic [LW-1:0] evicted[$];

  task automatic run_cycle();
    @(negedge clk);
    cycle++;
    mode_way_en   = next_way_en;
    mode_mshr_cap = next_mshr_cap;
    lq_tail = next_lq_tail;
    lq_commit = next_lq_commit;
    disp_lq_alloc = {{(`BSK_DISP_SLOTS - 1) {1'b0}}, next_disp_valid};
    disp_lq_ptr = {{((`BSK_DISP_SLOTS - 1) * LQP) {1'b0}}, next_disp_ptr};
    next_disp_valid = 0;
    if (release_reset) begin
      rst_n = 1;
      release_reset = 0;
    end

    // Drive this cycle
    drive_loads();
    drive_lanes();
    drive_probe_uc();
    drive_flush();
    if (atomics) drive_atomics();
    l2_drive_response();
    creq_ready = $urandom_range(99) < creq_ready_percent;
    cwb_ready = $urandom_range(99) < cwb_ready_percent;
    sb_full = $urandom_range(99) < sb_full_percent;
    if (fill_snoop_pending && cycle >= fill_snoop_due && !snoop_issued) begin
      fill_snoop_pending = 0;
      if (snoop_per_mille != 0) begin
        l2_start_snoop(fill_snoop_line, 1'($urandom_range(1)));
        if (snoop_issued) count_fill_snoops++;
      end
    end
    if (!snoop_issued && $urandom_range(999) < snoop_per_mille) begin
      l2_start_snoop(pick_line(1), 1'($urandom_range(1)));
    end
    csnp_valid = snoop_issued && snoop_waiting && (csnp_id_sent != snoop_id);
    csnp_op = snoop_downgrade;
    csnp_id = snoop_id;
    csnp_addr = {snoop_line, 6'h15};
    #1;
    drive_early_writes();
    #1;
    drive_early_release();
    #1;

    // Print channel events
    if (trace) begin
      if (ev_valid) $display("[%0d] ev %h", cycle, ev_line);
      if (cwb_valid && cwb_ready)
        $display(
            "[%0d] wb op %0d id %0d addr %h beat %0d", cycle, cwb_op, cwb_id, cwb_addr, cwb_beat
        );
      if (creq_valid && creq_ready)
        $display("[%0d] req op %0d id %0d addr %h", cycle, creq_op, creq_id, creq_addr);
      if (cresp_valid)
        $display("[%0d] resp op %0d id %0d beat %0d", cycle, cresp_op, cresp_id, cresp_beat);
      if (wake_fill_valid) $display("[%0d] wake %0d", cycle, wake_fill_mshr);
      if (|dr_grant_valid)
        $display("[%0d] grant %b error %b", cycle, dr_grant_valid, dr_grant_error);
    end

    // Stop the priority check once a line request goes out
    if (check_priority && creq_valid && creq_op != `BSK_CREQ_WRITE_NOSNOOP) priority_broken = 1;

    // Sample and update the models
    if (ev_valid && expect_absent && snoop_issued && ev_line == snoop_line)
      $fatal(1, "snoop found line %h present after every way was flushed", ev_line);
    if (ev_valid) begin
      ev_seen[ev_line] = 1;
      if (watch_evictions) evicted.push_back(ev_line);
      if (snoop_issued && ev_line == snoop_line) snoop_ev_seen = 1;
    end
    if (csnp_valid && csnp_ready) csnp_id_sent = snoop_id;
    if (creq_valid && creq_ready) l2_take_request();
    count_misses += int'(l1_miss_count);
    if (creq_valid && creq_ready && creq_op != `BSK_CREQ_WRITE_NOSNOOP) count_line_requests++;
    if (count_line_requests > count_misses)
      $fatal(
          1, "%0d line requests sent, %0d allocations counted", count_line_requests, count_misses
      );
    check_cap();
    if (cwb_valid && cwb_ready) l2_take_writeback();
    sample_loads();
    sample_lanes();
    sample_probe_uc();
    sample_flush();
    if (atomics) sample_atomics();
    advance_loads();
  endtask

  task automatic run_reset(int cycles);
    rst_n = 0;
    drive_idle();
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      #1;
      check_reset_outputs();
    end
    clear_traffic();
    // Dirty lines are lost with the reset, so the L2 copy becomes the truth.
    foreach (l2_mem[line]) ref_mem[line] = l2_mem[line];
    foreach (ref_mem[line]) if (!l2_mem.exists(line)) ref_mem[line] = l2_line(line);
    csnp_id_sent = snoop_id;

    // Present a load, a snoop and a drain request in the first cycle out of reset
    st1[0].valid = 1;
    st1[0].addr  = {pool[0], 6'h00};
    st1[0].start = cycle;
    l2_start_snoop(pool[1], 0);
    lane_line[1] = pool[2];
    lane_words_left[1] = 1;
    lane_start[1] = cycle;
    lane_entry[1] = next_entry++;
    new_word(1);
    lane_phase[1] = LANE_REQ;
    release_reset = 1;
  endtask

  task automatic run_phase(string name, int cycles);
    $display("[%0d] phase %s: %0d cycles", cycle, name, cycles);
    for (int k = 0; k < cycles; k++) begin
      run_cycle();
      if (cycle > MAX_CYCLES) $fatal(1, "cycle watchdog");
    end
    $display("[%0d]   loads %0d, faults %0d, replays %0d, entries %0d, words %0d", cycle,
             count_loads, count_load_faults, count_replays, count_entries, count_words);
    $display("[%0d]   fills %0d, upgrades %0d, writebacks %0d, snoops %0d (%0d with data)", cycle,
             count_fills, count_upgrades, count_writebacks, count_snoops, count_snoop_data);
    $display("[%0d]   way flushes %0d", cycle, count_flushes);
    $display("[%0d]   evictions with a marked slot %0d, unmarked %0d", cycle, count_rows_marked,
             count_rows_unmarked);
    $display("[%0d]   snoops right after a fill %0d, answered before the install %0d", cycle,
             count_fill_snoops, count_early_answers);
    $display("[%0d]   answers with data from the fill buffer %0d", cycle, count_buffer_answers);
  endtask

  // Drive load forwards and the store buffer's early-write flag at random
  // With forward_quiet set both stay low. The draws are made either way, so
  // that the random stream of the other phases does not change.
  bit forward_quiet;
  always @(posedge clk) begin
    ld_forward <= {$urandom_range(15) == 0, $urandom_range(15) == 0} & {2{!forward_quiet}};
    sb_ahead   <= ($urandom_range(7) == 0) && !forward_quiet;
  end

  // Check the SSBF row write of every eviction against the marking accesses
  // While the LQ pointers are tied together, a generation ends in every cycle and
  // an access marks for its own cycle and the next. A forward keeps store
  // writes marking for the same two cycles, and a forward while the store
  // buffer has an early write marks every slot. A snoop event always writes
  // the row.
  bit [SW+WW-1:0] marked_now[$];
  bit [SW+WW-1:0] marked_last[$];
  bit forward_last;
  bit late_last;
  int count_rows_marked;
  int count_rows_unmarked;
  always @(posedge clk) begin
    if (!rst_n) begin
      marked_now.delete();
      marked_last.delete();
      forward_last = 0;
      late_last = 0;
    end else begin
      automatic bit forward_now = |ld_forward;
      automatic bit late_now = forward_now && sb_ahead;
      marked_now.delete();
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (lp_s3_grant[pipe]) marked_now.push_back({lp_s3_set[pipe*SW+:SW], lp_s3_way[pipe*WW+:WW]});
        if (dut.bank_wr_grant[pipe] && (forward_now || forward_last))
          marked_now.push_back(dut.bank_addr[pipe*(SW+WW)+:(SW+WW)]);
      end
      if (ev_valid && dut.u_ctrl.c2_snoop && !ev_row) $fatal(1, "snoop event without a row write");
      if (ev_valid && !dut.u_ctrl.c2_snoop && lq_tail == lq_commit) begin
        automatic bit [SW+WW-1:0] slot = {
          dut.u_ctrl.c2_line_reg[SW-1:0], dut.u_ctrl.flush_ok ? dut.u_ctrl.flush_way : dut.u_ctrl.victim_way
        };
        automatic bit marked = late_now || late_last;
        foreach (marked_now[k]) if (marked_now[k] == slot) marked = 1;
        foreach (marked_last[k]) if (marked_last[k] == slot) marked = 1;
        if (ev_row !== marked)
          $fatal(1, "eviction of set %0d way %0d: row write %0b, expected %0b", slot[SW+WW-1:WW],
                 slot[WW-1:0], ev_row, marked);
        if (marked) count_rows_marked++;
        else count_rows_unmarked++;
      end
      marked_last = marked_now;
      forward_last = forward_now;
      late_last = late_now;
    end
  end

  // Count snoops that the L1 answers from a received line
  always @(posedge clk) begin
    if (rst_n && dut.u_ctrl.snoop_mark_valid) count_early_answers++;
    if (rst_n && dut.u_ctrl.sfb_start) count_buffer_answers++;
  end

  // Load one line on pipe 0 and wait until it has returned its data
  task automatic load_and_wait(logic [LW-1:0] line, string name);
    int start;
    int loads_before;
    start = cycle;
    loads_before = count_loads;
    replay_queue[0].push_back({line, 6'h00});
    replay_start[0].push_back(cycle);
    while (count_loads == loads_before || !loads_idle()) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: load of %h did not return", name, line);
    end
    for (int k = 0; k < 4; k++) run_cycle();
  endtask

  // Note a CleanUnique for the probed line
  always @(posedge clk) begin
    if (rst_n && creq_valid && creq_ready && creq_op == `BSK_CREQ_CLEAN_UNIQUE &&
        creq_addr[47:6] == probe_line)
      clean_unique_count <= clean_unique_count + 1;
  end

  // Load quiet lines until one is granted Shared, then send it an ownership hint
  // The L1 has every MSHR free here, so the hint must start a CleanUnique.
  task automatic hint_check(string name, logic [SW-1:0] set);
    int tries;
    int requests_before;
    for (tries = 0; tries < 20; tries++) begin
      logic [LW-1:0] line;
      line = {36'(200 + tries), set};
      load_and_wait(line, name);
      probe_line = line;
      requests_before = clean_unique_count;
      probe_req = 1;
      for (int k = 0; k < 6 && !(pf3_valid && pf3_line == line); k++) run_cycle();
      if (!(pf3_valid && pf3_line == line))
        $fatal(1, "%s: probe of %h did not reach S3", name, line);
      if (pf3_hint && pf3_upgrade) begin
        for (int k = 0; k < 30 && clean_unique_count == requests_before; k++) run_cycle();
        if (clean_unique_count == requests_before)
          $fatal(1, "%s: hint to Shared line %h started no CleanUnique", name, line);
        $display("[%0d] %s: hint to Shared line %h started a CleanUnique", cycle, name, line);
        break;
      end
      for (int k = 0; k < 4; k++) run_cycle();
    end
    if (tries == 20) $fatal(1, "%s: no line was granted Shared", name);
    quiesce(name);
  endtask

  // Fill one set, then check that a fill never evicts either of the two lines used last
  task automatic replacement_check(string name, logic [SW-1:0] set, int rounds);
    logic [LW-1:0] resident[$];
    logic [LW-1:0] first;
    logic [LW-1:0] second;
    logic [LW-1:0] fresh;
    int k;

    // Fill every way of the set
    for (k = 0; k < 8; k++) begin
      resident.push_back({36'h300 + 36'(k), set});
      load_and_wait(resident[k], name);
    end
    foreach (resident[r]) load_and_wait(resident[r], name);
    evicted.delete();
    watch_evictions = 1;

    for (int round = 0; round < rounds; round++) begin
      // Use two resident lines, then miss on a new one
      k = $urandom_range(7);
      first = resident[k];
      second = resident[(k + 1 + $urandom_range(6)) % 8];
      fresh = {36'h400 + 36'(round), set};
      load_and_wait(first, name);
      load_and_wait(second, name);
      if (evicted.size() != 0) $fatal(1, "%s: line %h evicted by a hit", name, evicted[0]);
      load_and_wait(fresh, name);

      // Check the victim and replace it in the model
      if (evicted.size() != 1)
        $fatal(1, "%s: %0d evictions for the fill of %h", name, evicted.size(), fresh);
      if (evicted[0] == first || evicted[0] == second)
        $fatal(1, "%s: fill of %h evicted %h, used %0s", name, fresh, evicted[0],
               evicted[0] == second ? "last" : "second to last");
      k = -1;
      foreach (resident[r]) if (resident[r] == evicted[0]) k = r;
      if (k < 0) $fatal(1, "%s: evicted line %h was not in the set", name, evicted[0]);
      resident[k] = fresh;
      evicted.delete();
    end
    watch_evictions = 0;
    $display("[%0d] %s: %0d fills in set %0d spared the two lines used last", cycle, name, rounds,
             set);
  endtask

  // Compare the two data copies
  // The copies are shadowed from the bank write ports. A word is compared
  // once the writes of its cycle have landed. A word written in copy 1 alone
  // is compared one cycle later instead, whatever writes it then, because the
  // fill write stage leaves copy 0 of a dirty victim's line and of the banks
  // it gave up to loads to the next cycle. Any other one-copy write, or a
  // copy 0 write that does not follow, fails. Note that two fills taken two
  // cycles apart can write one word in consecutive cycles, because a fill
  // dropped by a snoop in its write stage frees its way for the next victim
  // pass.
  localparam int BANKS = `BSK_L1_BANKS;
  localparam int AW = `BSK_L1_WORD_IDX_W;
  localparam int XW = `BSK_XLEN;
  logic [XW-1:0] copy_shadow[2][BANKS][1<<AW];
  logic [BANKS-1:0] copy_late;
  logic [BANKS*AW-1:0] copy_late_addr;
  longint count_copy_words;
  longint count_copy_late;

  task automatic copy_compare(int bank, logic [AW-1:0] address, bit late);
    if (copy_shadow[0][bank][address] !== copy_shadow[1][bank][address])
      $fatal(
          1,
          "data copies differ at bank %0d word %0d%s: copy 0 %h copy 1 %h",
          bank,
          address,
          late ? " a cycle after its copy 1 write" : "",
          copy_shadow[0][bank][address],
          copy_shadow[1][bank][address]
      );
    if (late) count_copy_late++;
    else count_copy_words++;
  endtask

  always @(posedge clk) begin
    logic [2*BANKS-1:0] written;
    logic [AW-1:0] address0;
    logic [AW-1:0] address1;
    logic [BANKS-1:0] late_next;
    if (!rst_n) begin
      copy_late = '0;
    end else begin
      written = dut.u_banks.bank_en & dut.u_banks.bank_we;

      // Land this cycle's writes
      for (int c = 0; c < 2; c++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (written[c*BANKS+b])
            copy_shadow[c][b][dut.u_banks.ram_addr[(c*BANKS+b)*AW+:AW]] =
                dut.u_banks.ram_wdata[(c*BANKS+b)*XW+:XW];
        end
      end

      // Compare each bank's words
      late_next = '0;
      for (int b = 0; b < BANKS; b++) begin
        address0 = dut.u_banks.ram_addr[b*AW+:AW];
        address1 = dut.u_banks.ram_addr[(BANKS+b)*AW+:AW];
        if (copy_late[b]) copy_compare(b, copy_late_addr[b*AW+:AW], 1);
        if (written[b] && !(written[BANKS+b] && address0 == address1) &&
            !(copy_late[b] && copy_late_addr[b*AW+:AW] == address0))
          copy_compare(b, address0, 0);
        if (written[BANKS+b] && written[b] && address0 == address1) copy_compare(b, address1, 0);
        if (written[BANKS+b] && !(written[b] && address0 == address1)) begin
          late_next[b] = 1;
          copy_late_addr[b*AW+:AW] = address1;
        end
      end
      copy_late = late_next;
    end
  end

  task automatic copy_check_report();
    $display("[%0d] copy check: %0d written words matched in both copies, %0d of them a cycle late",
             cycle, count_copy_words + count_copy_late, count_copy_late);
    if (count_copy_words == 0) $fatal(1, "copy check compared no word");
  endtask

  // Watch fills that take a snoop's drop mark in their victim pass
  // Such a fill must write neither the tag in the next cycle nor the line
  // state in the install stage.
  int count_pass_drops;
  bit pass_drop_d1;
  bit pass_drop_d2;
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_drop_d1 <= 0;
      pass_drop_d2 <= 0;
    end else begin
      pass_drop_d1 <= dut.u_ctrl.u_fill.v_valid_reg && dut.u_ctrl.mark_drop;
      pass_drop_d2 <= pass_drop_d1;
      if (dut.u_ctrl.u_fill.v_valid_reg && dut.u_ctrl.mark_drop) count_pass_drops <= count_pass_drops + 1;
      if (pass_drop_d1 && dut.u_ctrl.tag_wr_en)
        $fatal(1, "tag written for a fill dropped in its victim pass");
      if (pass_drop_d2 && dut.u_ctrl.u_fill.inst_valid)
        $fatal(1, "line installed for a fill dropped in its victim pass");
    end
  end

  // Invalidate a fill while it waits for a victim, so that its retry takes the drop mark
  // Every way of the set and of its neighbour is made dirty, and the writeback
  // channel is held so that the evictions fill the writeback buffer. The next
  // fill with a dirty victim is deferred, a snoop invalidates its line, and its
  // next victim pass must end it without writes.
  task automatic victim_pass_drop_check(string name, logic [SW-1:0] set);
    int start;
    int drops_before;
    logic [LW-1:0] target;

    // Dirty every way of the set
    hot_lines.delete();
    for (int k = 0; k < 8; k++) begin
      hot_lines.push_back({36'h500 + 36'(k), set});
      hot_lines.push_back({36'h500 + 36'(k), set ^ 6'd1});
    end
    load_percent = 30;
    store_percent = 80;
    loads_enabled = 1;
    stores_enabled = 1;
    run_phase({name, " dirty set"}, 1500);
    quiesce({name, " dirty set"});

    // Hold the writeback channel and miss on new lines of the set
    drops_before = count_pass_drops;
    cwb_ready_percent = 0;
    hot_lines.delete();
    for (int k = 0; k < 6; k++) begin
      hot_lines.push_back({36'h600 + 36'(k), set});
      hot_lines.push_back({36'h600 + 36'(k), set ^ 6'd1});
    end
    load_percent = 20;
    loads_enabled = 1;
    start = cycle;
    while (count_pass_drops == drops_before) begin
      if (!snoop_issued && dut.u_ctrl.victim_retry) begin
        target = dut.u_ctrl.c2_line_reg;
        l2_start_snoop(target, 0);
        if (snoop_issued)
          $display("[%0d] %s: fill of %h deferred, invalidating it", cycle, name, target);
      end
      run_cycle();
      if (cycle - start > 5000) $fatal(1, "%s: no fill took a drop mark in its victim pass", name);
    end
    $display("[%0d] %s: fill took the drop mark in its victim pass and wrote nothing", cycle, name);

    // Release the channel and check the memory image
    cwb_ready_percent = 80;
    quiesce(name);
    hot_lines.delete();
    load_percent = stress ? 90 : 60;
    store_percent = stress ? 60 : 20;
    flush_check(name);
  endtask

  // Issue a hit load again every six cycles while a line stream fills
  // The stream runs on the other pipe and in sets other than the watched
  // line's, so every victim is empty and no snoop, atomic or drain goes ahead
  // of the loads. The watched load is alone on its pipe, so its pipe's
  // refused-read mark is free at its first refusal, and it is granted by its
  // third try.
  localparam int WATCH_PERIOD = 6;
  localparam int WATCH_REFUSALS = 2;

  task automatic fill_stream_check(string name, int pipe, int phase, int lines);
    logic [47:0] watched;
    logic [LW-1:0] line;
    int start;
    int fills_before;
    int requests_before;
    int last_fill;
    int tries;
    int refused;
    int in_row;
    int longest;

    // Make the watched line resident
    watched = {36'h7F0 + 36'(2 * pipe + phase), 6'd0, 3'(2 + pipe), 3'b000};
    load_and_wait(watched[47:6], name);

    // Queue the stream on the other pipe, over every bank
    loads_enabled = 0;
    stores_enabled = 0;
    snoop_per_mille = 0;
    flush_per_mille = 0;
    sb_full_percent = 0;
    creq_ready_percent = 100;
    resp_latency_min = 20;
    resp_latency_max = 24;
    wake_pipe = 1 - pipe;
    for (int k = 0; k < lines; k++) begin
      line = {36'h900 + 36'(lines * (2 * pipe + phase) + k), 6'(1 + k % 63)};
      replay_queue[1-pipe].push_back({line, 3'(k % 8), 3'b000});
      replay_start[1-pipe].push_back(cycle);
    end

    // Run the stream and issue the watched load on its period
    start = cycle;
    fills_before = count_fills;
    requests_before = count_line_requests;
    last_fill = cycle;
    tries = 0;
    refused = 0;
    in_row = 0;
    longest = 0;
    while (count_fills - fills_before < lines || !loads_idle()) begin
      int fills_seen;
      fills_seen = count_fills;
      run_cycle();
      if (count_fills != fills_seen) last_fill = cycle;
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: stream did not finish", name);

      // Score the watched load that left S3 in this cycle
      if (st4[pipe].valid && st4[pipe].addr == watched) begin
        tries++;
        if (st4[pipe].granted) begin
          in_row = 0;
        end else begin
          refused++;
          in_row++;
          if (in_row > longest) longest = in_row;
          if (in_row > WATCH_REFUSALS)
            $fatal(1, "%s: load %h on pipe %0d refused its bank %0d times in a row (cycle %0d)",
                   name, watched, pipe, in_row, cycle);
        end
      end

      // Keep the pipe for the watched load alone
      replay_queue[pipe].delete();
      replay_start[pipe].delete();
      st1[pipe] = '{default: 0};
      if (count_fills - fills_before < lines && (cycle - start) % WATCH_PERIOD == phase) begin
        st1[pipe].valid = 1;
        st1[pipe].addr  = watched;
        st1[pipe].start = cycle;
      end
    end
    $display("[%0d] %s: %0d lines in %0d cycles (%0d requests), %0d.%03d lines per cycle", cycle,
             name, count_fills - fills_before, last_fill - start,
             count_line_requests - requests_before,
             (count_fills - fills_before) / (last_fill - start),
             (1000 * (count_fills - fills_before) / (last_fill - start)) % 1000);
    $display("[%0d] %s: watched load %0d tries, %0d refused, at most %0d in a row", cycle, name,
             tries, refused, longest);
    wake_pipe = -1;
    resp_latency_min = 4;
    resp_latency_max = 40;
    creq_ready_percent = 80;
    quiesce(name);
  endtask

  // Read a line in the cycle of its row-written eviction, then evict its next copy
  // One way of the set is enabled at a time, so every victim is known. Pipe 0
  // loads the watched line in every cycle, each load with a new LQ entry, while
  // a miss on pipe 1 evicts the line. The load that reads in the eviction cycle
  // keeps its entry and is issued no more, as a load that waits for a store.
  // The next load, whose S2 hit came in the eviction cycle, reads in the cycle
  // after it, and the lookup cancels that read. Its replay is held back, and
  // with keep_cancelled its entry stays live, otherwise it is squashed with the
  // younger loads. A load that is never issued again fetches the line into way
  // 1, and a last miss evicts that copy, which no load has read, without a row
  // write while the entries are live. The set must have bit 3 clear, so that
  // the watched line is requested shared and comes in clean, and the fill that
  // evicts it gives copy 0 up to the load that reads in the cycle after the
  // eviction.
  localparam int MARKS_STREAM_LIMIT = 200;

  task automatic marks_watch_check(string name, logic [SW-1:0] set, bit keep_cancelled);
    logic [LW-1:0] watched;
    logic [LW-1:0] filler;
    logic [LW-1:0] last;
    logic [LQP-1:0] first_ptr;
    logic [LQP-1:0] reader_ptr;
    logic [LQP-1:0] younger_ptr;
    logic [IW-1:0] refetch_mshr;
    bit refetched;
    bit evicted_again;
    int watched_reads;
    int start;

    watched = {36'hB00, set};
    filler = {36'hB01, set};
    last = {36'hB02, set};

    // Quiet the other traffic and enable way 0 alone
    loads_enabled = 0;
    stores_enabled = 0;
    snoop_per_mille = 0;
    flush_per_mille = 0;
    forward_quiet = 1;
    next_way_en = 8'h01;
    for (int k = 0; k < 4; k++) run_cycle();
    load_and_wait(watched, name);

    // Load the watched line in every cycle until the filler's fill evicts it
    // The filler sits in bank 1, so that its replay stays on pipe 1.
    first_ptr = next_lq_tail;
    replay_queue[1].push_back({filler, 6'h08});
    replay_start[1].push_back(cycle);
    forever begin
      replay_queue[0].delete();
      replay_start[0].delete();
      st1[0] = '{default: 0};
      st1[0].valid = 1;
      st1[0].addr = {watched, 6'h00};
      st1[0].start = cycle;
      st1[0].lq_valid = 1;
      st1[0].lq_ptr = next_lq_tail;
      next_disp_valid = 1;
      next_disp_ptr = next_lq_tail;
      next_lq_tail = next_lq_tail + 1'b1;
      run_cycle();
      if (ev_valid && ev_line == watched) break;
      if (next_lq_tail - first_ptr > LQP'(MARKS_STREAM_LIMIT))
        $fatal(1, "%s: %h not evicted after %0d loads", name, watched, MARKS_STREAM_LIMIT);
    end
    replay_queue[0].delete();
    replay_start[0].delete();

    // Check the eviction and the read of its cycle
    if (!ev_row) $fatal(1, "%s: eviction of %h wrote no row", name, watched);
    if (!st4[0].valid || !st4[0].lq_valid || !st4[0].granted || st4[0].addr[47:6] != watched)
      $fatal(1, "%s: no read of %h granted in its eviction cycle %0d", name, watched, cycle);
    reader_ptr = st4[0].lq_ptr;

    // Check that the checker watches the older reads up to this edge
    watched_reads = 0;
    for (logic [LQP-1:0] ptr = first_ptr; ptr != reader_ptr; ptr++) begin
      if (u_marks_sva.first_valid[ptr[LQI-1:0]] && u_marks_sva.first_line[ptr[LQI-1:0]] == watched)
        watched_reads++;
    end
    if (watched_reads == 0) $fatal(1, "%s: the line-mark checker watches no read of %h", name, watched);
    $display("[%0d] %s: entry %0d read %h in the cycle of its row-written eviction, %0d older reads watched",
             cycle, name, reader_ptr, watched, watched_reads);

    // Keep the reader's entry, clear the stages behind the next load and enable way 1 alone
    // The load in S2 hit before the eviction and still reads in the next cycle.
    st4[0].dropped = 1;
    st2[0] = '{default: 0};
    st1[0] = '{default: 0};
    younger_ptr = st3[0].lq_ptr;
    next_lq_tail = keep_cancelled ? younger_ptr + 1'b1 : reader_ptr + 1'b1;
    next_way_en = 8'h02;
    run_cycle();

    // Check that the read after the row write is granted and then cancelled
    if (!st4[0].valid || !st4[0].lq_valid || !st4[0].granted || st4[0].lq_ptr != younger_ptr)
      $fatal(1, "%s: no read of %h granted in the cycle after its eviction", name, watched);
    run_cycle();
    if (!lp_s4_cancel[0])
      $fatal(1, "%s: the read of %h by entry %0d after the row write was not cancelled", name,
             watched, younger_ptr);
    $display("[%0d] %s: entry %0d read %h in the cycle after the eviction, and the lookup cancelled it",
             cycle, name, younger_ptr, watched);

    // Hold back the replay of the cancelled load
    replay_queue[0].delete();
    replay_start[0].delete();
    st1[0] = '{default: 0};

    // Fetch the line into way 1 with a load that is dropped once its miss is taken
    refetched = 0;
    start = cycle;
    while (!refetched) begin
      st1[0] = '{default: 0};
      st1[0].valid = 1;
      st1[0].addr = {watched, 6'h00};
      st1[0].start = cycle;
      st1[0].dropped = 1;
      for (int k = 0; k < 3; k++) run_cycle();
      if (st4[0].hit) $fatal(1, "%s: %h still hit after its eviction", name, watched);
      if (st4[0].acked) begin
        refetched = 1;
        refetch_mshr = st4[0].mshr;
      end
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: miss on %h not taken", name, watched);
    end
    while (!(wake_fill_valid && wake_fill_mshr == refetch_mshr)) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: %h not fetched again", name, watched);
    end

    // Evict the copy in way 1 with a miss on the last line
    evicted_again = 0;
    replay_queue[0].push_back({last, 6'h00});
    replay_start[0].push_back(cycle);
    start = cycle;
    while (!evicted_again || !loads_idle()) begin
      run_cycle();
      if (ev_valid) begin
        if (ev_line != watched || dut.u_ctrl.victim_way != 3'd1)
          $fatal(1, "%s: eviction of %h from way %0d, expected %h from way 1", name, ev_line,
                 dut.u_ctrl.victim_way, watched);
        if (ev_row) $fatal(1, "%s: unread copy of %h evicted with a row write", name, watched);
        evicted_again = 1;
      end
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: %h not evicted again", name, watched);
    end
    $display("[%0d] %s: the copy of %h in way 1 left without a row write while entries %0d to %0d were live",
             cycle, name, watched, lq_commit[LQI-1:0], LQI'(lq_tail - 1'b1));

    // Check that the cancelled read is not watched
    if ((u_marks_sva.first_valid[younger_ptr[LQI-1:0]] &&
         u_marks_sva.first_line[younger_ptr[LQI-1:0]] == watched) ||
        (u_marks_sva.second_valid[younger_ptr[LQI-1:0]] &&
         u_marks_sva.second_line[younger_ptr[LQI-1:0]] == watched))
      $fatal(1, "%s: the cancelled read of %h by entry %0d is watched", name, watched, younger_ptr);

    // Commit the entry and restore the traffic settings
    next_lq_commit = next_lq_tail;
    next_way_en = 8'hFF;
    forward_quiet = 0;
    quiesce(name);
  endtask

  // Write every given line once through the drain lanes, so that each is
  // resident and dirty
  task automatic dirty_lines(string name, logic [LW-1:0] lines[$]);
    int start;
    start = cycle;
    loads_enabled = 0;
    store_queue = lines;
    store_percent = 100;
    stores_enabled = 1;
    while (store_queue.size() > 0) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: stores did not start", name);
    end
    stores_enabled = 0;
    quiesce(name);
    $display("[%0d] %s: %0d lines written", cycle, name, lines.size());
  endtask

  // Fill sets 8 to 23 with dirty lines and return the lines
  localparam int DIRTY_SET_FIRST = 8;
  localparam int DIRTY_SETS = 16;

  function automatic void dirty_set_lines(ref logic [LW-1:0] lines[$]);
    lines.delete();
    for (int k = 0; k < 8; k++) begin
      for (int s = 0; s < DIRTY_SETS; s++) lines.push_back({36'hA00 + 36'(k), 6'(DIRTY_SET_FIRST + s)});
    end
  endfunction

  // Queue loads that miss on new lines of the dirty sets, every one in bank 0
  // or spread over the banks
  task automatic queue_dirty_stream(int pipe, int tag, int lines, bit spread);
    for (int k = 0; k < lines; k++) begin
      logic [LW-1:0] line;
      line = {36'(tag) + 36'(k / DIRTY_SETS), 6'(DIRTY_SET_FIRST + k % DIRTY_SETS)};
      replay_queue[pipe].push_back({line, spread ? 3'(k % 8) : 3'd0, 3'b000});
      replay_start[pipe].push_back(cycle);
    end
  endtask

  // Time drain words against fills with dirty victims
  // The received lines are held behind a full writeback buffer first, so that
  // the fill engine then takes one every two cycles. The words go to bank 5,
  // and no load reads bank 5 while the store buffer has room.
  localparam int DRAIN_WORD_BANK = 5;
  localparam int DRAIN_LOST_LIMIT = 4;

  task automatic drain_progress_check(string name);
    logic [LW-1:0] lines[$];
    logic [LW-1:0] drain_line;
    int start;
    int fills_before;
    int lost[2];
    int longest;
    int longest_cycle;
    int words_before;
    int words_timed;

    // Dirty the sets and the drain line
    drain_line = {36'hB00, 6'd40};
    snoop_per_mille = 0;
    flush_per_mille = 0;
    sb_full_percent = 0;
    creq_ready_percent = 100;
    cwb_ready_percent = 100;
    dirty_set_lines(lines);
    lines.push_back(drain_line);
    dirty_lines({name, " dirty sets"}, lines);

    // Receive a line stream while writebacks are held
    resp_latency_min = 20;
    resp_latency_max = 24;
    wb_ack_latency_max = 4;
    cwb_ready_percent = 0;
    fills_before = count_fills;
    queue_dirty_stream(0, 'hC00, 2 * DIRTY_SETS, 0);
    start = cycle;
    while (count_fills - fills_before < 2 * DIRTY_SETS) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: stream was not received", name);
    end
    $display("[%0d] %s: %0d lines received behind a full writeback buffer", cycle, name,
             count_fills - fills_before);

    // Release the writebacks and drain to bank 5 while the fills run
    cwb_ready_percent = 100;
    hot_lines = '{drain_line};
    word_bank = DRAIN_WORD_BANK;
    store_percent = 100;
    stores_enabled = 1;
    lost = '{0, 0};
    longest = 0;
    longest_cycle = 0;
    words_before = count_words;
    start = cycle;
    while (!loads_idle()) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: stream did not finish", name);
      for (int l = 0; l < 2; l++) begin
        bit load_asks;
        load_asks = 0;
        for (int p = 0; p < 2; p++)
          if (lp_s3_rd_valid[p] && lp_s3_bank[p*3+:3] == dr_wr_bank[l*3+:3]) load_asks = 1;
        if (!dr_wr_valid[l] || dr_wr_ready[l] || load_asks) begin
          lost[l] = 0;
        end else begin
          lost[l]++;
          if (lost[l] > longest) begin
            longest = lost[l];
            longest_cycle = cycle;
          end
        end
      end
    end
    words_timed = count_words - words_before;
    $display("[%0d] %s: %0d words written while %0d fills ran, at most %0d cycles lost", cycle,
             name, words_timed, 2 * DIRTY_SETS, longest);
    if (words_timed == 0) $fatal(1, "%s: no word was written while the fills ran", name);
    if (longest > DRAIN_LOST_LIMIT)
      $fatal(1, "%s: a word lost %0d cycles in a row up to cycle %0d, more than %0d", name,
             longest, longest_cycle, DRAIN_LOST_LIMIT);

    // Restore the defaults and check the data
    stores_enabled = 0;
    word_bank = -1;
    hot_lines.delete();
    resp_latency_min = 4;
    resp_latency_max = 40;
    wb_ack_latency_max = 30;
    creq_ready_percent = 80;
    cwb_ready_percent = 80;
    quiesce(name);
    foreach (lines[k]) pool.push_back(lines[k]);
    flush_check(name);
  endtask

  // Keep refusing a marked load after a fill strike
  // A hit load is issued every WATCH_PERIOD cycles on its own pipe while
  // fills with dirty victims arrive at the rate of the response channel. Once
  // a strike holds the fills back, both drain lanes go ahead of loads with
  // full words to the watched bank, so the marked load keeps being refused.
  localparam int STRIKE_LIMIT = 30;
  localparam int STRIKE_DRAIN_CYCLES = 150;
  int strike_longest_all;
  int strike_ended_refused_all;

  task automatic strike_limit_check(string name, int pipe, int tag);
    logic [LW-1:0] lines[$];
    logic [LW-1:0] drain_lines[$];
    logic [47:0] watched;
    int start;
    int fills_before;
    int drain_end;
    int starved;
    int longest;
    int strikes;
    int ended_refused;
    bit granted_in_strike;
    int phase;
    int tries;

    // Dirty the sets and the drain lines, and make the watched line resident
    watched = {36'hD00, 6'd44, 3'd6, 3'b000};
    drain_lines = '{{36'hB10, 6'd41}, {36'hB11, 6'd42}, {36'hB12, 6'd41}, {36'hB13, 6'd42}};
    snoop_per_mille = 0;
    flush_per_mille = 0;
    sb_full_percent = 0;
    creq_ready_percent = 100;
    cwb_ready_percent = 100;
    dirty_set_lines(lines);
    foreach (drain_lines[k]) lines.push_back(drain_lines[k]);
    dirty_lines({name, " dirty sets"}, lines);
    load_and_wait(watched[47:6], name);

    // Stream misses on the other pipe and issue the watched load on its period
    resp_latency_min = 20;
    resp_latency_max = 24;
    wb_ack_latency_max = 4;
    wake_pipe = 1 - pipe;
    queue_dirty_stream(1 - pipe, tag, 6 * DIRTY_SETS, 1);
    fills_before = count_fills;
    start = cycle;
    drain_end = 0;
    starved = 0;
    longest = 0;
    strikes = 0;
    ended_refused = 0;
    granted_in_strike = 0;
    phase = 0;
    tries = 0;
    while (count_fills - fills_before < 6 * DIRTY_SETS || !loads_idle() || drain_end != 0) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: stream did not finish", name);

      // Score the watched load that left S3 in this cycle
      if (st4[pipe].valid && st4[pipe].addr == watched) begin
        tries++;
        if (st4[pipe].granted) granted_in_strike = 1;
        if (st4[pipe].granted && strikes == 0 && tries % 8 == 0) phase = (phase + 1) % WATCH_PERIOD;
      end

      // Time the hold-back that the fill engine sees
      if (dut.u_banks.load_starved) begin
        if (starved == 0) begin
          strikes++;
          granted_in_strike = 0;
        end
        starved++;
        if (starved > longest) longest = starved;
        if (starved > STRIKE_LIMIT)
          $fatal(1, "%s: fills held back for %0d cycles (cycle %0d)", name, starved, cycle);
      end else if (starved != 0) begin
        if (!granted_in_strike && count_fills - fills_before < 6 * DIRTY_SETS) ended_refused++;
        starved = 0;
      end

      // Send the drain ahead of loads for a while once a strike starts
      if (dut.u_banks.load_starved && drain_end == 0) begin
        $display("[%0d] %s: strike on a marked load, drain ahead of loads on bank %0d", cycle,
                 name, watched[5:3]);
        drain_end = cycle + STRIKE_DRAIN_CYCLES;
        hot_lines = drain_lines;
        word_bank = int'(watched[5:3]);
        entry_words = 8;
        sb_full_percent = 100;
        store_percent = 100;
        stores_enabled = 1;
      end else if (drain_end > 0 && cycle >= drain_end) begin
        drain_end = -1;
        sb_full_percent = 0;
        stores_enabled = 0;
      end else if (drain_end < 0 && lane_phase[0] == LANE_IDLE && lane_phase[1] == LANE_IDLE) begin
        drain_end = 0;
      end

      // Keep the pipe for the watched load alone
      replay_queue[pipe].delete();
      replay_start[pipe].delete();
      st1[pipe] = '{default: 0};
      if (count_fills - fills_before < 6 * DIRTY_SETS && (cycle - start) % WATCH_PERIOD == phase) begin
        st1[pipe].valid = 1;
        st1[pipe].addr  = watched;
        st1[pipe].start = cycle;
      end
    end
    $display("[%0d] %s: %0d strikes, %0d ended with the marked load still refused, longest %0d cycles",
             cycle, name, strikes, ended_refused, longest);
    if (strikes == 0) $fatal(1, "%s: no strike was raised", name);
    if (longest > strike_longest_all) strike_longest_all = longest;
    strike_ended_refused_all += ended_refused;

    // Restore the defaults and check the data
    wake_pipe = -1;
    word_bank = -1;
    entry_words = 0;
    hot_lines.delete();
    resp_latency_min = 4;
    resp_latency_max = 40;
    wb_ack_latency_max = 30;
    creq_ready_percent = 80;
    cwb_ready_percent = 80;
    quiesce(name);
    foreach (lines[k]) pool.push_back(lines[k]);
    flush_check(name);
  endtask

  // Stop new traffic and let everything in flight finish
  task automatic quiesce(string name);
    int start;
    start = cycle;
    loads_enabled = 0;
    stores_enabled = 0;
    snoop_per_mille = 0;
    flush_per_mille = 0;
    while (!(loads_idle() && lane_phase[0] == LANE_IDLE && lane_phase[1] == LANE_IDLE &&
             uc_phase == 0 && at_phase == 0 && resp_queue.size() == 0 && !resp_second_beat && !snoop_issued &&
             !fl_requesting && fl_outstanding == 0 &&
             !creq_valid && !cwb_valid && !pf1_valid && !pf2_valid && !pf3_valid)) begin
      run_cycle();
      if (cycle - start > LOAD_TIMEOUT) $fatal(1, "%s: traffic did not drain", name);
    end
    // Let late fills and wakes settle
    for (int k = 0; k < 50; k++) run_cycle();
    $display("[%0d] %s: idle", cycle, name);
  endtask

  // Invalidate every pool line and compare the L2 image with the model
  task automatic flush_check(string name);
    foreach (pool[k]) begin
      int start;
      start = cycle;
      while (snoop_issued) run_cycle();
      l2_start_snoop(pool[k], 0);
      while (snoop_issued) begin
        run_cycle();
        if (cycle - start > 2000) $fatal(1, "%s: snoop to %h not answered", name, pool[k]);
      end
    end
    $display("[%0d] %s: memory image matches for %0d lines", cycle, name, pool.size());
  endtask

  // Read the plusargs
  // +seed=N picks another random stream. +stress keeps the store buffer
  // mostly full, raises the load and store rates and leaves two ways enabled.
  int seed;
  bit stress;
  int sb_full_percent;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    stress = $test$plusargs("stress");
    sb_full_percent = stress ? 80 : 10;
    for (int k = 1; k <= 20; k++) pool.push_back({36'(k), 6'd3});
    for (int k = 1; k <= 10; k++) pool.push_back({36'(k + 100), 6'd5});
    for (int k = 0; k < 10; k++) pool.push_back({36'(k + 200), 6'($urandom_range(63))});
    error_lines.push_back({36'hE00, 6'd7});
    error_lines.push_back({36'hE01, 6'd3});
    cycle = 0;
    snoop_id = 0;
    csnp_id_sent = 0;
    next_way_en = 8'hFF;
    next_mshr_cap = 6'd0;
    mode_way_en = next_way_en;
    mode_mshr_cap = next_mshr_cap;
    creq_ready_percent = 80;
    cwb_ready_percent = 80;
    clear_traffic();
    drive_idle();

    // Reset, then traffic from the first cycle
    $display("[%0d] reset", cycle);
    run_reset(5);
    loads_enabled = 1;
    stores_enabled = 1;
    load_percent = stress ? 90 : 60;
    store_percent = stress ? 60 : 20;
    snoop_per_mille = 20;
    flush_per_mille = 20;
    if (stress) next_way_en = 8'h81;
    $display("[%0d] seed %0d, stress %0d", cycle, seed, stress);

    // Watch hit loads behind a fill stream, in both pipes and both phases
    if ($test$plusargs("fill_stream")) begin
      quiesce("reset traffic");
      for (int pipe = 0; pipe < 2; pipe++) begin
        for (int phase = 0; phase < 2; phase++) begin
          fill_stream_check($sformatf("fill stream pipe %0d phase %0d", pipe, phase), pipe, phase,
                            96);
        end
      end
      copy_check_report();
      $display("TEST PASSED");
      $finish;
    end

    // Read a line in the cycle of its row-written eviction
    if ($test$plusargs("marks_watch")) begin
      quiesce("reset traffic");
      marks_watch_check("marks watch", 6'd20, 0);
      copy_check_report();
      $display("TEST PASSED");
      $finish;
    end

    // Keep a load live whose read the lookup cancels after the row-written eviction
    if ($test$plusargs("marks_cancel")) begin
      quiesce("reset traffic");
      marks_watch_check("marks cancel", 6'd36, 1);
      copy_check_report();
      $display("TEST PASSED");
      $finish;
    end

    // Time drain words behind fills with dirty victims
    if ($test$plusargs("drain_progress")) begin
      quiesce("reset traffic");
      drain_progress_check("drain progress");
      copy_check_report();
      $display("TEST PASSED");
      $finish;
    end

    // Time the fill hold-back of a marked load that keeps being refused
    if ($test$plusargs("strike_limit")) begin
      quiesce("reset traffic");
      for (int round = 0; round < 2; round++) begin
        for (int pipe = 0; pipe < 2; pipe++)
          strike_limit_check($sformatf("strike round %0d pipe %0d", round, pipe), pipe,
                             'hC40 + 'h10 * (2 * round + pipe));
      end
      $display("[%0d] strikes: longest %0d cycles, %0d ended with the marked load still refused", cycle,
               strike_longest_all, strike_ended_refused_all);
      if (strike_longest_all < STRIKE_LIMIT || strike_ended_refused_all == 0)
        $fatal(1, "strike limit: no strike ran to the limit with its load still refused");
      copy_check_report();
      $display("TEST PASSED");
      $finish;
    end

    run_phase("mixed", 20000);
    next_way_en = 8'hFF;

    // Small MSHR cap, slow channels and two ways
    next_mshr_cap = 6'd3;
    next_way_en = 8'h06;
    creq_ready_percent = 30;
    cwb_ready_percent = 30;
    run_phase("cap", 8000);
    next_mshr_cap = 6'd0;
    next_way_en = 8'hFF;
    creq_ready_percent = 80;
    cwb_ready_percent = 80;

    // Snoop-heavy traffic
    snoop_per_mille = 200;
    flush_per_mille = 50;
    run_phase("snoops", 8000);
    quiesce("first half");
    flush_check("first half");

    // Reset in the middle of traffic
    loads_enabled   = 1;
    stores_enabled  = 1;
    snoop_per_mille = 20;
    flush_per_mille = 20;
    run_phase("before reset", 3000);
    $display("[%0d] reset under traffic", cycle);
    run_reset(3);
    loads_enabled  = 1;
    stores_enabled = 1;
    run_phase("after reset", 15000);
    quiesce("second half");

    // Flush every way, then no snoop may find a line
    flush_all_ways("way flush");
    expect_absent = 1;
    flush_check("way flush");
    expect_absent = 0;

    // Give loads the banks while the store buffer has room
    // The hot lines are first loaded and written, so that the checked phase
    // sends no line request and has no fill or snoop on the banks.
    hot_lines = '{pool[30], pool[31], pool[32], pool[33]};
    sb_full_percent = 0;
    load_percent = 90;
    store_percent = 60;
    loads_enabled = 1;
    stores_enabled = 1;
    run_phase("priority warm-up", 1000);
    quiesce("priority warm-up");
    loads_enabled  = 1;
    stores_enabled = 1;
    check_priority = 1;
    run_phase("load priority", 3000);
    check_priority = 0;
    if (priority_broken) $fatal(1, "load priority: a line request went out during the check");
    $display("[%0d]   %0d hit loads checked for bank priority", cycle, priority_loads);
    quiesce("load priority");
    hot_lines.delete();
    sb_full_percent = stress ? 80 : 10;
    flush_check("load priority");

    // Replacement order, in a set that the flush check has emptied
    replacement_check("replacement", 6'd40, 40);

    // Ownership hint to a Shared line
    hint_check("hint", 6'd50);

    // Drop mark in the victim pass
    victim_pass_drop_check("victim pass drop", 6'd44);

    // AMOs and SCs while the drain lanes release
    if (atomics) atomic_check("atomics");

    // Snoops racing way flushes
    if ($test$plusargs("flush_race")) flush_race_check("flush race", 300);

    if (count_loads < 1000 || count_words < 500 || count_writebacks < 10 || count_snoop_data < 10 ||
        count_upgrades < 1 || count_grant_errors < 1 || count_load_faults < 1 || count_uncached < 1 ||
        count_flushes < 700 || count_early_answers < 1)
      $fatal(
          1,
          "traffic too thin: loads %0d words %0d writebacks %0d snoop data %0d upgrades %0d early answers %0d",
          count_loads,
          count_words,
          count_writebacks,
          count_snoop_data,
          count_upgrades,
          count_early_answers
      );
    copy_check_report();
    $display("TEST PASSED");
    $finish;
  end

endmodule
