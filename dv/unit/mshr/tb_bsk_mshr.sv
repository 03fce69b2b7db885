// MSHR unit test

`include "bsk_defines.vh"

module tb_bsk_mshr;

  localparam int N = `BSK_MSHR_N;
  localparam int IW = `BSK_MSHR_W;
  localparam int LW = `BSK_LINE_W;
  localparam int BW = `BSK_BEAT_W;
  localparam int QW = `BSK_LQ_IDX_W;
  localparam int TIMEOUT = 200;
  localparam int KEEP_LIMIT = 16;
  localparam int SETTLE = 4;

  // Lines
  localparam logic [LW-1:0] LINE_FAILED = 42'h0;
  localparam logic [LW-1:0] LINE_LANE = 42'h3_0001;
  localparam logic [LW-1:0] LINE_KEPT = 42'h3_0002;
  localparam logic [LW-1:0] LINE_RESET = 42'h3_0003;
  localparam logic [LW-1:0] LINE_OTHER = 42'h3_0004;
  localparam logic [LW-1:0] LINE_FILLER = 42'h2_0000;
  localparam logic [LW-1:0] LINE_LOAD = 42'h5_0000;
  localparam logic [LW-1:0] LINE_PROBE = 42'h6_0001;
  localparam logic [LW-1:0] LINE_STORE = 42'h6_0002;
  localparam logic [LW-1:0] LINE_UNCACHED = 42'h6_0003;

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
  logic [IW:0] mshr_cap = '0;
  logic [2*QW-1:0] miss_lq_idx;
  logic [QW-1:0] lq_commit_idx = '0;
  logic [1:0] miss_kept;
  logic uc_valid;
  logic uc_ready;
  logic [47:0] uc_addr;
  logic ucl_valid;
  logic ucl_ready;
  logic [47:0] ucl_addr;
  logic mshr_free;

  bsk_mshr dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mode_mshr_cap     (mshr_cap),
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
      .miss_lq_idx       (miss_lq_idx),
      .lq_commit_idx     (lq_commit_idx),
      .miss_kept         (miss_kept),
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
      .s_uc_valid        (uc_valid),
      .s_uc_ready        (uc_ready),
      .s_uc_addr         (uc_addr),
      .s_uc_size         (2'd3),
      .s_uc_data         ('0),
      .s_uc_mask         (8'hff),
      .s_uc_done_valid   (),
      .s_uc_done_error   (),
      .s_ucl_valid       (ucl_valid),
      .s_ucl_ready       (ucl_ready),
      .s_ucl_addr        (ucl_addr),
      .s_ucl_size        (2'd3),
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
      .m_wake_mshr_free  (mshr_free),
      .wake_error        (wake_error),
      .wake_own          (wake_own)
  );

  // Checks that report and go on
  int errors;
  string case_name;

  // Report a mismatch and go on with the case
  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR [%0d] %s: %s", cycle, case_name, what);
    end
  endtask

  // Model of the busy count and the kept entry
  bit model_on;
  int model_busy;
  bit model_kept;
  bit model_kept_lane;
  logic [LW-1:0] model_kept_line;
  logic [QW-1:0] model_kept_lq;
  int model_count;
  logic [1:0] model_kept_out;
  bit model_open[logic [LW-1:0]];
  logic [LW-1:0] model_entry_line[N];

  // Clear the model at a reset
  task automatic model_reset();
    model_busy = 0;
    model_kept = 1'b0;
    model_kept_lane = 1'b0;
    model_count = 0;
    model_kept_out = 2'b00;
    model_open.delete();
  endtask

  // Entries that can be allocated under the cap
  function automatic int model_free();
    int cap;
    cap = (mshr_cap == 0 || mshr_cap > N) ? N : int'(mshr_cap);
    return cap > model_busy ? cap - model_busy : 0;
  endfunction

  // Distance of an LQ index from the commit point
  function automatic int model_age(logic [QW-1:0] lq);
    logic [QW-1:0] distance;
    distance = lq - lq_commit_idx;
    return int'(distance);
  endfunction

  // Check the level and the kept answer, then apply this cycle's requests
  task automatic model_cycle();
    int free;
    int avail;
    int allocs;
    int held_allocs;
    bit taken;
    bit ends;
    bit consumed;
    bit take;
    bit lane_refused;
    logic [1:0] refused;
    logic [1:0] kept_next;
    logic level;
    logic [LW-1:0] line;
    logic [QW-1:0] lq;
    int order[2];
    if (!rst_n) return;
    free = model_free();
    level = model_on ? (model_kept ? free >= 2 : free >= 1) : 1'b1;
    check(miss_kept === model_kept_out, $sformatf(
          "miss_kept %b, expected %b", miss_kept, model_kept_out));
    check(mshr_free === level, $sformatf(
          "m_wake_mshr_free %0d, expected %0d (%0d free, %s)", mshr_free, level, free,
          model_kept ? "entry kept" : "none kept"));
    if (!model_on) return;

    // Take the other requesters in slot A
    avail = free;
    allocs = 0;
    held_allocs = 0;
    ends = 1'b0;
    consumed = 1'b0;
    lane_refused = 1'b0;
    if (lane_alloc_valid) begin
      take = avail >= 1;
      lane_refused = !take;
      check(lane_alloc_ack === take, $sformatf(
            "model: lane request %s, expected %s", answer(lane_alloc_ack), answer(take)));
      if (take) begin
        allocs++;
        avail--;
        model_open[lane_alloc_line] = 1'b1;
        model_entry_line[lane_alloc_id] = lane_alloc_line;
        if (model_kept && lane_alloc_line == model_kept_line) begin
          ends = 1'b1;
          consumed = 1'b1;
        end
      end
    end
    if ((uc_valid && uc_ready) || (ucl_valid && ucl_ready)) begin
      allocs++;
      avail--;
    end
    if (probe_valid && !model_open.exists(probe_line)) begin
      if (model_kept && probe_line != model_kept_line) take = avail >= 2;
      else take = avail >= 1;
      if (take) begin
        allocs++;
        avail--;
        model_open[probe_line] = 1'b1;
        if (model_kept && probe_line == model_kept_line) begin
          ends = 1'b1;
          consumed = 1'b1;
        end else if (model_kept) held_allocs++;
      end
    end

    // Take the load misses of pipe 0, then pipe 1
    refused = 2'b00;
    for (int p = 0; p < 2; p++) begin
      if (!miss_valid[p]) continue;
      line = miss_line[p*LW+:LW];
      if (model_open.exists(line)) begin
        take = 1'b1;
        if (model_kept && line == model_kept_line) begin
          ends = 1'b1;
          consumed = 1'b1;
        end
      end else begin
        if (allocs >= 2) take = 1'b0;
        else if (model_kept && !consumed && line != model_kept_line)
          take = avail >= 2 && held_allocs == 0;
        else take = avail >= 1;
        if (take) begin
          allocs++;
          avail--;
          model_open[line] = 1'b1;
          model_entry_line[miss_id[p*IW+:IW]] = line;
          if (model_kept && line == model_kept_line) begin
            ends = 1'b1;
            consumed = 1'b1;
          end else if (model_kept && !consumed) held_allocs++;
        end
      end
      check(miss_ack[p] === take, $sformatf(
            "model: pipe %0d load LQ %0d %s, expected %s", p, miss_lq_idx[p*QW+:QW],
            answer(miss_ack[p]), answer(take)));
      refused[p] = !take;
    end

    // Count a free cycle and end the entry at the limit
    if (model_kept && free >= 1) begin
      model_count++;
      if (model_count >= KEEP_LIMIT) ends = 1'b1;
    end

    // Give the entry to a refused lane ahead of any load
    // A lane takes the entry from a load holder but never from another lane.
    kept_next = 2'b00;
    taken = 1'b0;
    if (lane_refused &&
        (!model_kept || ends || !model_kept_lane || lane_alloc_line == model_kept_line)) begin
      taken = 1'b1;
      model_kept_lane = 1'b1;
      model_kept_line = lane_alloc_line;
      model_count = 0;
    end
    if (model_kept && !ends && model_kept_lane) taken = 1'b1;

    // Give the entry to the oldest refused load that may take it
    order[0] = 0;
    order[1] = 1;
    if (refused == 2'b11 && model_age(miss_lq_idx[QW+:QW]) < model_age(miss_lq_idx[0+:QW])) begin
      order[0] = 1;
      order[1] = 0;
    end
    foreach (order[k]) begin
      int p;
      p = order[k];
      if (!refused[p] || taken) continue;
      line = miss_line[p*LW+:LW];
      lq = miss_lq_idx[p*QW+:QW];
      if (!model_kept || ends ||
          (lq == model_kept_lq && line == model_kept_line) ||
          model_age(lq) < model_age(model_kept_lq)) begin
        taken = 1'b1;
        kept_next[p] = 1'b1;
        model_kept_lane = 1'b0;
        model_kept_line = line;
        model_kept_lq = lq;
        model_count = 0;
      end
    end
    model_kept = taken || (model_kept && !ends);

    // Free the entry of a wake after its cycle
    if (wake_valid) begin
      model_busy--;
      model_open.delete(model_entry_line[wake_mshr]);
    end
    model_busy += allocs;
    model_kept_out = kept_next;
  endtask

  // Requests sent and the outcome each entry must wake with
  bit sent[N];
  bit expect_error[N];
  bit woken[N];
  bit woken_error[N];
  bit requested[logic [LW-1:0]];
  int cycle;

  // Record requests and check every wake against the last response
  task automatic monitor();
    if (creq_valid) begin
      sent[creq_id[IW-1:0]] = 1'b1;
      requested[creq_addr[47:6]] = 1'b1;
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
    miss_lq_idx = '0;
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
    uc_valid = 1'b0;
    uc_addr = '0;
    ucl_valid = 1'b0;
    ucl_addr = '0;
  endtask

  // Advance one cycle and leave the inputs idle
  task automatic step();
    #1;
    monitor();
    model_cycle();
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
    requested.delete();
    model_reset();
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

  // Kept-entry cases
  logic [IW-1:0] last_id;

  // Name an answer
  function automatic string answer(logic taken);
    return taken ? "taken" : "refused";
  endfunction

  // Name the line of a load by its LQ index
  function automatic logic [LW-1:0] load_line(int lq);
    return LINE_LOAD + LW'(lq);
  endfunction

  // Start a case from reset with a cap and a commit point
  task automatic start_case(string name, int cap, int commit);
    case_name = name;
    $display("[%0d] case %s: cap %0d, LQ commit %0d", cycle, name, cap, commit);
    mshr_cap = (IW + 1)'(cap);
    lq_commit_idx = QW'(commit);
    reset(2);
  endtask

  // Check the free level in the current cycle
  task automatic expect_free(logic level, string what);
    #1;
    $display("[%0d] m_wake_mshr_free %0d (%s)", cycle, mshr_free, what);
    check(mshr_free === level, $sformatf("free %0d, expected %0d (%s)", mshr_free, level, what));
  endtask

  // Check which pipe's refused load kept the entry in the cycle before
  task automatic expect_kept(logic [1:0] kept, string what);
    #1;
    $display("[%0d] miss_kept %b (%s)", cycle, miss_kept, what);
    check(miss_kept === kept, $sformatf("miss_kept %b, expected %b (%s)", miss_kept, kept, what));
  endtask

  // Present load misses on both pipes for one cycle
  task automatic misses(logic [1:0] valid, logic [LW-1:0] line0, int lq0, logic [LW-1:0] line1,
                        int lq1, output logic [1:0] ack, output logic [2*IW-1:0] id);
    miss_valid  = valid;
    miss_line   = {line1, line0};
    miss_lq_idx = {QW'(lq1), QW'(lq0)};
    #1;
    ack = miss_ack & valid;
    id  = miss_id;
    for (int p = 0; p < 2; p++) begin
      string result;
      if (!valid[p]) continue;
      result = ack[p] ? $sformatf("MSHR %0d", id[p*IW+:IW]) :
          $sformatf("refused, free %0d", mshr_free);
      $display("[%0d] pipe %0d load LQ %0d line %h: %s", cycle, p, miss_lq_idx[p*QW+:QW],
               miss_line[p*LW+:LW], result);
    end
    step();
  endtask

  // Present one load miss on pipe 0 and check its answer
  task automatic load(logic [LW-1:0] line, int lq, logic take, string what);
    logic [1:0] ack;
    logic [2*IW-1:0] id;
    misses(2'b01, line, lq, '0, 0, ack, id);
    last_id = id[IW-1:0];
    check(ack[0] == take, $sformatf(
          "load LQ %0d %s, expected %s (%s)", lq, answer(ack[0]), answer(take), what));
  endtask

  // Fill the entries under the cap with loads that stay busy
  task automatic fill_entries(int count);
    for (int k = 0; k < count; k++) load(LINE_FILLER + LW'(k), 200 + k, 1'b1, "filler");
  endtask

  // Raise the cap and check the level in the next cycle
  task automatic free_entries(int count, logic level, string what);
    mshr_cap = mshr_cap + (IW + 1)'(count);
    $display("[%0d] cap raised to %0d", cycle, mshr_cap);
    step();
    expect_free(level, what);
  endtask

  // Offer a drain lane request, with an optional pipe 0 load, for one cycle
  task automatic lane_try(logic [LW-1:0] line, logic take, string what);
    logic ack;
    lane_alloc_valid = 1'b1;
    lane_alloc_line  = line;
    #1;
    ack = lane_alloc_ack;
    $display("[%0d] lane request line %h: %s", cycle, line, ack ? "taken" : "refused");
    check(ack == take, $sformatf(
          "lane request %s, expected %s (%s)", answer(ack), answer(take), what));
    step();
  endtask

  // Offer a store-probe hint for one cycle and see whether its line is requested
  task automatic probe_try(logic [LW-1:0] line, logic take, string what);
    logic hit;
    probe_valid = 1'b1;
    probe_line  = line;
    step();
    lookup_valid = 3'b001;
    lookup_line  = {{(2 * LW) {1'b0}}, line};
    #1;
    hit = lookup_hit[0];
    lookup_valid = 3'b000;
    repeat (SETTLE) step();
    $display("[%0d] probe hint line %h: lookup hit %0d, requested %0d", cycle, line, hit,
             requested.exists(line));
    check(hit == take && requested.exists(line) == take, $sformatf(
          "probe hint %s, expected %s (%s)", answer(hit), answer(take), what));
  endtask

  // Offer an uncached store or load until it is taken
  task automatic uncached_take(logic load_kind, logic [LW-1:0] line);
    int waited;
    waited = 0;
    forever begin
      if (load_kind) begin
        ucl_valid = 1'b1;
        ucl_addr  = {line, 6'h0};
      end else begin
        uc_valid = 1'b1;
        uc_addr  = {line, 6'h0};
      end
      #1;
      if (load_kind ? ucl_ready : uc_ready) break;
      if (++waited > SETTLE) break;
      step();
    end
    $display("[%0d] uncached %s line %h: %s after %0d cycles", cycle, load_kind ? "load" : "store",
             line, (load_kind ? ucl_ready : uc_ready) ? "taken" : "not taken", waited);
    check(load_kind ? ucl_ready : uc_ready, $sformatf(
          "uncached %s not taken with an entry free", load_kind ? "load" : "store"));
    step();
  endtask

  // Fill the entries and let load 40 take the kept entry
  task automatic hold_for_40(int cap);
    fill_entries(cap);
    expect_free(1'b0, "entries full");
    load(load_line(40), 40, 1'b0, "holder refused");
    expect_kept(2'b01, "load 40 holds the entry");
  endtask

  // Count free cycles, present a load in the marked ones, expect the end
  // A free cycle is one in which the cap leaves an entry to allocate, whatever
  // the level says, because the level stays low while only the kept entry is free.
  task automatic count_to_expiry(int counted, logic [KEEP_LIMIT:0] probe_at,
                                 logic [LW-1:0] line = load_line(50), int lq = 50);
    int waited;
    waited = 0;
    while (counted <= KEEP_LIMIT) begin
      #1;
      if (++waited > TIMEOUT) begin
        check(1'b0, "entry never free");
        return;
      end
      if (model_free() >= 1) begin
        counted++;
        if (counted > KEEP_LIMIT || probe_at[counted])
          $display("[%0d] free cycle %0d of the kept entry", cycle, counted);
        if (counted == KEEP_LIMIT + 1)
          load(line, lq, 1'b1, $sformatf("free cycle %0d, after the limit", counted));
        else if (probe_at[counted])
          load(line, lq, 1'b0, $sformatf("free cycle %0d of the limit", counted));
        else step();
      end else step();
    end
  endtask

  // Give the kept entry to its holder after a younger load on another line
  task automatic case_kept_entry();
    start_case("kept entry", 2, 30);
    hold_for_40(2);
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(50), 50, 1'b0, "younger load on another line, one entry free");
    expect_kept(2'b00, "younger load does not hold");
    expect_free(1'b0, "only the kept entry free");
    load(load_line(40), 40, 1'b1, "holder");
    expect_kept(2'b00, "holder allocated");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b1, "entry free, none kept");
    load(load_line(50), 50, 1'b1, "younger load after the holder");
  endtask

  // Keep the entry freed by a fill with every MSHR busy
  task automatic case_kept_entry_all();
    logic [1:0] ack;
    logic [2*IW-1:0] id;
    logic [IW-1:0] first;
    start_case("kept entry of 32", 0, 30);
    for (int k = 0; k < N; k += 2) begin
      misses(2'b11, LINE_FILLER + LW'(k), 100 + k, LINE_FILLER + LW'(k + 1), 101 + k, ack, id);
      check(ack == 2'b11, "filler pair not taken");
      allocated(id[IW-1:0]);
      allocated(id[2*IW-1:IW]);
      if (k == 0) first = id[IW-1:0];
    end
    expect_free(1'b0, "32 entries busy");
    load(load_line(40), 40, 1'b0, "holder refused");
    expect_kept(2'b01, "load 40 holds the entry");
    complete(first);
    check(model_free() == 1, "model: no entry free after a fill");
    expect_free(1'b0, "only the kept entry free");
    load(load_line(50), 50, 1'b0, "younger load on another line, one entry free");
    load(load_line(40), 40, 1'b1, "holder");
    expect_free(1'b0, "32 entries busy");
  endtask

  // Let a younger load in with two entries free and keep one for the holder
  task automatic case_two_free();
    start_case("two free", 2, 30);
    hold_for_40(2);
    free_entries(2, 1'b1, "two entries free, one kept");
    load(load_line(50), 50, 1'b1, "younger load, two entries free");
    expect_free(1'b0, "only the kept entry free");
    load(load_line(60), 60, 1'b0, "younger load, one entry free");
    load(load_line(40), 40, 1'b1, "holder");
    expect_free(1'b0, "entries full");
  endtask

  // Replace the holder by an older refused load but not by a younger one
  task automatic case_older_holder();
    start_case("older holder", 2, 30);
    hold_for_40(2);
    load(load_line(35), 35, 1'b0, "older load refused");
    expect_kept(2'b01, "load 35 takes the entry over");
    load(load_line(45), 45, 1'b0, "younger load refused");
    expect_kept(2'b00, "load 45 does not hold");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(40), 40, 1'b0, "replaced holder");
    load(load_line(45), 45, 1'b0, "younger load");
    load(load_line(35), 35, 1'b1, "older holder");
    load(load_line(40), 40, 1'b0, "load 40 refused again");
    expect_kept(2'b01, "load 40 holds again, none kept before");
    load(load_line(45), 45, 1'b0, "load 45 refused again");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(45), 45, 1'b0, "younger load");
    load(load_line(40), 40, 1'b1, "new holder");
  endtask

  // Compare ages across the wrap of the LQ index
  task automatic case_wrap(bit wrapped_first);
    start_case(wrapped_first ? "wrap, 3 first" : "wrap, 252 first", 2, 250);
    fill_entries(2);
    if (wrapped_first) begin
      load(load_line(3), 3, 1'b0, "load 3 refused");
      expect_kept(2'b01, "load 3 holds, none kept before");
      load(load_line(252), 252, 1'b0, "load 252 refused");
      expect_kept(2'b01, "load 252 takes the entry over");
    end else begin
      load(load_line(252), 252, 1'b0, "load 252 refused");
      expect_kept(2'b01, "load 252 holds, none kept before");
      load(load_line(3), 3, 1'b0, "load 3 refused");
      expect_kept(2'b00, "load 3 is younger");
    end
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(3), 3, 1'b0, "load 3, younger across the wrap");
    load(load_line(252), 252, 1'b1, "load 252, older across the wrap");
  endtask

  // Follow a moving commit point in the age compare
  task automatic case_commit_moves();
    start_case("moving commit", 2, 30);
    hold_for_40(2);
    for (int commit = 31; commit <= 38; commit++) begin
      lq_commit_idx = QW'(commit);
      if (commit == 35) begin
        load(load_line(45), 45, 1'b0, "younger load while the commit moves");
        expect_kept(2'b00, "load 45 is younger than 40");
      end else step();
    end

    // Pass the holder's index, which puts it last in age
    lq_commit_idx = QW'(50);
    repeat (2) step();
    load(load_line(60), 60, 1'b0, "load 60, older than 40 behind the commit");
    expect_kept(2'b01, "load 60 takes the entry over");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(40), 40, 1'b0, "load 40 on another line than the holder");
    expect_kept(2'b00, "load 40 is now the youngest");
    load(load_line(60), 60, 1'b1, "holder 60");
    expect_free(1'b0, "entries full");
  endtask

  // End the kept entry by a younger load on its line
  task automatic case_end_by_line();
    start_case("end by a load on the line", 2, 30);
    hold_for_40(2);
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(40), 60, 1'b1, "younger load on the kept line");
    expect_kept(2'b00, "line allocated");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b1, "entry free, none kept");
    load(load_line(50), 50, 1'b1, "younger load on another line after the end");
  endtask

  // Merge the holder into the entry of its line
  // A load in S3 meets the entry of its line only when it was allocated in the
  // cycle before or in the same cycle, because the S2 match sends any later
  // load to the fill.
  task automatic case_merge(bit same_cycle);
    logic [1:0] ack;
    logic [2*IW-1:0] id;
    logic [IW-1:0] line_id;
    start_case(same_cycle ? "holder merges in the same cycle" : "holder merges a cycle later", 2,
               30);
    hold_for_40(2);
    free_entries(1, 1'b0, "only the kept entry free");
    if (same_cycle) begin
      misses(2'b11, load_line(40), 60, load_line(40), 40, ack, id);
      check(ack == 2'b11, $sformatf("pair on the kept line answered %b, expected 11", ack));
      line_id = id[IW-1:0];
      check(id[2*IW-1:IW] == line_id, $sformatf(
            "holder in MSHR %0d, expected %0d", id[2*IW-1:IW], line_id));
    end else begin
      load(load_line(40), 60, 1'b1, "younger load on the kept line");
      line_id = last_id;
      load(load_line(40), 40, 1'b1, "holder merges");
      check(last_id == line_id, $sformatf("holder in MSHR %0d, expected %0d", last_id, line_id));
    end
    expect_kept(2'b00, "holder merged");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b1, "entry free, none kept");
    load(load_line(50), 50, 1'b1, "younger load on another line after the merge");
  endtask

  // End the kept entry by a drain lane on its line
  task automatic case_end_by_lane();
    start_case("end by a lane on the line", 2, 30);
    hold_for_40(2);
    free_entries(1, 1'b0, "only the kept entry free");
    lane_try(load_line(40), 1'b1, "lane on the kept line");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b1, "entry free, none kept");
    load(load_line(50), 50, 1'b1, "younger load on another line after the end");
  endtask

  // Give the entry that a lane ends to a load refused in the same cycle
  task automatic case_end_by_lane_refused();
    start_case("load refused as a lane ends the entry", 2, 30);
    hold_for_40(2);
    free_entries(1, 1'b0, "only the kept entry free");
    miss_valid = 2'b01;
    miss_line = {{LW{1'b0}}, load_line(50)};
    miss_lq_idx = {QW'(0), QW'(50)};
    lane_try(load_line(40), 1'b1, "lane on the kept line beside load 50");
    expect_kept(2'b01, "load 50 refused as the entry ends");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(55), 55, 1'b0, "younger load on another line");
    load(load_line(50), 50, 1'b1, "holder 50");
  endtask

  // End the kept entry after the limit of free cycles
  // The quiet form sees the level rise at the end. In the stream form the load
  // refused in the last counted cycle takes the entry as it ends.
  task automatic case_expiry(bit stream);
    logic [KEEP_LIMIT:0] probe_at;
    start_case(stream ? "expiry under a stream" : "expiry", 2, 30);
    hold_for_40(2);
    mshr_cap = mshr_cap + 1'b1;
    probe_at = '0;
    probe_at[KEEP_LIMIT-1] = 1'b1;
    if (stream) probe_at[KEEP_LIMIT:1] = '1;
    count_to_expiry(0, probe_at);
    load(load_line(40), 40, 1'b0, "holder after the end, entries full");
    expect_kept(2'b01, "load 40 holds again, none kept before");
  endtask

  // Count only the cycles with an entry free
  task automatic case_expiry_gap();
    logic [KEEP_LIMIT:0] probe_at;
    int counted;
    start_case("expiry over a full gap", 2, 30);
    hold_for_40(2);
    mshr_cap = mshr_cap + 1'b1;
    counted  = 0;
    while (counted < 8) begin
      #1;
      if (model_free() >= 1) counted++;
      step();
    end
    mshr_cap = mshr_cap - 1'b1;
    #1;
    if (model_free() >= 1) counted++;
    step();
    for (int k = 0; k < 5; k++) begin
      expect_free(1'b0, "cap lowered");
      step();
    end
    mshr_cap = mshr_cap + 1'b1;
    probe_at = '0;
    probe_at[KEEP_LIMIT-1] = 1'b1;
    probe_at[11] = 1'b1;
    count_to_expiry(counted, probe_at);
  endtask

  // Start the count again by a new refusal of the holder
  task automatic case_restart();
    logic [KEEP_LIMIT:0] probe_at;
    int counted;
    start_case("count restart", 2, 30);
    hold_for_40(2);
    mshr_cap = mshr_cap + 1'b1;
    counted  = 0;
    while (counted < 10) begin
      #1;
      if (model_free() >= 1) counted++;
      step();
    end
    lane_try(LINE_STORE, 1'b1, "lane takes the last entry after 10 free cycles");
    expect_free(1'b0, "entries full");
    load(load_line(40), 40, 1'b0, "holder refused again");
    expect_kept(2'b01, "holder refused again");
    mshr_cap = mshr_cap + 1'b1;
    probe_at = '0;
    probe_at[KEEP_LIMIT-1] = 1'b1;
    probe_at[7:5] = '1;
    count_to_expiry(0, probe_at);
  endtask

  // Keep the count for the holder's LQ index on another line
  // Load 40 on another line has the holder's age, so it neither takes the
  // entry over nor starts the count again. In the last counted cycle it takes
  // the entry as it ends, and allocates in the next.
  task automatic case_index_other_line();
    logic [KEEP_LIMIT:0] probe_at;
    start_case("holder's index on another line", 2, 30);
    hold_for_40(2);
    load(load_line(99), 40, 1'b0, "LQ 40 on another line, entries full");
    expect_kept(2'b00, "same index on another line does not hold");
    mshr_cap = mshr_cap + 1'b1;
    probe_at = '0;
    probe_at[5] = 1'b1;
    probe_at[KEEP_LIMIT] = 1'b1;
    count_to_expiry(0, probe_at, load_line(99), 40);
    expect_kept(2'b00, "LQ 40 on the new line allocated");
    expect_free(1'b0, "entries full");
  endtask

  // Give the entry to a drain lane or an uncached request
  task automatic case_not_held(int kind);
    string name;
    name = kind == 0 ? "lane" : kind == 1 ? "uncached store" : "uncached load";
    start_case({name, " not held"}, 2, 30);
    hold_for_40(2);
    free_entries(1, 1'b0, "only the kept entry free");
    if (kind == 0) lane_try(LINE_STORE, 1'b1, "lane with one entry free");
    else uncached_take(kind == 2, LINE_UNCACHED);
    expect_free(1'b0, "entries full");
    load(load_line(40), 40, 1'b0, "holder refused, entries full");
    expect_kept(2'b01, "holder refused again");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(40), 40, 1'b1, "holder");
  endtask

  // Hold back a store-probe hint with one entry free and take it with two
  task automatic case_probe();
    start_case("probe hint", 2, 30);
    hold_for_40(2);
    free_entries(1, 1'b0, "only the kept entry free");
    probe_try(LINE_PROBE, 1'b0, "one entry free");
    expect_free(1'b0, "only the kept entry free");
    free_entries(1, 1'b1, "two entries free, one kept");
    probe_try(LINE_PROBE, 1'b1, "two entries free");
    expect_free(1'b0, "only the kept entry free");
    load(load_line(40), 40, 1'b1, "holder");
    expect_free(1'b0, "entries full");
  endtask

  // Refuse the second of two misses on other lines with two entries free
  task automatic case_pair_two_free();
    logic [1:0] ack;
    logic [2*IW-1:0] id;
    start_case("pair, two free", 2, 30);
    hold_for_40(2);
    free_entries(2, 1'b1, "two entries free, one kept");
    misses(2'b11, load_line(50), 50, load_line(55), 55, ack, id);
    check(ack == 2'b01, $sformatf("pair answered %b, expected 01", ack));
    expect_kept(2'b00, "load 55 is younger");
    load(load_line(40), 40, 1'b1, "holder");
    expect_free(1'b0, "entries full");
  endtask

  // Allocate a load on the kept line and one on another line with two free
  task automatic case_pair_kept_line(bit kept_first);
    logic [1:0] ack;
    logic [2*IW-1:0] id;
    start_case(kept_first ? "pair, kept line first" : "pair, kept line second", 2, 30);
    hold_for_40(2);
    free_entries(2, 1'b1, "two entries free, one kept");
    if (kept_first) misses(2'b11, load_line(40), 40, load_line(50), 50, ack, id);
    else misses(2'b11, load_line(50), 50, load_line(40), 40, ack, id);
    check(ack == 2'b11, $sformatf("pair answered %b, expected 11", ack));
    check(id[IW-1:0] != id[2*IW-1:IW], $sformatf("pair shares MSHR %0d", id[IW-1:0]));
    expect_kept(2'b00, "both allocated");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b1, "entry free, none kept");
    load(load_line(55), 55, 1'b1, "younger load after the pair");
  endtask

  // Refuse both pipes in one cycle and give the kept entry to the older load
  task automatic case_pair_refused(int lq0, int lq1, bit held);
    logic [1:0] ack;
    logic [2*IW-1:0] id;
    int older;
    int younger;
    string name;
    older = lq0 < lq1 ? lq0 : lq1;
    younger = lq0 < lq1 ? lq1 : lq0;
    name = $sformatf("pair refused, LQ %0d and %0d%s", lq0, lq1, held ? " over 40" : "");
    start_case(name, 2, 30);
    fill_entries(2);
    if (held) begin
      load(load_line(40), 40, 1'b0, "holder refused");
      expect_kept(2'b01, "load 40 holds the entry");
    end
    misses(2'b11, load_line(lq0), lq0, load_line(lq1), lq1, ack, id);
    check(ack == 2'b00, $sformatf("pair answered %b, expected 00", ack));
    expect_kept(lq0 < lq1 ? 2'b01 : 2'b10, "older of the pair holds");
    free_entries(1, 1'b0, "only the kept entry free");
    if (held) load(load_line(40), 40, 1'b0, "replaced holder");
    load(load_line(younger), younger, 1'b0, "younger of the pair");
    load(load_line(older), older, 1'b1, "older of the pair");
  endtask

  // Clear a kept entry by reset
  task automatic case_reset();
    start_case("reset", 2, 30);
    hold_for_40(2);
    mshr_cap = 1;
    reset(2);
    expect_kept(2'b00, "after reset");
    step();
    expect_free(1'b1, "one entry under the cap after reset");
    load(load_line(50), 50, 1'b1, "younger load after reset");
    expect_free(1'b0, "entries full");
  endtask

  // Fill the entries and let a refused lane take the kept entry
  task automatic lane_holds(int cap, logic [LW-1:0] line);
    fill_entries(cap);
    expect_free(1'b0, "entries full");
    lane_try(line, 1'b0, "lane refused, entries full");
    expect_kept(2'b00, "lane holds, no load kept");
  endtask

  // Keep the entry a fill frees for a refused lane against a load in that cycle
  task automatic case_lane_fill();
    logic [1:0] ack;
    logic [2*IW-1:0] id;
    logic [IW-1:0] first;
    start_case("lane holds the entry of a fill", 0, 30);
    for (int k = 0; k < N; k += 2) begin
      misses(2'b11, LINE_FILLER + LW'(k), 100 + k, LINE_FILLER + LW'(k + 1), 101 + k, ack, id);
      check(ack == 2'b11, "filler pair not taken");
      allocated(id[IW-1:0]);
      allocated(id[2*IW-1:IW]);
      if (k == 0) first = id[IW-1:0];
    end
    expect_free(1'b0, "32 entries busy");
    lane_try(LINE_LANE, 1'b0, "lane refused, 32 entries busy");
    expect_kept(2'b00, "lane holds, no load kept");
    complete(first);
    check(model_free() == 1, "model: no entry free after a fill");
    expect_free(1'b0, "only the kept entry free");
    load(load_line(50), 50, 1'b0, "load on another line in the free cycle");
    expect_kept(2'b00, "lane holds");
    step();
    lane_try(LINE_LANE, 1'b1, "lane two cycles after the free cycle");
    expect_free(1'b0, "32 entries busy");
  endtask

  // Let a refused lane take the entry from a load holder
  task automatic case_lane_over_load();
    start_case("lane takes the entry from a load", 2, 30);
    hold_for_40(2);
    lane_try(LINE_LANE, 1'b0, "lane refused while load 40 holds");
    expect_kept(2'b00, "lane holds");
    load(load_line(40), 40, 1'b0, "former holder refused");
    expect_kept(2'b00, "former holder does not hold");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(40), 40, 1'b0, "former holder, one entry free");
    expect_kept(2'b00, "lane holds");
    lane_try(LINE_LANE, 1'b1, "lane holder");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b1, "entry free, none kept");
    load(load_line(40), 40, 1'b1, "load 40 after the lane");
  endtask

  // Keep the entry of a lane from an older load and from the hint
  task automatic case_lane_older_load();
    start_case("lane holder and an older load", 2, 30);
    lane_holds(2, LINE_LANE);
    load(load_line(35), 35, 1'b0, "older load refused");
    expect_kept(2'b00, "load 35 does not take the entry over");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(35), 35, 1'b0, "load 35, one entry free");
    expect_kept(2'b00, "lane holds");
    probe_try(LINE_PROBE, 1'b0, "one entry free, lane holds");
    lane_try(LINE_LANE, 1'b1, "lane holder");
    expect_free(1'b0, "entries full");
  endtask

  // End a lane's entry after the limit and let a load take it
  task automatic case_lane_expiry();
    logic [KEEP_LIMIT:0] probe_at;
    start_case("lane holder expiry", 2, 30);
    lane_holds(2, LINE_LANE);
    mshr_cap = mshr_cap + 1'b1;
    probe_at = '0;
    probe_at[5] = 1'b1;
    probe_at[KEEP_LIMIT-1] = 1'b1;
    count_to_expiry(0, probe_at);
    expect_free(1'b0, "entries full");
  endtask

  // Start a lane's count again by its new refusal
  task automatic case_lane_restart();
    logic [KEEP_LIMIT:0] probe_at;
    int counted;
    start_case("lane holder count restart", 2, 30);
    lane_holds(2, LINE_LANE);
    mshr_cap = mshr_cap + 1'b1;
    counted  = 0;
    while (counted < 10) begin
      #1;
      if (model_free() >= 1) counted++;
      step();
    end
    uncached_take(1'b0, LINE_UNCACHED);
    expect_free(1'b0, "entries full");
    lane_try(LINE_LANE, 1'b0, "lane holder refused again");
    mshr_cap = mshr_cap + 1'b1;
    probe_at = '0;
    probe_at[KEEP_LIMIT-1] = 1'b1;
    probe_at[7:5] = '1;
    count_to_expiry(0, probe_at);
  endtask

  // Keep the first lane's entry from a second lane
  task automatic case_second_lane();
    start_case("second lane", 2, 30);
    lane_holds(2, LINE_LANE);
    lane_try(LINE_STORE, 1'b0, "second lane refused");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(50), 50, 1'b0, "load, one entry free");
    lane_try(LINE_LANE, 1'b1, "first lane");
    expect_free(1'b0, "entries full");
    lane_try(LINE_STORE, 1'b0, "second lane refused after the first allocated");
    free_entries(1, 1'b0, "only the kept entry free");
    load(load_line(50), 50, 1'b0, "load, one entry free");
    lane_try(LINE_STORE, 1'b1, "second lane");
    expect_free(1'b0, "entries full");
    free_entries(1, 1'b1, "entry free, none kept");
    load(load_line(50), 50, 1'b1, "load after both lanes");
  endtask

  // Run the kept-entry cases
  task automatic keep_cases();
    model_on = 1'b1;
    case_kept_entry();
    case_kept_entry_all();
    case_two_free();
    case_older_holder();
    case_wrap(1'b1);
    case_wrap(1'b0);
    case_commit_moves();
    case_end_by_line();
    case_merge(1'b0);
    case_merge(1'b1);
    case_end_by_lane();
    case_end_by_lane_refused();
    case_expiry(1'b0);
    case_expiry(1'b1);
    case_expiry_gap();
    case_restart();
    case_index_other_line();
    case_not_held(0);
    case_not_held(1);
    case_not_held(2);
    case_probe();
    case_pair_two_free();
    case_pair_kept_line(1'b1);
    case_pair_kept_line(1'b0);
    case_pair_refused(45, 42, 1'b0);
    case_pair_refused(42, 45, 1'b0);
    case_pair_refused(45, 35, 1'b1);
    case_reset();
    case_lane_fill();
    case_lane_over_load();
    case_lane_older_load();
    case_lane_expiry();
    case_lane_restart();
    case_second_lane();
    repeat (4) step();
    $display("[%0d] kept-entry cases done, %0d errors", cycle, errors);
    if (errors != 0) $fatal(1, "%0d kept-entry checks failed", errors);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    model_on = 1'b0;
    model_reset();
    reset(4);
    $display("[%0d] reset", cycle);
    if ($test$plusargs("keep")) begin
      keep_cases();
    end else begin
      case_name = "error wake";
      case_probe_behind_wake();
      case_two_loads_behind_wake();
      case_probe_at_wake();
      case_record_kept();
      case_reset_pending();
      case_miss_after_error();
      repeat (4) step();
      $display("[%0d] six cases done, %0d level or kept errors", cycle, errors);
      if (errors != 0) $fatal(1, "%0d level or kept checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a hung case
  initial begin
    #200000;
    $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
