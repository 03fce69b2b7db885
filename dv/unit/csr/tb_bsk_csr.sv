// CSR block testbench

`include "bsk_defines.vh"

module tb_bsk_csr;

  localparam int CYCLES = 20000;
  localparam int CNT_N = 17;
  localparam logic [63:0] MODE_RESET = 64'h0020_FF00;
  localparam logic [11:0] ADDR_MODE = 12'h7C0;
  localparam logic [11:0] ADDR_STATUS = 12'h7C1;
  localparam logic [11:0] ADDR_CNT = 12'h7D0;
  localparam logic [11:0] ADDR_DLAY = 12'h7E1;

  // Counter numbers from the CSR map
  localparam int C_LOAD = 0;
  localparam int C_RPLY = 1;
  localparam int C_REXE = 2;
  localparam int C_MISM = 3;
  localparam int C_SLNT = 4;
  localparam int C_PMIS = 5;
  localparam int C_SPLT = 6;
  localparam int C_SRST = 7;
  localparam int C_MISS = 8;
  localparam int C_MODE = 9;
  localparam int C_STOR = 10;
  localparam int C_RMIS = 11;
  localparam int C_RFLT = 12;
  localparam int C_RREF = 13;
  localparam int C_ROLL = 14;
  localparam int C_FLSH = 15;
  localparam int C_DLAY = 16;

  logic clk;
  logic rst_n;

  // Design ports
  logic csr_valid;
  wire csr_ready;
  logic csr_write;
  logic [11:0] csr_addr;
  logic [63:0] csr_wdata;
  wire csr_rvalid;
  wire [63:0] csr_rdata;
  wire csr_error;
  wire mode_ssbd;
  wire mode_pred_off;
  wire mode_pred_flush;
  wire mode_dsc_off;
  wire [1:0] mode_ssbf_size;
  wire mode_ssbf_hash;
  wire [7:0] mode_way_en;
  wire [5:0] mode_mshr_cap;
  wire mode_ssbf_reset;
  wire mode_change;
  logic flush_busy;
  logic [1:0] ev_commit_ld;
  logic ev_commit_st;
  logic [1:0] ev_replay;
  logic ev_reexec;
  logic ev_mismatch;
  logic [1:0] ev_silent;
  logic [1:0] ev_pred_miss;
  logic ev_ssbf_reset;
  logic [1:0] ev_l1_miss;
  logic ev_rbq_valid;
  logic [1:0] ev_rbq_kind;
  logic ev_rollback;
  logic ev_flush_done;
  logic [1:0] ev_delay;
  logic bus_error;
  wire err_irq;

  bsk_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_csr_valid    (csr_valid),
      .s_csr_ready    (csr_ready),
      .s_csr_write    (csr_write),
      .s_csr_addr     (csr_addr),
      .s_csr_wdata    (csr_wdata),
      .s_csr_rvalid   (csr_rvalid),
      .s_csr_rdata    (csr_rdata),
      .s_csr_error    (csr_error),
      .mode_ssbd      (mode_ssbd),
      .mode_pred_off  (mode_pred_off),
      .mode_pred_flush(mode_pred_flush),
      .mode_dsc_off   (mode_dsc_off),
      .mode_ssbf_size (mode_ssbf_size),
      .mode_ssbf_hash (mode_ssbf_hash),
      .mode_way_en    (mode_way_en),
      .mode_mshr_cap  (mode_mshr_cap),
      .mode_ssbf_reset(mode_ssbf_reset),
      .mode_change    (mode_change),
      .flush_busy     (flush_busy),
      .ev_commit_ld   (ev_commit_ld),
      .ev_commit_st   (ev_commit_st),
      .ev_replay      (ev_replay),
      .ev_reexec      (ev_reexec),
      .ev_mismatch    (ev_mismatch),
      .ev_silent      (ev_silent),
      .ev_pred_miss   (ev_pred_miss),
      .ev_ssbf_reset  (ev_ssbf_reset),
      .ev_l1_miss     (ev_l1_miss),
      .ev_rbq_valid   (ev_rbq_valid),
      .ev_rbq_kind    (ev_rbq_kind),
      .ev_rollback    (ev_rollback),
      .ev_flush_done  (ev_flush_done),
      .ev_delay       (ev_delay),
      .bus_error      (bus_error),
      .m_err_irq      (err_irq)
  );

  // Register model
  logic [63:0] mode_model;
  logic [63:0] active_model;
  logic [63:0] counters[CNT_N];
  bit bus_error_model;
  bit switch_model;
  bit settle_model;
  bit rbq_prev;
  bit expect_response;
  bit expect_error;
  logic [63:0] expect_rdata;
  bit expect_flush;
  bit expect_ssbf_reset;
  bit held;
  int cycle;
  int stat_reads;
  int stat_writes;
  int stat_errors;
  int stat_changes;
  int stat_blocked;
  int stat_busy_reads;
  int stat_double;

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    mode_model = MODE_RESET;
    active_model = MODE_RESET;
    for (int counter = 0; counter < CNT_N; counter++) counters[counter] = '0;
    bus_error_model = 0;
    switch_model = 0;
    settle_model = 0;
    rbq_prev = 0;
    expect_response = 0;
    expect_flush = 0;
    expect_ssbf_reset = 0;
    held = 0;
  endtask

  // Stored form of a mode write
  function automatic logic [63:0] mode_from_write(logic [63:0] data);
    logic [63:0] mode;
    int cap;
    mode = data & 64'h0000_FF7B;
    cap  = int'(data[21:16]);
    if (cap == 0 || cap > 32) cap = 32;
    mode[21:16] = 6'(cap);
    if (data[15:8] == 8'h00) mode[15:8] = 8'hFF;
    return mode;
  endfunction

  // Counter addresses, with the delayed-load counter outside the block of sixteen
  function automatic logic [11:0] counter_address(int counter);
    return (counter == C_DLAY) ? ADDR_DLAY : ADDR_CNT + 12'(counter);
  endfunction

  // Pick an address, sometimes outside the map
  function automatic logic [11:0] pick_address();
    case ($urandom_range(6))
      0, 1: return ADDR_MODE;
      2: return ADDR_STATUS;
      3: return 12'($urandom);
      4: return ($urandom_range(3) == 0) ? 12'h7E0 : 12'h7C2 + 12'($urandom_range(13));
      default: return counter_address($urandom_range(CNT_N - 1));
    endcase
  endfunction

  task automatic drive_events_idle();
    ev_commit_ld = '0;
    ev_commit_st = 1'b0;
    ev_replay = '0;
    ev_reexec = 1'b0;
    ev_mismatch = 1'b0;
    ev_silent = '0;
    ev_pred_miss = '0;
    ev_ssbf_reset = 1'b0;
    ev_l1_miss = '0;
    ev_rbq_valid = 1'b0;
    ev_rbq_kind = '0;
    ev_rollback = 1'b0;
    ev_flush_done = 1'b0;
    ev_delay = '0;
    bus_error = 1'b0;
    flush_busy = 1'b0;
  endtask

  task automatic drive_idle();
    csr_valid = 1'b0;
    csr_write = 1'b0;
    csr_addr = '0;
    csr_wdata = '0;
    drive_events_idle();
  endtask

  // Check registered outputs against the model
  task automatic check_outputs();
    if (csr_rvalid !== expect_response) fail("response valid");
    if (expect_response) begin
      if (csr_error !== expect_error) fail($sformatf("error flag %0b", csr_error));
      if (csr_rdata !== expect_rdata) begin
        fail($sformatf("read data %h, expected %h", csr_rdata, expect_rdata));
      end
    end
    if ({mode_mshr_cap, mode_way_en, 1'b0, mode_ssbf_hash, mode_ssbf_size, mode_dsc_off, 1'b0,
         mode_pred_off, mode_ssbd} !== mode_model[21:0]) begin
      fail("mode outputs");
    end
    if (mode_pred_flush !== expect_flush) fail("mode_pred_flush");
    if (mode_ssbf_reset !== expect_ssbf_reset) fail("mode_ssbf_reset");
    if (err_irq !== bus_error_model) fail("m_err_irq");
  endtask

  // Drive one cycle and advance the model
  task automatic run_cycle();
    int increment[CNT_N];
    logic [63:0] read_value;
    bit known;
    bit busy;
    bit accept;
    bit mode_write;
    int counter_index;
    logic [63:0] status_value;

    // Events, at most two of a kind per cycle
    ev_commit_ld = 2'($urandom_range(2));
    ev_commit_st = 1'($urandom);
    ev_replay = 2'($urandom);
    ev_reexec = 1'($urandom);
    ev_mismatch = $urandom_range(7) == 0;
    ev_silent = 2'($urandom_range(2));
    ev_pred_miss = 2'($urandom);
    ev_ssbf_reset = $urandom_range(15) == 0;
    ev_l1_miss = 2'($urandom_range(2));
    if ($urandom_range(3) == 0) begin
      ev_rbq_valid = !ev_rbq_valid;
      if (ev_rbq_valid) ev_rbq_kind = 2'($urandom);
    end
    ev_rollback = $urandom_range(9) == 0;
    ev_flush_done = 1'($urandom);
    ev_delay = 2'($urandom);
    flush_busy = $urandom_range(3) == 0;
    bus_error = $urandom_range(199) == 0;
    if (ev_commit_ld == 2 && ev_replay == 3 && ev_pred_miss == 3) stat_double++;

    // Access, held while it waits for ready
    if (!held) begin
      csr_valid = 1'b0;
      csr_write = 1'b0;
      if ($urandom_range(1) == 0) begin
        csr_valid = 1'b1;
        csr_write = $urandom_range(2) != 0;
        csr_addr  = pick_address();
        csr_wdata = {$urandom, $urandom};
        if ($urandom_range(7) == 0) csr_wdata[15:8] = 8'h00;
        if (csr_addr == ADDR_STATUS && $urandom_range(1) == 0) csr_wdata[34] = 1'b1;
      end
    end

    // Check ready and the verification hold
    busy = switch_model || settle_model;
    #1;
    if (csr_ready !== !(busy && csr_write && csr_addr == ADDR_MODE)) begin
      fail($sformatf("s_csr_ready %0b with busy %0b", csr_ready, busy));
    end
    accept = csr_valid && csr_ready;
    mode_write = accept && csr_write && csr_addr == ADDR_MODE;
    if (mode_change !== (mode_write || busy)) fail("mode_change");
    if (csr_valid && !csr_ready) stat_blocked++;
    held = csr_valid && !csr_ready;

    // Expected response in the next cycle
    counter_index = -1;
    for (int counter = 0; counter < CNT_N; counter++) begin
      if (csr_addr == counter_address(counter)) counter_index = counter;
    end
    known = csr_addr == ADDR_MODE || csr_addr == ADDR_STATUS || counter_index >= 0;
    status_value = active_model | (64'(busy) << 32) | (64'(flush_busy) << 33) |
        (64'(bus_error_model) << 34);
    if (csr_addr == ADDR_MODE) read_value = mode_model;
    else if (csr_addr == ADDR_STATUS) read_value = status_value;
    else if (known) read_value = counters[counter_index];
    else read_value = '0;
    expect_response = accept;
    expect_error = accept && !known;
    expect_rdata = (accept && !csr_write) ? read_value : '0;
    if (accept) begin
      if (csr_write) stat_writes++;
      else stat_reads++;
      if (!known) stat_errors++;
      if (!csr_write && csr_addr == ADDR_STATUS && busy) stat_busy_reads++;
    end

    // Counter increments
    increment[C_LOAD] = int'(ev_commit_ld);
    increment[C_RPLY] = int'(ev_replay[0]) + int'(ev_replay[1]);
    increment[C_REXE] = int'(ev_reexec);
    increment[C_MISM] = int'(ev_mismatch);
    increment[C_SLNT] = int'(ev_silent);
    increment[C_PMIS] = int'(ev_pred_miss[0]) + int'(ev_pred_miss[1]);
    increment[C_SPLT] = int'(ev_rbq_valid && !rbq_prev && ev_rbq_kind == 2'd1);
    increment[C_SRST] = int'(ev_ssbf_reset);
    increment[C_MISS] = int'(ev_l1_miss);
    increment[C_MODE] = int'(settle_model);
    increment[C_STOR] = int'(ev_commit_st);
    increment[C_RMIS] = int'(ev_rbq_valid && !rbq_prev && ev_rbq_kind == 2'd0);
    increment[C_RFLT] = int'(ev_rbq_valid && !rbq_prev && ev_rbq_kind == 2'd2);
    increment[C_RREF] = int'(ev_rbq_valid && !rbq_prev && ev_rbq_kind == 2'd3);
    increment[C_ROLL] = int'(ev_rollback);
    increment[C_FLSH] = int'(ev_flush_done);
    increment[C_DLAY] = int'(ev_delay[0]) + int'(ev_delay[1]);
    for (int counter = 0; counter < CNT_N; counter++) begin
      if (accept && csr_write && csr_addr == counter_address(counter)) begin
        counters[counter] = csr_wdata;
      end else begin
        counters[counter] += 64'(increment[counter]);
      end
    end
    rbq_prev = ev_rbq_valid;

    // Change sequence: switch in t+1, complete in t+3
    if (settle_model) active_model = mode_model;
    settle_model = switch_model;
    switch_model = mode_write;
    expect_flush = 0;
    expect_ssbf_reset = 0;
    if (mode_write) begin
      logic [63:0] written;
      written = mode_from_write(csr_wdata);
      expect_flush = csr_wdata[2];
      expect_ssbf_reset = written[6:4] != mode_model[6:4];
      mode_model = written;
      stat_changes++;
    end
    if (bus_error) bus_error_model = 1;
    else if (accept && csr_write && csr_addr == ADDR_STATUS && csr_wdata[34]) begin
      bus_error_model = 0;
    end

    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
  endtask

  // Check one change from its write to completion
  task automatic directed_change();
    logic [63:0] old_mode;
    logic [63:0] count_before;
    $display("cycle %0d: directed change with a second write and status polls", cycle);
    while (switch_model || settle_model || held) run_cycle();
    drive_idle();
    old_mode = active_model;
    count_before = counters[C_MODE];

    // Write, then poll status each cycle
    csr_valid = 1'b1;
    csr_write = 1'b1;
    csr_addr = ADDR_MODE;
    csr_wdata = 64'h0000_0000_0012_0F39;
    @(posedge clk);
    #1;
    cycle++;
    for (int poll = 1; poll <= 3; poll++) begin
      csr_valid = 1'b1;
      csr_write = 1'b0;
      csr_addr  = ADDR_STATUS;
      @(posedge clk);
      #1;
      cycle++;
      if (!csr_rvalid) fail("status poll not answered");
      if (poll < 3 && (csr_rdata[32] !== 1'b1 || csr_rdata[21:0] !== old_mode[21:0])) begin
        fail($sformatf("status %h in poll %0d, expected busy and the old mode", csr_rdata, poll));
      end
    end
    csr_valid = 1'b0;
    @(posedge clk);
    #1;
    cycle++;
    if (csr_rdata[32] !== 1'b0 || csr_rdata[21:0] !== 22'h12_0F39) begin
      fail($sformatf("status %h in cycle t+3, expected the new mode", csr_rdata));
    end

    // A second write is held for two cycles at most
    csr_valid = 1'b1;
    csr_write = 1'b1;
    csr_addr = ADDR_MODE;
    csr_wdata = 64'h0000_0000_0020_FF00;
    #1;
    if (!csr_ready) fail("write refused with no change running");
    @(posedge clk);
    #1;
    cycle++;
    csr_wdata = 64'h0000_0000_0001_0000;
    for (int wait_cycle = 0; wait_cycle < 2; wait_cycle++) begin
      if (csr_ready) fail("second write accepted during the change");
      @(posedge clk);
      #1;
      cycle++;
    end
    if (!csr_ready) fail("second write still held after two cycles");
    @(posedge clk);
    #1;
    cycle++;
    csr_valid = 1'b0;

    // Let the changes finish, then read cnt_mode
    repeat (4) @(posedge clk);
    #1;
    if (mode_way_en !== 8'hFF || mode_mshr_cap !== 6'd1) fail("WAY_EN of zero not stored as 0xFF");
    csr_valid = 1'b1;
    csr_write = 1'b0;
    csr_addr  = ADDR_CNT + 12'(C_MODE);
    @(posedge clk);
    #1;
    csr_valid = 1'b0;
    if (csr_rdata !== count_before + 3) fail($sformatf("cnt_mode %0d after three changes", csr_rdata));
    @(posedge clk);
    #1;
  endtask

  // Raise a rollback request in the first cycle after reset and read its count
  task automatic rbq_after_reset();
    $display("cycle %0d: rollback request in the first cycle after reset", cycle);
    drive_idle();
    ev_rbq_valid = 1'b1;
    ev_rbq_kind  = 2'd2;
    @(posedge clk);
    #1;
    cycle++;
    drive_idle();
    csr_valid = 1'b1;
    csr_addr  = ADDR_CNT + 12'(C_RFLT);
    @(posedge clk);
    #1;
    cycle++;
    csr_valid = 1'b0;
    if (!csr_rvalid || csr_rdata !== 64'd1) begin
      fail($sformatf("cnt_rflt %0d after a FAULT request in the first cycle", csr_rdata));
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($urandom(32'd977));
    $display("tb_bsk_csr: %0d cycles", CYCLES);
    cycle = 0;
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (csr_ready !== 1'b0 || csr_rvalid !== 1'b0) fail("CSR port active in reset");
    rst_n = 1'b1;
    model_reset();

    // Read the reset values in the first cycle after reset
    csr_valid = 1'b1;
    csr_addr  = ADDR_STATUS;
    #1;
    if (csr_ready !== 1'b1) fail("s_csr_ready low in the first cycle after reset");
    @(posedge clk);
    #1;
    if (!csr_rvalid || csr_rdata !== MODE_RESET) fail("status after reset");
    cycle++;
    drive_idle();

    // Rollback request right after reset
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    rbq_after_reset();

    // Directed change from a quiet reset state
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    directed_change();
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    drive_idle();

    while (cycle < CYCLES) begin
      if (cycle == CYCLES / 2 && !held) begin
        $display("cycle %0d: reset in mid-traffic", cycle);
        drive_idle();
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1;
        if (csr_ready !== 1'b0 || mode_pred_flush !== 1'b0) fail("outputs active in reset");
        rst_n = 1'b1;
        model_reset();
      end
      run_cycle();
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d reads, %0d writes, %0d unknown, %0d changes, %0d held writes",
                 cycle, stat_reads, stat_writes, stat_errors, stat_changes, stat_blocked);
      end
    end
    $display("%0d status reads during a change, %0d cycles with two events of three kinds",
             stat_busy_reads, stat_double);
    if (stat_busy_reads == 0 || stat_blocked == 0 || stat_double == 0) fail("coverage hole");
    $display("TEST PASSED");
    $finish;
  end

endmodule
