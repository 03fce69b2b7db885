// Way-disable flush walker testbench

`include "bsk_defines.vh"

module tb_bsk_l1_flush;

  localparam int WAYS = 8;
  localparam int SETS = 64;
  localparam int CYCLES = 60000;
  localparam int QUIET_LIMIT = 4 * SETS * WAYS * 4;

  logic clk;
  logic rst_n;
  logic [WAYS-1:0] way_en;
  wire fl_valid;
  logic fl_ready;
  wire [5:0] fl_set;
  wire [2:0] fl_way;
  logic fl_done;
  wire busy;

  bsk_l1_flush u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .mode_way_en    (way_en),
      .m_fl_valid     (fl_valid),
      .m_fl_ready     (fl_ready),
      .m_fl_set       (fl_set),
      .m_fl_way       (fl_way),
      .s_fl_done_valid(fl_done),
      .busy           (busy)
  );

  // Stand-in for the L1 control pipe
  // Lines fill into enabled ways only. A taken request evicts its line and
  // finishes after a random delay, in order.
  bit line_valid[SETS][WAYS];
  int done_due[$];
  int ready_permille;
  int cycle;
  int stat_requests;
  int stat_evictions;
  int stat_walks;
  int stat_aborts;
  int quiet_cycles;
  bit pending_valid;
  logic [5:0] pending_set;
  logic [2:0] pending_way;
  logic [WAYS-1:0] way_en_last;
  logic [WAYS-1:0] way_en_next;

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  // Check the port and serve the stand-in for one cycle
  task automatic step();
    int due;
    #1;
    way_en = way_en_next;
    fl_ready = ($urandom_range(999) < ready_permille);
    fl_done  = (done_due.size() != 0 && done_due[0] <= cycle);
    #1;

    // A request stays on the port with a stable payload until taken
    if (pending_valid) begin
      if (!fl_valid) fail("request withdrawn before it was taken");
      if (fl_set !== pending_set || fl_way !== pending_way) fail("request payload changed");
    end

    // Busy from the cycle a way is disabled
    if ((way_en_last & ~way_en) != 0 && !busy) fail("FLUSH_BUSY low in the cycle a way turns off");
    if (fl_valid && !busy) fail("request without busy");
    if (done_due.size() != 0 && !busy) fail("busy low with requests unfinished");

    if (fl_valid && fl_ready) begin
      if (line_valid[fl_set][fl_way]) stat_evictions++;
      line_valid[fl_set][fl_way] = 0;
      due = cycle + $urandom_range(1, 12);
      if (done_due.size() != 0 && done_due[$] > due) due = done_due[$];
      done_due.push_back(due);
      stat_requests++;
    end
    if (fl_done) void'(done_due.pop_front());
    pending_valid = fl_valid && !fl_ready;
    pending_set = fl_set;
    pending_way = fl_way;
    way_en_last = way_en;

    // Fill random lines into enabled ways
    repeat (2) begin
      int set;
      int way;
      set = $urandom_range(SETS - 1);
      way = $urandom_range(WAYS - 1);
      if (way_en[way]) line_valid[set][way] = 1;
    end

    // Once idle, no disabled way holds a line
    if (!busy) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (!way_en[way] && line_valid[set][way]) begin
            fail($sformatf("set %0d way %0d still valid after the flush", set, way));
          end
        end
      end
      quiet_cycles = 0;
    end else begin
      quiet_cycles++;
      if (quiet_cycles > QUIET_LIMIT) fail("flush did not finish");
    end

    @(posedge clk);
    cycle++;
  endtask

  // Change the enabled ways as a mode change does, in the next step
  task automatic set_ways(logic [WAYS-1:0] ways);
    if (ways == 0) ways = '1;
    way_en_next = ways;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic run_until_idle();
    do step(); while (busy);
  endtask

  // Watch the walk order
  logic [2:0] walk_way;
  int walk_next_set;
  bit walking;
  always @(posedge clk) begin
    if (rst_n && fl_valid && fl_ready) begin
      if (walking && fl_way == walk_way && int'(fl_set) == walk_next_set) begin
        walk_next_set++;
      end else if (fl_set == 0) begin
        if (walking && walk_next_set != SETS) stat_aborts++;
        walking = 1;
        walk_way = fl_way;
        walk_next_set = 1;
        stat_walks++;
      end else begin
        $fatal(1, "cycle %0d: request set %0d way %0d out of walk order", cycle, fl_set, fl_way);
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($urandom(32'd4051));
    $display("tb_bsk_l1_flush: %0d cycles", CYCLES);
    cycle = 0;
    rst_n = 1'b0;
    way_en = '1;
    way_en_next = '1;
    way_en_last = '1;
    fl_ready = 1'b0;
    fl_done = 1'b0;
    ready_permille = 700;
    repeat (3) @(posedge clk);
    #1;
    if (fl_valid || busy) fail("walker active in reset");
    rst_n = 1'b1;

    // Fill the cache
    run(2000);

    $display("cycle %0d: disable one way", cycle);
    set_ways(8'hEF);
    run_until_idle();

    $display("cycle %0d: disable three more ways at once", cycle);
    set_ways(8'h0E);
    run_until_idle();

    $display("cycle %0d: enable every way again and refill", cycle);
    set_ways(8'hFF);
    run(3000);

    $display("cycle %0d: enable a way during its walk", cycle);
    set_ways(8'h7F);
    run(40);
    set_ways(8'hFF);
    run_until_idle();

    $display("cycle %0d: enable and disable a way during its walk", cycle);
    run(1000);
    set_ways(8'hFE);
    run(50);
    set_ways(8'hFF);
    run(3);
    set_ways(8'hFE);
    run_until_idle();

    $display("cycle %0d: disable more ways during a walk", cycle);
    set_ways(8'hFF);
    run(2000);
    set_ways(8'hF7);
    run(30);
    set_ways(8'h33);
    run_until_idle();

    $display("cycle %0d: write all zero, stored as every way", cycle);
    set_ways(8'h00);
    run(20);
    if (busy) fail("busy after a write that enables every way");

    // Random changes, sometimes during a walk
    $display("cycle %0d: random changes", cycle);
    while (cycle < CYCLES) begin
      ready_permille = $urandom_range(1, 1000);
      if ($urandom_range(2) == 0) set_ways(8'($urandom));
      run($urandom_range(1, 600));
      if (cycle % 5 == 0) run_until_idle();
    end
    set_ways(8'($urandom));
    run_until_idle();

    $display("%0d requests, %0d evictions, %0d walks started, %0d stopped early", stat_requests,
             stat_evictions, stat_walks, stat_aborts);
    if (stat_aborts == 0 || stat_evictions == 0) fail("coverage hole");
    $display("TEST PASSED");
    $finish;
  end

endmodule
