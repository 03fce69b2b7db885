// Store queue testbench

`include "bsk_defines.vh"

// Model counts are plain ints, and only their low bits reach the design.
/* verilator lint_off UNUSEDSIGNAL */
module tb_bsk_sq;

  localparam int SSN = `BSK_SSN_W;
  localparam int SQN = `BSK_SQ_N;
  localparam int SLOTS = `BSK_DISP_SLOTS;
  localparam int PA = `BSK_PA_W;
  localparam int XLEN = `BSK_XLEN;
  localparam int OPW = `BSK_OP_W;
  localparam int CKW = `BSK_CKPT_W;
  localparam int CYCLES = 40000;

  logic clk;
  logic rst_n;

  // Design ports
  logic disp_fire;
  logic [SLOTS-1:0] disp_sq_alloc;
  logic [SLOTS*SSN-1:0] disp_ssn;
  logic [SLOTS*OPW-1:0] disp_op;
  logic [SLOTS*2-1:0] disp_size;
  logic [SLOTS*CKW-1:0] disp_ckpt;
  logic sta_valid;
  logic [SSN-1:0] sta_ssn;
  logic [PA-1:0] sta_paddr;
  logic [PA-1:0] sta_paddr2;
  logic sta_split;
  logic sta_uncached;
  logic sta_fault;
  logic [3:0] sta_cause;
  logic [XLEN-1:0] sta_tval;
  logic std_valid;
  logic [SSN-1:0] std_ssn;
  logic [XLEN-1:0] std_data;
  wire [1:0] wake_valid;
  wire [2*SSN-1:0] wake_ssn;
  logic [1:0] fw_rd_en;
  logic [2*SSN-1:0] fw_rd_ssn;
  wire [1:0] fw_match;
  wire [1:0] fw_addr_valid;
  wire [1:0] fw_data_valid;
  wire [2*OPW-1:0] fw_op;
  wire [2*2-1:0] fw_size;
  wire [2*PA-1:0] fw_paddr;
  wire [1:0] fw_split;
  wire [2*XLEN-1:0] fw_data;
  wire [1:0] fw_fault;
  logic vr_rd_en;
  logic [SSN-1:0] vr_rd_ssn;
  wire vr_addr_valid;
  wire vr_data_valid;
  wire [OPW-1:0] vr_op;
  wire [1:0] vr_size;
  wire [CKW-1:0] vr_ckpt;
  wire [PA-1:0] vr_paddr;
  wire [PA-1:0] vr_paddr2;
  wire vr_split;
  wire vr_fault;
  wire [3:0] vr_cause;
  wire [XLEN-1:0] vr_tval;
  logic sbf_rd_en;
  logic [SSN-1:0] sbf_rd_ssn;
  wire [OPW-1:0] sbf_op;
  wire [1:0] sbf_size;
  wire [PA-1:0] sbf_paddr;
  wire [PA-1:0] sbf_paddr2;
  wire sbf_split;
  wire sbf_uncached;
  wire [XLEN-1:0] sbf_data;

  bsk_sq u_sq (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_fire        (disp_fire),
      .disp_sq_alloc    (disp_sq_alloc),
      .disp_ssn         (disp_ssn),
      .disp_op          (disp_op),
      .disp_size        (disp_size),
      .disp_ckpt        (disp_ckpt),
      .s_sta_wr_valid   (sta_valid),
      .s_sta_wr_ssn     (sta_ssn),
      .s_sta_wr_paddr   (sta_paddr),
      .s_sta_wr_paddr2  (sta_paddr2),
      .s_sta_wr_split   (sta_split),
      .s_sta_wr_uncached(sta_uncached),
      .s_sta_wr_fault   (sta_fault),
      .s_sta_wr_cause   (sta_cause),
      .s_sta_wr_tval    (sta_tval),
      .s_std_wr_valid   (std_valid),
      .s_std_wr_ssn     (std_ssn),
      .s_std_wr_data    (std_data),
      .m_wake_st_valid  (wake_valid),
      .m_wake_st_ssn    (wake_ssn),
      .s_fw_rd_en       (fw_rd_en),
      .s_fw_rd_ssn      (fw_rd_ssn),
      .s_fw_ssn_match   (fw_match),
      .s_fw_addr_valid  (fw_addr_valid),
      .s_fw_data_valid  (fw_data_valid),
      .s_fw_op          (fw_op),
      .s_fw_size        (fw_size),
      .s_fw_paddr       (fw_paddr),
      .s_fw_split       (fw_split),
      .s_fw_data        (fw_data),
      .s_fw_fault       (fw_fault),
      .s_vr_rd_en       (vr_rd_en),
      .s_vr_rd_ssn      (vr_rd_ssn),
      .s_vr_addr_valid  (vr_addr_valid),
      .s_vr_data_valid  (vr_data_valid),
      .s_vr_op          (vr_op),
      .s_vr_size        (vr_size),
      .s_vr_ckpt        (vr_ckpt),
      .s_vr_paddr       (vr_paddr),
      .s_vr_paddr2      (vr_paddr2),
      .s_vr_split       (vr_split),
      .s_vr_fault       (vr_fault),
      .s_vr_cause       (vr_cause),
      .s_vr_tval        (vr_tval),
      .s_sbf_rd_en      (sbf_rd_en),
      .s_sbf_rd_ssn     (sbf_rd_ssn),
      .s_sbf_op         (sbf_op),
      .s_sbf_size       (sbf_size),
      .s_sbf_paddr      (sbf_paddr),
      .s_sbf_paddr2     (sbf_paddr2),
      .s_sbf_split      (sbf_split),
      .s_sbf_uncached   (sbf_uncached),
      .s_sbf_data       (sbf_data)
  );

  // Slot model
  typedef struct {
    int ssn;
    logic [OPW-1:0] op;
    logic [1:0] size;
    logic [CKW-1:0] ckpt;
    bit addr_valid;
    bit data_valid;
    bit fault;
    logic [PA-1:0] paddr;
    logic [PA-1:0] paddr2;
    logic split;
    logic uncached;
    logic [3:0] cause;
    logic [XLEN-1:0] tval;
    logic [XLEN-1:0] data;
  } slot_t;

  slot_t slots[SQN];
  int dispatch_count;
  int complete_count;
  int cycle;
  bit expect_wake[2];
  int expect_wake_ssn[2];

  // Read snapshots
  bit fw_check[2];
  int fw_ssn_req[2];
  slot_t fw_expect[2];
  bit vr_check;
  slot_t vr_expect;
  bit sbf_check;
  slot_t sbf_expect;

  // Statistics
  int stat_wakes;
  int stat_fw_matches;
  int stat_fw_misses;
  int stat_redispatch;

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  function automatic bit ready_store(slot_t entry);
    return entry.addr_valid && (entry.data_valid || entry.fault);
  endfunction

  function automatic int slot_of(int ssn);
    return ssn & (SQN - 1);
  endfunction

  // Start the model after a reset
  task automatic model_reset();
    for (int slot = 0; slot < SQN; slot++) begin
      slots[slot] = '{default: 0};
      slots[slot].ssn = slot - SQN;
    end
    dispatch_count = 0;
    complete_count = 0;
    expect_wake[0] = 0;
    expect_wake[1] = 0;
    fw_check[0] = 0;
    fw_check[1] = 0;
    vr_check = 0;
    sbf_check = 0;
  endtask

  task automatic drive_idle();
    disp_fire = 1'b0;
    disp_sq_alloc = '0;
    disp_ssn = '0;
    disp_op = '0;
    disp_size = '0;
    disp_ckpt = '0;
    sta_valid = 1'b0;
    sta_ssn = '0;
    sta_paddr = '0;
    sta_paddr2 = '0;
    sta_split = 1'b0;
    sta_uncached = 1'b0;
    sta_fault = 1'b0;
    sta_cause = '0;
    sta_tval = '0;
    std_valid = 1'b0;
    std_ssn = '0;
    std_data = '0;
    fw_rd_en = '0;
    fw_rd_ssn = '0;
    vr_rd_en = 1'b0;
    vr_rd_ssn = '0;
    sbf_rd_en = 1'b0;
    sbf_rd_ssn = '0;
  endtask

  // Compare the outputs of last cycle's reads and wakes
  task automatic check_outputs();
    for (int lane = 0; lane < 2; lane++) begin
      if (wake_valid[lane] !== expect_wake[lane]) fail($sformatf("wake lane %0d valid", lane));
      if (expect_wake[lane] && wake_ssn[lane*SSN+:SSN] !== SSN'(expect_wake_ssn[lane])) begin
        fail($sformatf("wake lane %0d SSN", lane));
      end
      if (expect_wake[lane]) stat_wakes++;
    end
    for (int port = 0; port < 2; port++) begin
      if (fw_check[port]) begin
        bit match;
        match = fw_expect[port].ssn == fw_ssn_req[port];
        if (fw_match[port] !== match) fail($sformatf("forward %0d SSN match", port));
        if (match) begin
          stat_fw_matches++;
          if (fw_addr_valid[port] !== fw_expect[port].addr_valid) fail("forward addr_valid");
          if (fw_data_valid[port] !== fw_expect[port].data_valid) fail("forward data_valid");
          if (fw_fault[port] !== fw_expect[port].fault) fail("forward fault");
          if (fw_op[port*OPW+:OPW] !== fw_expect[port].op) fail("forward op");
          if (fw_size[port*2+:2] !== fw_expect[port].size) fail("forward size");
          if (fw_expect[port].addr_valid) begin
            if (fw_paddr[port*PA+:PA] !== fw_expect[port].paddr) fail("forward paddr");
            if (fw_split[port] !== fw_expect[port].split) fail("forward split");
          end
          if (fw_expect[port].data_valid && fw_data[port*XLEN+:XLEN] !== fw_expect[port].data) begin
            fail("forward data");
          end
        end else begin
          stat_fw_misses++;
        end
      end
    end
    if (vr_check) begin
      if (vr_addr_valid !== vr_expect.addr_valid) fail("verify addr_valid");
      if (vr_data_valid !== vr_expect.data_valid) fail("verify data_valid");
      if (vr_fault !== vr_expect.fault) fail("verify fault");
      if (vr_op !== vr_expect.op || vr_size !== vr_expect.size || vr_ckpt !== vr_expect.ckpt) begin
        fail("verify dispatch fields");
      end
      if (vr_expect.addr_valid) begin
        if (vr_paddr !== vr_expect.paddr || vr_paddr2 !== vr_expect.paddr2 ||
            vr_split !== vr_expect.split || vr_cause !== vr_expect.cause ||
            vr_tval !== vr_expect.tval) begin
          fail("verify address fields");
        end
      end
    end
    if (sbf_check) begin
      if (sbf_op !== sbf_expect.op || sbf_size !== sbf_expect.size) fail("fill dispatch fields");
      if (sbf_paddr !== sbf_expect.paddr || sbf_paddr2 !== sbf_expect.paddr2 ||
          sbf_split !== sbf_expect.split || sbf_uncached !== sbf_expect.uncached) begin
        fail("fill address fields");
      end
      if (sbf_data !== sbf_expect.data) fail("fill data");
    end
  endtask

  // Drive one cycle and advance the model
  task automatic run_cycle();
    int alloc_ssn;
    int sta_pick;
    int std_pick;
    int in_flight;
    bit sta_before;
    bit std_before;
    drive_idle();
    in_flight = dispatch_count - complete_count;

    // Dispatch one store, SC or AMO
    alloc_ssn = -1;
    if (in_flight < SQN - 1 && $urandom_range(2) != 0) begin
      int slot_pos;
      logic [OPW-1:0] op;
      alloc_ssn = dispatch_count + 1;
      slot_pos  = $urandom_range(SLOTS - 1);
      case ($urandom_range(
          7
      ))
        0: op = `BSK_OP_SC;
        1: op = `BSK_OP_AMO;
        default: op = `BSK_OP_STORE;
      endcase
      disp_fire = 1'b1;
      disp_sq_alloc[slot_pos] = 1'b1;
      disp_ssn[slot_pos*SSN+:SSN] = SSN'(alloc_ssn);
      disp_op[slot_pos*OPW+:OPW] = op;
      disp_size[slot_pos*2+:2] = 2'($urandom);
      disp_ckpt[slot_pos*CKW+:CKW] = CKW'($urandom);
    end else if ($urandom_range(3) == 0) begin
      // Dispatch without an SQ slot
      disp_fire = 1'b1;
    end

    // Store-address and store-data writes to allocated slots
    sta_pick = -1;
    std_pick = -1;
    if (in_flight > 0) begin
      for (int tries = 0; tries < 3; tries++) begin
        int ssn;
        ssn = complete_count + 1 + $urandom_range(in_flight - 1);
        if (sta_pick < 0 && !slots[slot_of(
                ssn
            )].addr_valid && slots[slot_of(
                ssn
            )].op == `BSK_OP_STORE && $urandom_range(
                1
            ) == 0) begin
          sta_pick = ssn;
        end
        if (std_pick < 0 && !slots[slot_of(ssn)].data_valid && $urandom_range(1) == 0) begin
          std_pick = ssn;
        end
      end
      // Send both halves of one store together now and then
      if (sta_pick >= 0 && !slots[slot_of(sta_pick)].data_valid && $urandom_range(3) == 0) begin
        std_pick = sta_pick;
      end
    end
    if (sta_pick >= 0) begin
      sta_valid = 1'b1;
      sta_ssn = SSN'(sta_pick);
      sta_paddr = PA'({$urandom, $urandom});
      sta_paddr2 = PA'({$urandom, $urandom});
      sta_split = 1'($urandom);
      sta_uncached = 1'($urandom);
      sta_fault = $urandom_range(9) == 0;
      sta_cause = 4'($urandom);
      sta_tval = {$urandom, $urandom};
    end
    if (std_pick >= 0) begin
      std_valid = 1'b1;
      std_ssn   = SSN'(std_pick);
      std_data  = {$urandom, $urandom};
    end

    // Reads, some of SSNs that hold no slot
    for (int port = 0; port < 2; port++) begin
      fw_check[port] = 0;
      if ($urandom_range(1) == 0) begin
        int ssn;
        // Stay off the SSNs before the first one after reset
        ssn = complete_count - 4 + $urandom_range(in_flight + 8);
        if (ssn < 1) ssn = 1;
        fw_rd_en[port] = 1'b1;
        fw_rd_ssn[port*SSN+:SSN] = SSN'(ssn);
        fw_check[port] = 1;
        fw_ssn_req[port] = ssn;
        fw_expect[port] = slots[slot_of(ssn)];
      end
    end
    vr_check = 0;
    if (in_flight > 0 && $urandom_range(1) == 0) begin
      int ssn;
      ssn = complete_count + 1 + $urandom_range(in_flight - 1);
      vr_rd_en = 1'b1;
      vr_rd_ssn = SSN'(ssn);
      vr_check = 1;
      vr_expect = slots[slot_of(ssn)];
    end
    sbf_check = 0;
    if (in_flight > 0 && $urandom_range(1) == 0) begin
      int ssn;
      ssn = complete_count + 1 + $urandom_range(in_flight - 1);
      if (slots[slot_of(
              ssn
          )].addr_valid && slots[slot_of(
              ssn
          )].data_valid && !slots[slot_of(
              ssn
          )].fault) begin
        sbf_rd_en  = 1'b1;
        sbf_rd_ssn = SSN'(ssn);
        sbf_check  = 1;
        sbf_expect = slots[slot_of(ssn)];
      end
    end

    // Wake expected in the next cycle
    sta_before = sta_pick >= 0 && ready_store(slots[slot_of(sta_pick)]);
    std_before = std_pick >= 0 && ready_store(slots[slot_of(std_pick)]);

    // Apply the writes to the model
    if (alloc_ssn >= 0) begin
      int slot;
      slot = slot_of(alloc_ssn);
      for (int slot_pos = 0; slot_pos < SLOTS; slot_pos++) begin
        if (disp_sq_alloc[slot_pos]) begin
          slots[slot] = '{default: 0};
          slots[slot].ssn = alloc_ssn;
          slots[slot].op = disp_op[slot_pos*OPW+:OPW];
          slots[slot].size = disp_size[slot_pos*2+:2];
          slots[slot].ckpt = disp_ckpt[slot_pos*CKW+:CKW];
        end
      end
      dispatch_count = alloc_ssn;
    end
    if (sta_pick >= 0) begin
      int slot;
      slot = slot_of(sta_pick);
      slots[slot].addr_valid = 1;
      slots[slot].fault = sta_fault;
      slots[slot].paddr = sta_paddr;
      slots[slot].paddr2 = sta_paddr2;
      slots[slot].split = sta_split;
      slots[slot].uncached = sta_uncached;
      slots[slot].cause = sta_cause;
      slots[slot].tval = sta_tval;
    end
    if (std_pick >= 0) begin
      slots[slot_of(std_pick)].data_valid = 1;
      slots[slot_of(std_pick)].data = std_data;
    end
    expect_wake[0] = sta_pick >= 0 && !sta_before && ready_store(slots[slot_of(sta_pick)]);
    expect_wake_ssn[0] = sta_pick;
    expect_wake[1] = std_pick >= 0 && std_pick != sta_pick && !std_before &&
        ready_store(slots[slot_of(std_pick)]);
    expect_wake_ssn[1] = std_pick;

    // Complete the oldest stores in order
    if (complete_count < dispatch_count && $urandom_range(
            2
        ) == 0 && (ready_store(
            slots[slot_of(complete_count+1)]
        ) || slots[slot_of(
            complete_count+1
        )].op != `BSK_OP_STORE)) begin
      complete_count++;
    end

    // Roll back the dispatch count now and then
    if ($urandom_range(499) == 0 && dispatch_count > complete_count) begin
      dispatch_count = complete_count + $urandom_range(dispatch_count - complete_count);
      stat_redispatch++;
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
    void'($urandom(32'd3407));
    $display("tb_bsk_sq: %0d cycles", CYCLES);
    cycle = 0;
    drive_idle();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    while (cycle < CYCLES) begin
      if (cycle == CYCLES / 2) begin
        $display("cycle %0d: reset in mid-traffic", cycle);
        drive_idle();
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #1;
        if (wake_valid !== 2'b00) fail("wake in reset");
        rst_n = 1'b1;
        model_reset();
      end
      run_cycle();
      if (cycle % 10000 == 0) begin
        $display("cycle %0d: %0d wakes, %0d forward matches, %0d forward misses", cycle,
                 stat_wakes, stat_fw_matches, stat_fw_misses);
      end
    end
    if (stat_wakes < 1000 || stat_fw_misses == 0 || stat_redispatch == 0)
      fail("too little traffic");
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
