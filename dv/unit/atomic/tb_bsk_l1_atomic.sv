// L1 atomic engine unit test

`include "bsk_defines.vh"

module tb_bsk_l1_atomic;

  localparam int LW = `BSK_LINE_W;
  localparam int IW = `BSK_MSHR_W;
  localparam int BW = `BSK_BEAT_W;
  localparam int DONE_TIMEOUT = 4000;
  localparam int HOLD = 64;
  localparam int LOCK_BOUND = 12;
  localparam int SNOOP_SLACK = 3;
  localparam int PIPE_SLOT = 13;

  // Cacheable lines with tag 0xE00 answer every request with Error
  localparam logic [47:0] MEM_BASE = 48'h0000_8000_0000;
  localparam logic [47:0] ERROR_BASE = 48'h0000_E000_0000;
  localparam logic [47:0] IO_BASE = 48'h0000_0000_1000;
  localparam logic [47:0] IO_ERROR_BASE = 48'h0000_0000_F000;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Atomic port
  logic at_valid;
  logic at_ready;
  logic [1:0] at_kind;
  logic [3:0] at_func;
  logic [47:0] at_addr;
  logic [1:0] at_size;
  logic [63:0] at_data;
  logic at_done_valid;
  logic [63:0] at_done_data;
  logic at_done_error;
  logic resv_set;
  logic [LW-1:0] resv_line;
  logic resv_clear;

  // Cluster port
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

  // Load reads that compete for the atomic word's bank
  bit load_pressure;

  // Unused L1 outputs
  logic [1:0] lp_s2_hit;
  logic [5:0] lp_s2_way;
  logic [1:0] lp_s2_mshr_hit;
  logic [2*IW-1:0] lp_s2_mshr_id;
  logic [1:0] lp_s2_err;
  logic [1:0] lp_s3_grant;
  logic [1:0] lp_s3_miss_ack;
  logic [2*IW-1:0] lp_s3_miss_id;
  logic [127:0] lp_s4_data;
  logic [1:0] lp_s4_cancel;
  logic pf_s2_hit;
  logic [1:0] pf_s2_state;
  logic [1:0] dr_grant_valid;
  logic [5:0] dr_grant_way;
  logic [1:0] dr_grant_error;
  logic [1:0] dr_wr_ready;
  logic uc_ready;
  logic uc_done_valid;
  logic uc_done_error;
  logic ev_valid;
  logic [LW-1:0] ev_line;
  logic wake_fill_valid;
  logic [IW-1:0] wake_fill_mshr;
  logic wake_mshr_free;
  logic [1:0] l1_miss_count;
  logic fl_valid;
  logic fl_ready;
  logic [5:0] fl_set;
  logic [2:0] fl_way;
  logic fl_done_valid;

  bsk_l1d dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_lp_s1_valid      (2'b00),
      .s_lp_s1_set        (12'd0),
      .s_lp_s2_valid      (2'b00),
      .s_lp_s2_ptag       (72'd0),
      .s_lp_s2_hit        (lp_s2_hit),
      .s_lp_s2_way        (lp_s2_way),
      .s_lp_s2_mshr_hit   (lp_s2_mshr_hit),
      .s_lp_s2_mshr_id    (lp_s2_mshr_id),
      .s_lp_s2_err        (lp_s2_err),
      .s_lp_s3_rd_valid   ({2{load_pressure}}),
      .s_lp_s3_set        (12'd0),
      .s_lp_s3_way        (6'd0),
      .s_lp_s3_bank       ({2{at_addr[5:3]}}),
      .s_lp_s3_grant      (lp_s3_grant),
      .s_lp_s3_miss_valid (2'b00),
      .s_lp_s3_miss_line  ({2 * LW{1'b0}}),
      .s_lp_s3_miss_unique(2'b00),
      .s_lp_s3_lq_idx     ('0),
      .s_lp_s4_kept       (),
      .s_lp_s3_miss_ack   (lp_s3_miss_ack),
      .s_lp_s3_miss_id    (lp_s3_miss_id),
      .s_lp_s4_data       (lp_s4_data),
      .s_lp_s4_cancel     (lp_s4_cancel),
      .s_pf_s1_valid      (1'b0),
      .s_pf_s1_set        (6'd0),
      .s_pf_s2_valid      (1'b0),
      .s_pf_s2_ptag       (36'd0),
      .s_pf_s2_hit        (pf_s2_hit),
      .s_pf_s2_state      (pf_s2_state),
      .s_pf_s3_valid      (1'b0),
      .s_pf_s3_line       ({LW{1'b0}}),
      .s_pf_s3_upgrade    (1'b0),
      .s_dr_req_valid     (2'b00),
      .s_dr_req_line      ({2 * LW{1'b0}}),
      .s_dr_req_slot      (4'd0),
      .s_dr_grant_valid   (dr_grant_valid),
      .s_dr_grant_way     (dr_grant_way),
      .s_dr_grant_error   (dr_grant_error),
      .s_dr_wr_valid      (2'b00),
      .s_dr_wr_slot       (4'd0),
      .s_dr_wr_bank       (6'd0),
      .s_dr_wr_data       (128'd0),
      .s_dr_wr_mask       (16'd0),
      .s_dr_wr_ready      (dr_wr_ready),
      .s_dr_release       (8'd0),
      .sb_full            (1'b0),
      .s_uc_valid         (1'b0),
      .s_uc_ready         (uc_ready),
      .s_uc_addr          (48'd0),
      .s_uc_size          (2'd0),
      .s_uc_data          (64'd0),
      .s_uc_mask          (8'd0),
      .s_uc_done_valid    (uc_done_valid),
      .s_uc_done_error    (uc_done_error),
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
      .m_ev_valid         (ev_valid),
      .m_ev_row           (),
      .m_ev_line          (ev_line),
      .lq_tail            ('0),
      .lq_commit          ('0),
      .sb_l1_ahead        (1'b0),
      .ld_forward         (2'b00),
      .m_wake_fill_valid  (wake_fill_valid),
      .m_wake_fill_mshr   (wake_fill_mshr),
      .m_wake_mshr_free   (wake_mshr_free),
      .mode_way_en        (8'hFF),
      .mode_mshr_cap      (6'd0),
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
      .l1_miss_count      (l1_miss_count)
  );

  // Memory images
  // l2_mem is what the L2 holds, ref_mem what the line must read as.
  logic [ 511:0] l2_mem [logic [LW-1:0]];
  logic [ 511:0] ref_mem[logic [LW-1:0]];
  logic [LW-1:0] touched[$];

  function automatic logic [511:0] seed_line(logic [LW-1:0] line);
    logic [511:0] value;
    for (int w = 0; w < 8; w++) begin
      value[w*64+:64] = {line[29:0], w[1:0], 32'h0} ^ (64'h9e37_79b9_7f4a_7c15 * (line + w + 1));
    end
    return value;
  endfunction

  function automatic void touch(logic [LW-1:0] line);
    if (!l2_mem.exists(line)) begin
      l2_mem[line]  = seed_line(line);
      ref_mem[line] = l2_mem[line];
      touched.push_back(line);
    end
  endfunction

  function automatic logic is_error_addr(logic [47:0] addr);
    return (addr[47:12] == ERROR_BASE[47:12]) || (addr[47:12] == IO_ERROR_BASE[47:12]);
  endfunction

  // Independent AMO model
  function automatic logic [63:0] amo_model(logic [3:0] func, bit word, logic [63:0] old_value,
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

  // Read and write the reference image
  function automatic logic [63:0] ref_read(logic [47:0] addr, int bytes);
    logic [511:0] value;
    logic [ 63:0] result;
    value  = ref_mem[addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]];
    result = '0;
    for (int k = 0; k < bytes; k++) result[k*8+:8] = value[(addr[5:0]+k)*8+:8];
    return result;
  endfunction

  function automatic void ref_write(logic [47:0] addr, int bytes, logic [63:0] data);
    logic [511:0] value;
    value = ref_mem[addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]];
    for (int k = 0; k < bytes; k++) value[(addr[5:0]+k)*8+:8] = data[k*8+:8];
    ref_mem[addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]] = value;
  endfunction

  // L2 model

  typedef struct {
    int due;
    logic [2:0] op;
    logic [4:0] id;
    logic [47:0] addr;
  } request_t;

  request_t pending[$];
  request_t wb_acks[$];
  int dir_state[logic [LW-1:0]];  // 0 I, 1 S, 2 E or M
  bit beat_pending;
  request_t beat_request;
  logic [1:0] beat_grant;
  int creq_ready_percent;
  int count_requests;
  int count_nosnoop;
  int count_upgrade_acks;
  int count_errors;
  int count_writebacks;

  // Snoop in flight
  bit snoop_start;
  bit snoop_busy;
  bit snoop_sent;
  logic [LW-1:0] snoop_line;
  logic snoop_downgrade;
  bit snoop_other_write;
  logic [3:0] snoop_id;
  int snoop_accept_cycle;
  int snoop_answer_cycle;
  int snoop_lookup_cycle;

  // Note when the L1 looks the snoop up
  always @(posedge clk) if (rst_n && dut.snoop_ack) snoop_lookup_cycle <= cycle;
  bit snoop_answer_data;

  // Writeback beats
  bit wb_first_seen;
  logic [BW-1:0] wb_first_data;

  function automatic int dir_of(logic [LW-1:0] line);
    return dir_state.exists(line) ? dir_state[line] : 0;
  endfunction

  // Apply another agent's write after its Invalidate
  function automatic void other_agent_write(logic [LW-1:0] line);
    logic [511:0] value;
    value = l2_mem[line];
    value[$urandom_range(7)*64+:64] = {$urandom, $urandom};
    l2_mem[line] = value;
    ref_mem[line] = value;
  endfunction

  function automatic void check_l2_line(logic [LW-1:0] line, string what);
    if (l2_mem[line] !== ref_mem[line])
      $fatal(
          1, "%s of line %h carries\n  %h\nexpected\n  %h", what, line, l2_mem[line], ref_mem[line]
      );
  endfunction

  task automatic l2_step();
    request_t request;
    logic [LW-1:0] line;

    // Take a request
    if (creq_valid && creq_ready) begin
      request.due = cycle + $urandom_range(3, 30);
      request.op = creq_op;
      request.id = creq_id;
      request.addr = creq_addr;
      line = creq_addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB];
      count_requests++;
      if (creq_op == `BSK_CREQ_READ_NOSNOOP) begin
        count_nosnoop++;
        if (creq_addr[47:28] != 0) $fatal(1, "ReadNoSnoop to cacheable address %h", creq_addr);
      end else if (creq_op == `BSK_CREQ_READ_UNIQUE || creq_op == `BSK_CREQ_CLEAN_UNIQUE) begin
        foreach (pending[k])
        if (pending[k].addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB] == line)
          $fatal(1, "second request for line %h", line);
        if (creq_addr[5:0] != 0) $fatal(1, "line request not aligned: %h", creq_addr);
      end else begin
        $fatal(1, "unexpected request op %0d", creq_op);
      end
      pending.push_back(request);
    end

    // Send the second beat of a line
    cresp_valid <= 1'b0;
    if (beat_pending) begin
      cresp_valid  <= 1'b1;
      cresp_op     <= `BSK_CRSP_DATA;
      cresp_id     <= beat_request.id;
      cresp_beat   <= 1'b1;
      cresp_state  <= beat_grant;
      cresp_data   <= l2_mem[beat_request.addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]][511:256];
      beat_pending <= 1'b0;
    end else begin
      bit sent;
      sent = 1'b0;
      for (int k = 0; k < pending.size(); k++) begin
        request = pending[k];
        line = request.addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB];
        if (request.due > cycle) continue;
        if (request.op != `BSK_CREQ_READ_NOSNOOP && snoop_busy && snoop_line == line) continue;
        pending.delete(k);
        cresp_valid <= 1'b1;
        cresp_id    <= request.id;
        cresp_beat  <= 1'b0;
        cresp_state <= 2'd0;
        cresp_data  <= '0;
        if (request.op == `BSK_CREQ_READ_NOSNOOP) begin
          if (is_error_addr(request.addr)) begin
            cresp_op <= `BSK_CRSP_ERROR;
            count_errors++;
          end else begin
            touch(request.addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
            cresp_op   <= `BSK_CRSP_UNC_DATA;
            cresp_data <= {192'd0, l2_mem[line][request.addr[5:3]*64+:64]};
          end
        end else if (is_error_addr(request.addr)) begin
          cresp_op <= `BSK_CRSP_ERROR;
          count_errors++;
        end else if (request.op == `BSK_CREQ_CLEAN_UNIQUE && dir_of(line) == 1) begin
          cresp_op <= `BSK_CRSP_UPG_ACK;
          dir_state[line] = 2;
          count_upgrade_acks++;
        end else begin
          touch(line);
          beat_request = request;
          beat_grant = (request.op == `BSK_CREQ_READ_UNIQUE && $urandom_range(99) < 30) ?
              `BSK_GRANT_M : `BSK_GRANT_E;
          dir_state[line] = 2;
          cresp_op <= `BSK_CRSP_DATA;
          cresp_state <= beat_grant;
          cresp_data <= l2_mem[line][255:0];
          beat_pending <= 1'b1;
        end
        sent = 1'b1;
        break;
      end

      // Acknowledge a writeback when the channel is free
      if (!sent && wb_acks.size() != 0 && wb_acks[0].due <= cycle) begin
        cresp_valid <= 1'b1;
        cresp_op    <= `BSK_CRSP_WB_ACK;
        cresp_id    <= wb_acks[0].id;
        cresp_beat  <= 1'b0;
        wb_acks.pop_front();
      end
    end

    // Take writeback channel beats
    if (cwb_valid && cwb_ready) begin
      line = cwb_addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB];
      if (cwb_op == `BSK_CWB_SNP_ACK) begin
        if (!snoop_sent || cwb_id[3:0] != snoop_id || line != snoop_line)
          $fatal(1, "unexpected SnoopAck for line %h", line);
        finish_snoop(1'b0);
      end else if (!wb_first_seen) begin
        if (cwb_beat != 1'b0) $fatal(1, "writeback beat 1 without beat 0");
        wb_first_seen = 1'b1;
        wb_first_data = cwb_data;
      end else begin
        wb_first_seen = 1'b0;
        l2_mem[line]  = {cwb_data, wb_first_data};
        if (cwb_op == `BSK_CWB_WRITEBACK) begin
          count_writebacks++;
          dir_state[line] = 0;
          check_l2_line(line, "Writeback");
          request.due  = cycle + $urandom_range(2, 10);
          request.op   = 3'd7;
          request.id   = cwb_id;
          request.addr = cwb_addr;
          wb_acks.push_back(request);
        end else begin
          if (!snoop_sent || cwb_id[3:0] != snoop_id || line != snoop_line)
            $fatal(1, "unexpected SnoopData for line %h", line);
          check_l2_line(line, "SnoopData");
          finish_snoop(1'b1);
        end
      end
    end

    // Send a snoop once no response of its line is left
    if (snoop_start && !snoop_busy) begin
      bit blocked;
      blocked = beat_pending && beat_request.addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB] == snoop_line;
      foreach (pending[k])
      if (pending[k].op != `BSK_CREQ_READ_NOSNOOP && pending[k].addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB] == snoop_line)
        blocked = 1'b1;
      if (!blocked) begin
        snoop_start = 1'b0;
        snoop_busy  = 1'b1;
        snoop_id    = snoop_id + 1'b1;
        csnp_valid <= 1'b1;
        csnp_op    <= snoop_downgrade;
        csnp_id    <= snoop_id;
        csnp_addr  <= {snoop_line, 6'd0};
      end
    end
    if (csnp_valid && csnp_ready) begin
      csnp_valid <= 1'b0;
      snoop_sent = 1'b1;
      snoop_accept_cycle = cycle;
    end
  endtask

  task automatic finish_snoop(bit with_data);
    if (!with_data) check_l2_line(snoop_line, "SnoopAck");
    if (snoop_downgrade) begin
      if (dir_of(snoop_line) != 0) dir_state[snoop_line] = 1;
    end else begin
      dir_state[snoop_line] = 0;
      if (snoop_other_write) other_agent_write(snoop_line);
    end
    snoop_answer_cycle = cycle;
    snoop_answer_data = with_data;
    snoop_busy = 1'b0;
    snoop_sent = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cresp_valid  <= 1'b0;
      csnp_valid   <= 1'b0;
      beat_pending <= 1'b0;
    end else begin
      l2_step();
    end
    creq_ready <= ($urandom_range(99) < creq_ready_percent);
    cwb_ready  <= ($urandom_range(99) < 80);
  end

  // Atomic requests

  int done_latency;

  task automatic atomic(input logic [1:0] kind, input logic [3:0] func, input logic [47:0] addr,
                        input logic [1:0] size, input logic [63:0] data, output logic [63:0] result,
                        output logic error);
    int start;
    at_valid <= 1'b1;
    at_kind  <= kind;
    at_func  <= func;
    at_addr  <= addr;
    at_size  <= size;
    at_data  <= data;
    @(posedge clk);
    while (!at_ready) @(posedge clk);
    at_valid <= 1'b0;
    start = cycle;
    @(posedge clk);
    while (!at_done_valid) begin
      if (cycle - start > DONE_TIMEOUT) $fatal(1, "no done for the request to %h", addr);
      @(posedge clk);
    end
    result = at_done_data;
    error = at_done_error;
    done_latency = cycle - start;
  endtask

  // Count dones against accepted requests
  int accepted;
  int finished;
  always @(posedge clk) begin
    if (rst_n && at_valid && at_ready) accepted++;
    if (rst_n && at_done_valid) begin
      finished++;
      if (finished > accepted) $fatal(1, "done without a request");
    end
  end

  // Perform an AMO and check it against the model
  int count_amo;
  task automatic amo_check(logic [3:0] func, logic [47:0] addr, bit word, logic [63:0] operand);
    logic [63:0] result;
    logic [63:0] expected;
    logic error;
    int bytes;
    bytes = word ? 4 : 8;
    touch(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
    atomic(`BSK_AT_AMO, func, addr, word ? `BSK_SIZE_W4 : `BSK_SIZE_D, operand, result, error);
    if (error) $fatal(1, "AMO %0d to %h returned an error", func, addr);
    expected = ref_read(addr, bytes);
    if (result !== expected)
      $fatal(
          1,
          "AMO %0d %s to %h returned %h, expected %h",
          func,
          word ? "W" : "D",
          addr,
          result,
          expected
      );
    ref_write(addr, bytes, amo_model(func, word, expected, operand));
    count_amo++;
  endtask

  // Perform an SC and check the written bytes
  task automatic sc_check(logic [47:0] addr, bit word, logic [63:0] value, logic expect_fail,
                          bit any_result);
    logic [63:0] result;
    logic error;
    touch(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
    atomic(`BSK_AT_SC, 4'd0, addr, word ? `BSK_SIZE_W4 : `BSK_SIZE_D, value, result, error);
    if (error) $fatal(1, "SC to %h returned an error", addr);
    if (result > 1) $fatal(1, "SC to %h returned %h", addr, result);
    if (!any_result && result[0] != expect_fail)
      $fatal(1, "SC to %h returned %0d, expected %0d", addr, result[0], expect_fail);
    if (result[0] == 1'b0) ref_write(addr, word ? 4 : 8, value);
  endtask

  task automatic set_reservation(logic [47:0] addr);
    resv_set  <= 1'b1;
    resv_line <= addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB];
    @(posedge clk);
    resv_set <= 1'b0;
  endtask

  // Run a snoop to completion
  task automatic snoop(logic [LW-1:0] line, bit downgrade, bit other_write);
    int start;
    touch(line);
    snoop_line = line;
    snoop_downgrade = downgrade;
    snoop_other_write = other_write;
    snoop_start = 1'b1;
    start = cycle;
    @(posedge clk);
    while (snoop_start || snoop_busy) begin
      if (cycle - start > DONE_TIMEOUT) $fatal(1, "snoop of line %h not answered", line);
      @(posedge clk);
    end
  endtask

  task automatic start_snoop(logic [LW-1:0] line, bit downgrade, bit other_write);
    touch(line);
    snoop_line = line;
    snoop_downgrade = downgrade;
    snoop_other_write = other_write;
    snoop_start = 1'b1;
  endtask

  task automatic wait_snoop();
    int start;
    start = cycle;
    while (snoop_start || snoop_busy) begin
      if (cycle - start > DONE_TIMEOUT) $fatal(1, "snoop of line %h not answered", snoop_line);
      @(posedge clk);
    end
  endtask

  function automatic logic [47:0] mem_addr(int line_index, int offset);
    return MEM_BASE + 48'(line_index) * 64 + 48'(offset);
  endfunction

  // No reservation is held after reset
  // Each line is made present and owned by an AMO first, because an SC whose
  // lookup finds its line absent fails whatever the reservation holds.
  task automatic test_after_reset();
    logic [47:0] addr;
    $display("[%0d] SC without an LR after reset", cycle);
    for (int k = 0; k < 2; k++) begin
      addr = (k == 0) ? 48'h0 : mem_addr(60, 0);
      amo_check(`BSK_AMO_OR, addr, 1'b0, 64'd0);
      sc_check(addr, 1'b0, {$urandom, $urandom}, 1'b1, 0);
    end
  endtask

  // Every AMO function, W in both halves and D
  task automatic test_amo_functions();
    logic [63:0] edges[6] = '{
        64'h0,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h0000_0000_8000_0000,
        64'h0000_0000_7FFF_FFFF
    };
    $display("[%0d] AMO functions, W and D", cycle);
    for (int func = 0; func <= 8; func++) begin
      for (int pass = 0; pass < 12; pass++) begin
        logic [63:0] operand;
        int line_index;
        line_index = $urandom_range(0, 5);
        operand = (pass < 6) ? edges[pass] : {$urandom, $urandom};

        // Put an edge value in memory first
        if (pass % 3 == 0) begin
          amo_check(`BSK_AMO_SWAP, mem_addr(line_index, 8 * (pass % 8)), 1'b0,
                    edges[(pass+func)%6]);
        end
        amo_check(4'(func), mem_addr(line_index, 8 * (pass % 8)), 1'b0, operand);
        amo_check(4'(func), mem_addr(line_index, 8 * (pass % 8)), 1'b1, operand);
        amo_check(4'(func), mem_addr(line_index, 8 * (pass % 8) + 4), 1'b1, operand);
      end
    end
  endtask

  // SC with and without a reservation
  task automatic test_sc();
    logic [47:0] addr;
    $display("[%0d] SC success and failure", cycle);
    addr = mem_addr(20, 16);
    amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd1);
    sc_check(addr, 1'b0, 64'h1111_2222_3333_4444, 1'b1, 0);
    set_reservation(addr);
    sc_check(addr, 1'b0, 64'h5555_6666_7777_8888, 1'b0, 0);
    sc_check(addr, 1'b0, 64'h9999_AAAA_BBBB_CCCC, 1'b1, 0);
    set_reservation(addr);
    sc_check(addr + 4, 1'b1, 64'hDEAD_BEEF, 1'b0, 0);
    set_reservation(mem_addr(21, 0));
    sc_check(addr, 1'b1, 64'h0BAD_0BAD, 1'b1, 0);
    set_reservation(addr);
    resv_clear <= 1'b1;
    @(posedge clk);
    resv_clear <= 1'b0;
    sc_check(addr, 1'b0, 64'h0BAD_0BAD, 1'b1, 0);
    amo_check(`BSK_AMO_OR, addr, 1'b0, 64'h0);

    // Reserve a line that is absent
    $display("[%0d] SC to a line that is not present", cycle);
    set_reservation(mem_addr(22, 0));
    sc_check(mem_addr(22, 0), 1'b0, 64'h1234, 1'b1, 0);

    // Upgrade a Shared line
    $display("[%0d] SC on a Shared line", cycle);
    addr = mem_addr(23, 8);
    amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd5);
    snoop(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB], 1'b1, 1'b0);
    set_reservation(addr);
    sc_check(addr, 1'b0, 64'h2468_ACE0_1357_9BDF, 1'b0, 0);
    amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd0);
  endtask

  // Reservation stolen by a snoop after the hold
  task automatic test_stolen();
    logic [47:0] addr;
    $display("[%0d] reservation stolen by a snoop", cycle);
    for (int k = 0; k < 4; k++) begin
      addr = mem_addr(30 + k, 8 * k);
      amo_check(`BSK_AMO_XOR, addr, 1'b0, {$urandom, $urandom});
      set_reservation(addr);
      repeat (HOLD + 2) @(posedge clk);
      snoop(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB], k[0], !k[0]);
      sc_check(addr, 1'b0, {$urandom, $urandom}, 1'b1, 0);
      amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd0);
    end
  endtask

  // Snoop within the hold waits, and the SC wins
  task automatic test_hold();
    logic [47:0] addr;
    int set_cycle;
    $display("[%0d] snoop held by the reservation", cycle);
    for (int k = 0; k < 4; k++) begin
      addr = mem_addr(40 + k, 0);
      amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd1);
      set_reservation(addr);
      set_cycle = cycle;
      start_snoop(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB], 1'b0, 1'b1);
      repeat (k * 8) @(posedge clk);
      sc_check(addr, 1'b0, 64'hCAFE_0000 + 64'(k), 1'b0, 0);
      wait_snoop();
      if (snoop_lookup_cycle - set_cycle > HOLD + SNOOP_SLACK)
        $fatal(
            1, "snoop looked up %0d cycles after the reservation", snoop_lookup_cycle - set_cycle
        );
      if (!snoop_answer_data) $fatal(1, "held snoop of a dirty line answered without data");
    end

    // A held snoop is let go after the hold without an SC
    addr = mem_addr(44, 0);
    amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd1);
    set_reservation(addr);
    set_cycle = cycle;
    snoop(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB], 1'b0, 1'b1);
    if (snoop_lookup_cycle - set_cycle > HOLD + SNOOP_SLACK)
      $fatal(1, "snoop looked up %0d cycles after the reservation", snoop_lookup_cycle - set_cycle);
    if (snoop_lookup_cycle - set_cycle < HOLD)
      $fatal(
          1,
          "snoop looked up %0d cycles after the reservation, inside the hold",
          snoop_lookup_cycle - set_cycle
      );
    $display("[%0d] held snoop looked up %0d cycles after the reservation", cycle,
             snoop_lookup_cycle - set_cycle);
    sc_check(addr, 1'b0, 64'h1, 1'b1, 0);
  endtask

  // A held snoop goes within the hold of its own acceptance
  // The reservation is set again every 16 cycles, which restarts the hold from
  // the set, so only the count from the snoop's acceptance can let it go.
  task automatic test_hold_sets_again();
    logic [47:0] addr;
    int start;
    $display("[%0d] held snoop against a reservation that is set again", cycle);
    addr = mem_addr(46, 0);
    amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd1);
    set_reservation(addr);
    start_snoop(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB], 1'b0, 1'b1);
    start = cycle;
    while (snoop_start || snoop_busy) begin
      if (cycle - start > DONE_TIMEOUT) $fatal(1, "snoop of line %h not answered", snoop_line);
      repeat (16) @(posedge clk);
      if (snoop_busy && snoop_lookup_cycle < snoop_accept_cycle) set_reservation(addr);
    end
    if (snoop_lookup_cycle - snoop_accept_cycle > HOLD + PIPE_SLOT)
      $fatal(1, "snoop looked up %0d cycles after its acceptance",
             snoop_lookup_cycle - snoop_accept_cycle);
    $display("[%0d] snoop looked up %0d cycles after its acceptance", cycle,
             snoop_lookup_cycle - snoop_accept_cycle);

    // End whatever reservation is left
    sc_check(addr, 1'b0, 64'h1, 1'b1, 1);
  endtask

  // Snoop against the AMO lock
  task automatic test_lock();
    logic [47:0] addr;
    logic [63:0] result;
    logic error;
    $display("[%0d] snoop against the AMO lock, loads in the same bank", cycle);
    load_pressure = 1'b1;
    for (int k = 0; k < 24; k++) begin
      addr = mem_addr(50 + (k % 4), 8 * (k % 8));
      amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd3);
      fork
        amo_check(`BSK_AMO_ADD, addr, k[0], 64'(k + 1));
        begin
          repeat (k % 6) @(posedge clk);
          snoop(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB], k[1], 1'b1);
          if (snoop_lookup_cycle - snoop_accept_cycle > LOCK_BOUND + SNOOP_SLACK)
            $fatal(
                1,
                "snoop looked up %0d cycles after it was taken",
                snoop_lookup_cycle - snoop_accept_cycle
            );
        end
      join
    end
    atomic(`BSK_AT_AMO, `BSK_AMO_OR, addr, `BSK_SIZE_D, 64'd0, result, error);
    load_pressure = 1'b0;
  endtask

  // Bus errors
  task automatic test_errors();
    logic [63:0] result;
    logic error;
    $display("[%0d] bus errors on ownership and uncached reads", cycle);
    atomic(`BSK_AT_AMO, `BSK_AMO_ADD, ERROR_BASE + 48'h40, `BSK_SIZE_D, 64'd1, result, error);
    if (!error) $fatal(1, "AMO to an error line returned no error");
    set_reservation(ERROR_BASE + 48'h80);
    atomic(`BSK_AT_SC, 4'd0, ERROR_BASE + 48'h80, `BSK_SIZE_D, 64'd1, result, error);
    if (!error) $fatal(1, "SC to an error line returned no error");
    atomic(`BSK_AT_UCLD, 4'd0, IO_ERROR_BASE + 48'h8, `BSK_SIZE_D, 64'd0, result, error);
    if (!error) $fatal(1, "uncached load from an error address returned no error");

    // The reservation is gone after the error
    atomic(`BSK_AT_SC, 4'd0, ERROR_BASE + 48'h80, `BSK_SIZE_D, 64'd1, result, error);
    if (error || result != 64'd1) $fatal(1, "SC after an error did not fail without a request");
  endtask

  // Uncached loads
  task automatic test_uncached();
    logic [63:0] result;
    logic [63:0] expected;
    logic error;
    logic [47:0] addr;
    int bytes;
    int requests_before;
    $display("[%0d] uncached loads", cycle);
    for (int k = 0; k < 40; k++) begin
      logic [1:0] size;
      size = 2'($urandom_range(3));
      bytes = 1 << size;
      addr = IO_BASE + 48'($urandom_range(0, 255) * 8) +
          48'($urandom_range(0, 8 / bytes - 1) * bytes);
      touch(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
      requests_before = count_nosnoop;
      atomic(`BSK_AT_UCLD, 4'd0, addr, size, 64'd0, result, error);
      expected = ref_read(addr, bytes);
      if (error) $fatal(1, "uncached load from %h returned an error", addr);
      if (result !== expected)
        $fatal(
            1,
            "uncached load of %0d bytes from %h returned %h, expected %h",
            bytes,
            addr,
            result,
            expected
        );
      if (count_nosnoop != requests_before + 1)
        $fatal(1, "uncached load from %h sent %0d requests", addr, count_nosnoop - requests_before);
    end
  endtask

  // Eviction of the reserved line
  bit evicted[logic [LW-1:0]];
  always @(posedge clk) if (rst_n && ev_valid) evicted[ev_line] = 1'b1;

  task automatic test_eviction();
    logic [47:0] addr;
    int extra;
    $display("[%0d] eviction of the reserved line", cycle);
    addr = mem_addr(64, 0);
    amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd7);
    set_reservation(addr);
    evicted.delete(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
    extra = 1;
    while (!evicted.exists(
        addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]
    )) begin
      if (extra > 40) $fatal(1, "line %h was never evicted", addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
      amo_check(`BSK_AMO_ADD, mem_addr(64 + 64 * extra, 0), 1'b0, 64'd1);
      extra++;
    end
    sc_check(addr, 1'b0, 64'h77, 1'b1, 0);

    // Bring the line back before the SC
    addr = mem_addr(65, 8);
    amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd7);
    set_reservation(addr);
    evicted.delete(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
    while (!evicted.exists(
        addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]
    )) begin
      if (extra > 80) $fatal(1, "line %h was never evicted", addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
      amo_check(`BSK_AMO_ADD, mem_addr(65 + 64 * extra, 0), 1'b0, 64'd1);
      extra++;
    end
    amo_check(`BSK_AMO_OR, addr, 1'b0, 64'd0);
    sc_check(addr, 1'b0, 64'h78, 1'b1, 0);
  endtask

  // Random mix against snoops
  // Way flush of the reserved line
  task automatic flush_set(logic [5:0] set);
    for (int way = 0; way < 8; way++) begin
      int start;
      fl_valid <= 1'b1;
      fl_set   <= set;
      fl_way   <= 3'(way);
      @(posedge clk);
      while (!fl_ready) @(posedge clk);
      fl_valid <= 1'b0;
      start = cycle;
      while (!fl_done_valid) begin
        if (cycle - start > DONE_TIMEOUT)
          $fatal(1, "flush of set %0d way %0d never done", set, way);
        @(posedge clk);
      end
    end
  endtask

  task automatic test_flush();
    logic [47:0] addr;
    $display("[%0d] way flush of the reserved line", cycle);
    for (int k = 0; k < 3; k++) begin
      addr = mem_addr(90 + k, 8 * k);
      amo_check(`BSK_AMO_ADD, addr, 1'b0, 64'd9);
      set_reservation(addr);
      evicted.delete(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
      flush_set(addr[11:6]);
      if (!evicted.exists(addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]))
        $fatal(1, "flush did not evict line %h", addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
      amo_check(`BSK_AMO_OR, addr, 1'b0, 64'd0);
      sc_check(addr, 1'b0, 64'h99, 1'b1, 0);
    end
  endtask

  task automatic test_random(int count);
    logic [47:0] addr;
    $display("[%0d] random atomics against snoops", cycle);
    for (int k = 0; k < count; k++) begin
      int pick;
      addr = mem_addr($urandom_range(0, 9) + 64 * $urandom_range(0, 1), 8 * $urandom_range(0, 7));
      pick = $urandom_range(99);
      if (pick < 10 && !snoop_start && !snoop_busy)
        start_snoop(mem_addr($urandom_range(0, 9), 0) >> 6, $urandom_range(1), $urandom_range(1));
      if (pick < 60) begin
        amo_check(4'($urandom_range(8)), addr + ($urandom_range(1) ? 48'd4 : 48'd0), 1'b1, {
                  $urandom, $urandom});
      end else if (pick < 85) begin
        amo_check(4'($urandom_range(8)), addr, 1'b0, {$urandom, $urandom});
      end else begin
        set_reservation(addr);
        repeat ($urandom_range(0, 3)) @(posedge clk);
        sc_check(addr, 1'b0, {$urandom, $urandom}, 1'b0, 1);
      end
      if (k % 100 == 99) $display("[%0d] %0d random requests", cycle, k + 1);
    end
    wait_snoop();
  endtask

  // Read every touched line back through Invalidate snoops
  task automatic check_memory();
    $display("[%0d] checking %0d lines", cycle, touched.size());
    foreach (touched[k]) begin
      if (is_error_addr({touched[k], 6'd0}) || touched[k][41:22] == 0) continue;
      snoop(touched[k], 1'b0, 1'b0);
      check_l2_line(touched[k], "final line");
    end
  endtask

  initial begin
    rst_n = 1'b0;
    at_valid = 1'b0;
    resv_set = 1'b0;
    resv_clear = 1'b0;
    resv_line = '0;
    load_pressure = 1'b0;
    fl_valid = 1'b0;
    fl_set = '0;
    fl_way = '0;
    at_kind = '0;
    at_func = '0;
    at_addr = '0;
    at_size = '0;
    at_data = '0;
    creq_ready_percent = 70;
    snoop_start = 1'b0;
    snoop_busy = 1'b0;
    snoop_sent = 1'b0;
    snoop_id = 4'd0;
    wb_first_seen = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_after_reset();
    test_amo_functions();
    test_sc();
    test_stolen();
    test_hold();
    test_hold_sets_again();
    test_lock();
    test_errors();
    test_uncached();
    test_eviction();
    test_flush();
    test_random(600);
    check_memory();

    if (accepted != finished) $fatal(1, "%0d requests and %0d dones", accepted, finished);
    $display("%0d AMOs, %0d requests, %0d upgrade acks, %0d errors, %0d writebacks", count_amo,
             count_requests, count_upgrade_acks, count_errors, count_writebacks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
