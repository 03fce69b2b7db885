// MSHR error wake unit test

`include "bsk_defines.vh"

module tb_bsk_mshr;

  localparam int N = `BSK_MSHR_N;
  localparam int IW = `BSK_MSHR_W;
  localparam int LW = `BSK_LINE_W;
  localparam int BW = `BSK_BEAT_W;
  localparam int TIMEOUT = 200;

  // Lines
  localparam logic [LW-1:0] LINE_FAILED = 42'h0;
  localparam logic [LW-1:0] LINE_LANE = 42'h3_0001;
  localparam logic [LW-1:0] LINE_KEPT = 42'h3_0002;
  localparam logic [LW-1:0] LINE_RESET = 42'h3_0003;
  localparam logic [LW-1:0] LINE_OTHER = 42'h3_0004;
  localparam logic [LW-1:0] LINE_FILLER = 42'h2_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic [2:0] lookup_valid;
  logic [3*LW-1:0] lookup_line;
  logic [1:0] lookup_hit;
  logic [2*IW-1:0] lookup_id;
  logic [1:0] lookup_err;
  logic [1:0] miss_valid;
  logic [2*LW-1:0] miss_line;
  logic [1:0] miss_unique;
  logic [1:0] miss_ack;
  logic [2*IW-1:0] miss_id;
  logic [1:0] line_alloc;
  logic probe_valid;
  logic [LW-1:0] probe_line;
  logic lane_alloc_valid;
  logic [LW-1:0] lane_alloc_line;
  logic lane_alloc_ack;
  logic [IW-1:0] lane_alloc_id;
  logic fill_valid;
  logic [IW-1:0] fill_id;
  logic fill_take;
  logic fill_done;
  logic [IW-1:0] fill_done_id;
  logic creq_valid;
  logic [2:0] creq_op;
  logic [4:0] creq_id;
  logic [47:0] creq_addr;
  logic cresp_valid;
  logic [2:0] cresp_op;
  logic [4:0] cresp_id;
  logic cresp_beat;
  logic wake_valid;
  logic [IW-1:0] wake_mshr;
  logic wake_error;
  logic wake_own;

  bsk_mshr dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mode_mshr_cap     ('0),
      .lookup_valid      (lookup_valid),
      .lookup_line       (lookup_line),
      .lookup_hit        (lookup_hit),
      .lookup_id         (lookup_id),
      .lookup_err        (lookup_err),
      .miss_valid        (miss_valid),
      .miss_line         (miss_line),
      .miss_unique       (miss_unique),
      .miss_block        (2'b00),
      .miss_ack          (miss_ack),
      .miss_id           (miss_id),
      .line_alloc        (line_alloc),
      .miss_lq_idx       ('0),
      .lq_commit_idx     ('0),
      .miss_kept         (),
      .probe_valid       (probe_valid),
      .probe_line        (probe_line),
      .probe_upgrade     (1'b0),
      .probe_way         ('0),
      .lane_alloc_valid  (lane_alloc_valid),
      .lane_alloc_line   (lane_alloc_line),
      .lane_alloc_upgrade(1'b0),
      .lane_alloc_way    ('0),
      .lane_alloc_ack    (lane_alloc_ack),
      .lane_alloc_id     (lane_alloc_id),
      .query_line        ('0),
      .query_hit         (),
      .query_id          (),
      .query_pending     (),
      .query_dirty       (),
      .snoop_mark_valid  (1'b0),
      .snoop_mark_id     ('0),
      .snoop_mark_drop   (1'b0),
      .mark_rd_id        ('0),
      .mark_drop         (),
      .mark_shared       (),
      .pin_ways          (),
      .fill_valid        (fill_valid),
      .fill_id           (fill_id),
      .fill_line         (),
      .fill_upgrade      (),
      .fill_state        (),
      .fill_way          (),
      .fill_take         (fill_take),
      .fill_done         (fill_done),
      .fill_defer        (1'b0),
      .fill_done_id      (fill_done_id),
      .fill_defer_id     ('0),
      .fill_rd_en        (1'b0),
      .fill_rd_id        ('0),
      .fill_rd_beat      (1'b0),
      .fill_rd_data      (),
      .wbb_line          ('0),
      .wbb_pending       ('0),
      .s_uc_valid        (1'b0),
      .s_uc_ready        (),
      .s_uc_addr         ('0),
      .s_uc_size         ('0),
      .s_uc_data         ('0),
      .s_uc_mask         ('0),
      .s_uc_done_valid   (),
      .s_uc_done_error   (),
      .s_ucl_valid       (1'b0),
      .s_ucl_ready       (),
      .s_ucl_addr        ('0),
      .s_ucl_size        ('0),
      .m_ucl_done_valid  (),
      .m_ucl_done_data   (),
      .m_ucl_done_error  (),
      .m_creq_valid      (creq_valid),
      .m_creq_ready      (1'b1),
      .m_creq_op         (creq_op),
      .m_creq_id         (creq_id),
      .m_creq_addr       (creq_addr),
      .m_creq_size       (),
      .m_creq_data       (),
      .m_creq_mask       (),
      .s_cresp_valid     (cresp_valid),
      .s_cresp_op        (cresp_op),
      .s_cresp_id        (cresp_id),
      .s_cresp_beat      (cresp_beat),
      .s_cresp_state     (`BSK_GRANT_E),
      .s_cresp_data      ({BW{1'b1}}),
      .m_wake_fill_valid (wake_valid),
      .m_wake_fill_mshr  (wake_mshr),
      .m_wake_mshr_free  (),
      .wake_error        (wake_error),
      .wake_own          (wake_own)
  );

  // Requests sent and the outcome each entry must wake with
  bit sent[N];
  bit expect_error[N];
  bit woken[N];
  bit woken_error[N];
  int cycle;

  // Record requests and check every wake against the last response
  task automatic monitor();
    if (creq_valid) begin
      sent[creq_id[IW-1:0]] = 1'b1;
      $display("[%0d] request op %0d id %0d line %h", cycle, creq_op, creq_id, creq_addr[47:6]);
    end
    if (wake_valid) begin
      $display("[%0d] wake %0d error %0d", cycle, wake_mshr, wake_error);
      if (wake_error != expect_error[wake_mshr])
        $fatal(
            1,
            "MSHR %0d woke with error %0d, expected %0d",
            wake_mshr,
            wake_error,
            expect_error[wake_mshr]
        );
      woken[wake_mshr] = 1'b1;
      woken_error[wake_mshr] = wake_error;
    end
  endtask

  // Forget what an entry did before its allocation
  task automatic allocated(logic [IW-1:0] id);
    sent[id] = 1'b0;
    woken[id] = 1'b0;
    expect_error[id] = 1'b0;
  endtask

  // Drive every input idle
  task automatic idle();
    lookup_valid = 3'b000;
    lookup_line = '0;
    miss_valid = 2'b00;
    miss_line = '0;
    miss_unique = 2'b00;
    probe_valid = 1'b0;
    probe_line = '0;
    lane_alloc_valid = 1'b0;
    lane_alloc_line = '0;
    fill_take = 1'b0;
    fill_done = 1'b0;
    fill_done_id = '0;
    cresp_valid = 1'b0;
    cresp_op = '0;
    cresp_id = '0;
    cresp_beat = 1'b0;
  endtask

  // Advance one cycle and leave the inputs idle
  task automatic step();
    #1;
    monitor();
    @(posedge clk);
    cycle++;
    #1;
    idle();
  endtask

  // Reset the DUT and the expectations
  task automatic reset(int cycles);
    rst_n = 1'b0;
    idle();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    foreach (sent[i]) allocated(IW'(i));
  endtask

  // Allocate one load miss on pipe 0 and return its entry
  task automatic load_miss(logic [LW-1:0] line, logic own, output logic [IW-1:0] id);
    miss_valid  = 2'b01;
    miss_line   = {{LW{1'b0}}, line};
    miss_unique = {1'b0, own};
    #1;
    if (miss_ack != 2'b01) $fatal(1, "load miss of line %h not acknowledged", line);
    id = miss_id[IW-1:0];
    allocated(id);
    step();
  endtask

  // Allocate a drain lane request and return its entry
  task automatic lane_alloc(logic [LW-1:0] line, output logic [IW-1:0] id);
    lane_alloc_valid = 1'b1;
    lane_alloc_line  = line;
    #1;
    if (!lane_alloc_ack) $fatal(1, "lane request of line %h not acknowledged", line);
    id = lane_alloc_id;
    allocated(id);
    step();
  endtask

  // Drive a probe hint this cycle and return the entry it allocates
  task automatic probe_now(logic [LW-1:0] line, output logic [IW-1:0] id);
    probe_valid = 1'b1;
    probe_line  = line;
    #1;
    if (dut.probe_take !== 1'b1) $fatal(1, "probe of line %h not allocated", line);
    id = dut.slot_a;
    allocated(id);
    $display("[%0d] probe of line %h allocated in MSHR %0d", cycle, line, id);
  endtask

  // Wait until the request of an entry has gone out
  task automatic wait_sent(logic [IW-1:0] id);
    int waited;
    waited = 0;
    while (!sent[id]) begin
      if (++waited > TIMEOUT) $fatal(1, "request of MSHR %0d never sent", id);
      step();
    end
  endtask

  // Send both Data beats of an entry
  task automatic data_beats(logic [IW-1:0] id);
    for (int beat = 0; beat < 2; beat++) begin
      cresp_valid = 1'b1;
      cresp_op = `BSK_CRSP_DATA;
      cresp_id = {{(5 - IW) {1'b0}}, id};
      cresp_beat = beat[0];
      step();
    end
  endtask

  // Put the Error response of an entry on the channel this cycle
  task automatic error_now(logic [IW-1:0] id);
    cresp_valid = 1'b1;
    cresp_op = `BSK_CRSP_ERROR;
    cresp_id = {{(5 - IW) {1'b0}}, id};
    expect_error[id] = 1'b1;
  endtask

  // Take the offered fill of an entry
  task automatic take_fill(logic [IW-1:0] id);
    int waited;
    waited = 0;
    #1;
    while (!(fill_valid && fill_id == id)) begin
      if (++waited > TIMEOUT) $fatal(1, "fill of MSHR %0d never offered", id);
      step();
      #1;
    end
    fill_take = 1'b1;
    step();
  endtask

  // Put the fill end of an entry on the fill engine ports this cycle
  task automatic fill_done_now(logic [IW-1:0] id);
    fill_done = 1'b1;
    fill_done_id = id;
    expect_error[id] = 1'b0;
  endtask

  // Fill an entry from its Data response to its wake
  task automatic complete(logic [IW-1:0] id);
    wait_sent(id);
    data_beats(id);
    take_fill(id);
    fill_done_now(id);
    step();
    wait_wake(id);
  endtask

  // Wait for the wake of an entry
  task automatic wait_wake(logic [IW-1:0] id);
    int waited;
    waited = 0;
    while (!woken[id]) begin
      if (++waited > TIMEOUT) $fatal(1, "MSHR %0d never woke", id);
      step();
    end
    woken[id] = 1'b0;
  endtask

  // Look a line up on load pipe 0 and check the error record
  task automatic check_lookup(logic [LW-1:0] line, logic hit, logic err, string what);
    lookup_valid = 3'b001;
    lookup_line  = {{(2 * LW) {1'b0}}, line};
    #1;
    if (lookup_hit[0] != hit || lookup_err[0] != err)
      $fatal(
          1,
          "%s: lookup of line %h gave hit %0d error %0d, expected %0d %0d",
          what,
          line,
          lookup_hit[0],
          lookup_err[0],
          hit,
          err
      );
    $display("[%0d] %s: lookup of line %h hit %0d error %0d", cycle, what, line, hit, err);
    step();
  endtask

  // Make entries 1 to 6 and 0 busy, and give entry 7 the load miss of a line
  task automatic setup_collision(logic [LW-1:0] line, output logic [IW-1:0] lane_id,
                                 output logic [IW-1:0] load_id);
    logic [IW-1:0] id;
    lane_alloc(LINE_LANE, lane_id);
    for (int k = 1; k < 7; k++) begin
      load_miss(LINE_FILLER + LW'(k), 1'b0, id);
      if (id != IW'(k)) $fatal(1, "filler load went to MSHR %0d, expected %0d", id, k);
    end
    load_miss(line, 1'b1, load_id);
    if (lane_id != 0 || load_id != 7)
      $fatal(1, "lane in MSHR %0d and load in MSHR %0d, expected 0 and 7", lane_id, load_id);
    $display("[%0d] lane request in MSHR %0d, load miss of line %h in MSHR %0d", cycle, lane_id,
             line, load_id);
    wait_sent(lane_id);
    wait_sent(load_id);
  endtask

  // Finish the lane fill and fail the load request in one cycle
  task automatic collide(logic [IW-1:0] lane_id, logic [IW-1:0] load_id);
    data_beats(lane_id);
    take_fill(lane_id);
    fill_done_now(lane_id);
    error_now(load_id);
    $display("[%0d] fill of MSHR %0d ends as MSHR %0d takes Error", cycle, lane_id, load_id);
    step();
    #1;
    if (!(wake_valid && wake_mshr == lane_id && dut.wake_reg[load_id]))
      $fatal(1, "MSHR %0d not left waiting behind the wake of MSHR %0d", load_id, lane_id);
  endtask

  // Finish the filler loads
  task automatic drain_fillers();
    for (int k = 1; k < 7; k++) complete(IW'(k));
  endtask

  // Probe a failed line while its wake waits
  task automatic case_probe_behind_wake();
    logic [IW-1:0] lane_id;
    logic [IW-1:0] load_id;
    logic [IW-1:0] probe_id;
    $display("[%0d] case 1: probe of a failed line while its wake waits", cycle);
    setup_collision(LINE_FAILED, lane_id, load_id);
    complete(3);
    collide(lane_id, load_id);
    probe_now(LINE_FAILED, probe_id);
    if (probe_id != 3) $fatal(1, "probe in MSHR %0d, expected 3", probe_id);
    step();
    wait_wake(load_id);
    if (!woken_error[load_id]) $fatal(1, "MSHR %0d woke without its error", load_id);
    check_lookup(LINE_FAILED, 1'b1, 1'b0, "new request busy");
    complete(probe_id);
    check_lookup(LINE_FAILED, 1'b0, 1'b0, "refilled line");
    for (int k = 1; k < 7; k++) if (k != 3) complete(IW'(k));
  endtask

  // Miss twice, once on a failed line, while its wake waits
  task automatic case_two_loads_behind_wake();
    logic [IW-1:0] lane_id;
    logic [IW-1:0] load_id;
    logic [IW-1:0] id;
    logic [IW-1:0] other_id;
    $display("[%0d] case 2: two load misses while the wake of a failed line waits", cycle);
    setup_collision(LINE_FAILED, lane_id, load_id);
    collide(lane_id, load_id);
    miss_valid = 2'b11;
    miss_line  = {LINE_OTHER, LINE_FAILED};
    #1;
    if (miss_ack != 2'b11 || dut.alloc_b !== 1'b1)
      $fatal(1, "two load misses not allocated in one cycle");
    id = miss_id[IW-1:0];
    other_id = miss_id[2*IW-1:IW];
    allocated(id);
    allocated(other_id);
    step();
    wait_wake(load_id);
    if (!woken_error[load_id]) $fatal(1, "MSHR %0d woke without its error", load_id);
    complete(id);
    check_lookup(LINE_FAILED, 1'b0, 1'b0, "refilled line");
    complete(other_id);
    drain_fillers();
  endtask

  // Probe a failed line in the cycle of its wake
  task automatic case_probe_at_wake();
    logic [IW-1:0] lane_id;
    logic [IW-1:0] load_id;
    logic [IW-1:0] probe_id;
    $display("[%0d] case 3: probe of a failed line in the cycle of its wake", cycle);
    setup_collision(LINE_FAILED, lane_id, load_id);
    collide(lane_id, load_id);
    step();
    #1;
    if (!(wake_valid && wake_mshr == load_id)) $fatal(1, "MSHR %0d not waking", load_id);
    probe_now(LINE_FAILED, probe_id);
    step();
    if (!woken_error[load_id]) $fatal(1, "MSHR %0d woke without its error", load_id);
    woken[load_id] = 1'b0;
    complete(probe_id);
    check_lookup(LINE_FAILED, 1'b0, 1'b0, "refilled line");
    drain_fillers();
  endtask

  // Keep the record of a line not requested again
  task automatic case_record_kept();
    logic [IW-1:0] id;
    $display("[%0d] case 4: error record of a line not requested again", cycle);
    load_miss(LINE_KEPT, 1'b0, id);
    wait_sent(id);
    error_now(id);
    step();
    wait_wake(id);
    check_lookup(LINE_KEPT, 1'b0, 1'b1, "failed line");
    load_miss(LINE_KEPT, 1'b0, id);
    complete(id);
    check_lookup(LINE_KEPT, 1'b0, 1'b0, "refilled line");
  endtask

  // Reset while a failed wake waits
  task automatic case_reset_pending();
    logic [IW-1:0] lane_id;
    logic [IW-1:0] load_id;
    logic [IW-1:0] id;
    $display("[%0d] case 5: reset while a failed wake waits", cycle);
    setup_collision(LINE_RESET, lane_id, load_id);
    collide(lane_id, load_id);
    reset(2);
    for (int k = 0; k < 8; k++) begin
      load_miss(LINE_FILLER + LW'(k), 1'b0, id);
      if (id != IW'(k)) $fatal(1, "load after reset went to MSHR %0d, expected %0d", id, k);
    end
    for (int k = 0; k < 8; k++) complete(IW'(k));
    check_lookup(LINE_RESET, 1'b0, 1'b0, "line failed before reset");
  endtask

  // Miss again on a failed line in the cycle after its Error answer
  task automatic case_miss_after_error();
    logic [IW-1:0] lane_id;
    logic [IW-1:0] load_id;
    logic [IW-1:0] id;
    $display("[%0d] case 6: load miss of a failed line in the cycle after its Error", cycle);
    setup_collision(LINE_FAILED, lane_id, load_id);
    collide(lane_id, load_id);
    load_miss(LINE_FAILED, 1'b0, id);
    if (dut.err_reg[load_id] !== 1'b0)
      $fatal(1, "error record of MSHR %0d kept after the new request", load_id);
    #1;
    if (!(wake_valid && wake_mshr == load_id && wake_error))
      $fatal(1, "MSHR %0d not waking with its error after the new request", load_id);
    step();
    if (!woken_error[load_id]) $fatal(1, "MSHR %0d woke without its error", load_id);
    woken[load_id] = 1'b0;
    complete(id);
    check_lookup(LINE_FAILED, 1'b0, 1'b0, "refilled line");
    drain_fillers();
  endtask

  initial begin
    cycle = 0;
    reset(4);
    $display("[%0d] reset", cycle);
    case_probe_behind_wake();
    case_two_loads_behind_wake();
    case_probe_at_wake();
    case_record_kept();
    case_reset_pending();
    case_miss_after_error();
    repeat (4) step();
    $display("[%0d] six cases done", cycle);
    $display("TEST PASSED");
    $finish;
  end

  // Stop a hung case
  initial begin
    #200000;
    $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
