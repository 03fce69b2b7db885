// CSR block testbench

`include "bsk_defines.vh"

module tb_bsk_csr;

  localparam int CYCLES = 20000;
  localparam int CNT_N = `BSK_CNT_N;
  localparam logic [63:0] MODE_RESET = 64'(`BSK_MODE_RESET);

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
  logic [1:0] ev_commit_ld;
  logic ev_commit_st;
  logic [1:0] ev_replay;
  logic ev_reexec;
  logic ev_mismatch;
  logic [1:0] ev_silent;
  logic [1:0] ev_pred_miss;
  logic ev_ssbf_reset;
  logic ev_l1_miss;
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
      .ev_commit_ld   (ev_commit_ld),
      .ev_commit_st   (ev_commit_st),
      .ev_replay      (ev_replay),
      .ev_reexec      (ev_reexec),
      .ev_mismatch    (ev_mismatch),
      .ev_silent      (ev_silent),
      .ev_pred_miss   (ev_pred_miss),
      .ev_ssbf_reset  (ev_ssbf_reset),
      .ev_l1_miss     (ev_l1_miss),
      .bus_error      (bus_error),
      .m_err_irq      (err_irq)
  );

  // Register model
  logic [63:0] mode_model;
  logic [63:0] counters[CNT_N];
  bit bus_error_model;
  bit expect_response;
  bit expect_error;
  logic [63:0] expect_rdata;
  bit expect_flush;
  bit expect_ssbf_reset;
  int cycle;
  int stat_reads;
  int stat_writes;
  int stat_errors;

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    mode_model = MODE_RESET;
    for (int counter = 0; counter < CNT_N; counter++) counters[counter] = '0;
    bus_error_model = 0;
    expect_response = 0;
    expect_flush = 0;
    expect_ssbf_reset = 0;
  endtask

  // Stored form of a mode write
  function automatic logic [63:0] mode_from_write(logic [63:0] data);
    logic [63:0] mode;
    int cap;
    mode = data & 64'h0000_FF7B;
    cap  = int'(data[21:16]);
    if (cap == 0 || cap > 32) cap = 32;
    mode[21:16] = 6'(cap);
    return mode;
  endfunction

  // Pick an address, sometimes outside the map
  function automatic logic [11:0] pick_address();
    case ($urandom_range(
        5
    ))
      0: return `BSK_CSR_MODE;
      1: return `BSK_CSR_STATUS;
      2: return 12'($urandom);
      3: return 12'h7C2 + 12'($urandom_range(13));
      default: return `BSK_CSR_CNT_BASE + 12'($urandom_range(CNT_N - 1));
    endcase
  endfunction

  task automatic drive_idle();
    csr_valid = 1'b0;
    csr_write = 1'b0;
    csr_addr = '0;
    csr_wdata = '0;
    ev_commit_ld = '0;
    ev_commit_st = 1'b0;
    ev_replay = '0;
    ev_reexec = 1'b0;
    ev_mismatch = 1'b0;
    ev_silent = '0;
    ev_pred_miss = '0;
    ev_ssbf_reset = 1'b0;
    ev_l1_miss = 1'b0;
    bus_error = 1'b0;
  endtask

  // Check outputs against the model
  task automatic check_outputs();
    if (csr_ready !== 1'b1) fail("s_csr_ready low outside reset");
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
    int counter_index;
    drive_idle();

    // Events
    ev_commit_ld = 2'($urandom_range(2));
    ev_commit_st = 1'($urandom);
    ev_replay = 2'($urandom);
    ev_reexec = 1'($urandom);
    ev_mismatch = $urandom_range(7) == 0;
    ev_silent = 2'($urandom_range(2));
    ev_pred_miss = 2'($urandom);
    ev_ssbf_reset = $urandom_range(15) == 0;
    ev_l1_miss = 1'($urandom);
    bus_error = $urandom_range(199) == 0;

    // Access
    if ($urandom_range(1) == 0) begin
      csr_valid = 1'b1;
      csr_write = $urandom_range(2) == 0;
      csr_addr  = pick_address();
      csr_wdata = {$urandom, $urandom};
      if (csr_addr == `BSK_CSR_STATUS && $urandom_range(1) == 0) csr_wdata[34] = 1'b1;
    end

    // Expected response in the next cycle
    counter_index = int'(csr_addr) - int'(`BSK_CSR_CNT_BASE);
    known = csr_addr == `BSK_CSR_MODE || csr_addr == `BSK_CSR_STATUS ||
        (counter_index >= 0 && counter_index < CNT_N);
    if (csr_addr == `BSK_CSR_MODE) read_value = mode_model;
    else if (csr_addr == `BSK_CSR_STATUS) read_value = mode_model | (64'(bus_error_model) << 34);
    else if (known) read_value = counters[counter_index];
    else read_value = '0;
    expect_response = csr_valid;
    expect_error = csr_valid && !known;
    expect_rdata = (csr_valid && !csr_write) ? read_value : '0;
    if (csr_valid) begin
      if (csr_write) stat_writes++;
      else stat_reads++;
      if (!known) stat_errors++;
    end

    // Counter increments
    increment[0]  = int'(ev_commit_ld);
    increment[1]  = int'(ev_replay[0]) + int'(ev_replay[1]);
    increment[2]  = int'(ev_reexec);
    increment[3]  = int'(ev_mismatch);
    increment[4]  = int'(ev_silent);
    increment[5]  = int'(ev_pred_miss[0]) + int'(ev_pred_miss[1]);
    increment[6]  = 0;
    increment[7]  = int'(ev_ssbf_reset);
    increment[8]  = int'(ev_l1_miss);
    increment[9]  = int'(csr_valid && csr_write && csr_addr == `BSK_CSR_MODE);
    increment[10] = int'(ev_commit_st);
    for (int counter = 0; counter < CNT_N; counter++) begin
      if (csr_valid && csr_write && csr_addr == `BSK_CSR_CNT_BASE + 12'(counter)) begin
        counters[counter] = csr_wdata;
      end else begin
        counters[counter] += 64'(increment[counter]);
      end
    end

    // Mode and status writes
    expect_flush = 0;
    expect_ssbf_reset = 0;
    if (csr_valid && csr_write && csr_addr == `BSK_CSR_MODE) begin
      logic [63:0] written;
      written = mode_from_write(csr_wdata);
      expect_flush = csr_wdata[2];
      expect_ssbf_reset = written[6:4] != mode_model[6:4];
      mode_model = written;
    end
    if (bus_error) bus_error_model = 1;
    else if (csr_valid && csr_write && csr_addr == `BSK_CSR_STATUS && csr_wdata[34]) begin
      bus_error_model = 0;
    end

    #1;
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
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
    csr_addr  = `BSK_CSR_STATUS;
    #1;
    if (csr_ready !== 1'b1) fail("s_csr_ready low in the first cycle after reset");
    @(posedge clk);
    #1;
    if (!csr_rvalid || csr_rdata !== MODE_RESET) fail("status after reset");
    cycle++;
    drive_idle();

    while (cycle < CYCLES) begin
      if (cycle == CYCLES / 2) begin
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
        $display("cycle %0d: %0d reads, %0d writes, %0d unknown addresses", cycle, stat_reads,
                 stat_writes, stat_errors);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
