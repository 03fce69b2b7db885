// Store buffer reused slot test

`include "bsk_defines.vh"

module tb_bsk_sb_slot;

  localparam int SSN = `BSK_SSN_W;
  localparam int PA = `BSK_PA_W;
  localparam int LINE = `BSK_LINE_W;
  localparam int SQN = `BSK_SQ_N;
  localparam int SLW = `BSK_DR_SLOT_W;
  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int WATCH_CYCLES = 200;
  localparam logic [PA-1:0] GOOD_ADDR = 48'h0000_8000_0040;
  localparam logic [PA-1:0] SQUASHED_ADDR = 48'h0000_8000_0100;
  localparam logic [PA-1:0] DEVICE_ADDR = 48'h0000_0000_1008;

  logic clk;
  logic rst_n;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SQ slot contents as the fill read sees them
  logic [`BSK_OP_W-1:0] slot_op[SQN];
  logic [`BSK_SIZE_W-1:0] slot_size[SQN];
  logic [PA-1:0] slot_paddr[SQN];
  logic slot_uncached[SQN];
  logic [63:0] slot_data[SQN];

  // Design ports
  logic [SSN-1:0] elig_ssn;
  logic [SSN-1:0] ssn_complete;
  wire sbf_rd_en;
  wire [SSN-1:0] sbf_rd_ssn;
  logic [`BSK_OP_W-1:0] sbf_op;
  logic [`BSK_SIZE_W-1:0] sbf_size;
  logic [PA-1:0] sbf_paddr;
  logic sbf_uncached;
  logic [63:0] sbf_data;
  wire [1:0] dr_req_valid;
  wire [2*LINE-1:0] dr_req_line;
  wire [2*SLW-1:0] dr_req_slot;
  wire [1:0] dr_wr_valid;
  wire [2*SLW-1:0] dr_wr_slot;
  wire [5:0] dr_wr_bank;
  wire [127:0] dr_wr_data;
  wire [15:0] dr_wr_mask;
  wire [2*SLOTS-1:0] dr_release;
  wire uc_valid;
  wire [PA-1:0] uc_addr;
  wire [`BSK_SIZE_W-1:0] uc_size;
  wire [63:0] uc_data;
  wire [7:0] uc_mask;
  wire cmp_valid;
  wire [SSN-1:0] cmp_ssn;
  wire l1_ssn_valid;
  wire [SSN-1:0] l1_ssn;
  wire full;
  wire bus_error;

  bsk_sb u_sb (
      .clk             (clk),
      .rst_n           (rst_n),
      .elig_ssn        (elig_ssn),
      .ssn_complete    (ssn_complete),
      .m_sbf_rd_en     (sbf_rd_en),
      .m_sbf_rd_ssn    (sbf_rd_ssn),
      .m_sbf_op        (sbf_op),
      .m_sbf_size      (sbf_size),
      .m_sbf_paddr     (sbf_paddr),
      .m_sbf_paddr2    (sbf_paddr),
      .m_sbf_split     (1'b0),
      .m_sbf_uncached  (sbf_uncached),
      .m_sbf_data      (sbf_data),
      .m_dr_req_valid  (dr_req_valid),
      .m_dr_req_line   (dr_req_line),
      .m_dr_req_slot   (dr_req_slot),
      .m_dr_grant_valid(2'b00),
      .m_dr_grant_way  (6'd0),
      .m_dr_grant_error(2'b00),
      .m_dr_wr_valid   (dr_wr_valid),
      .m_dr_wr_slot    (dr_wr_slot),
      .m_dr_wr_bank    (dr_wr_bank),
      .m_dr_wr_data    (dr_wr_data),
      .m_dr_wr_mask    (dr_wr_mask),
      .m_dr_wr_ready   (2'b00),
      .m_dr_release    (dr_release),
      .m_uc_valid      (uc_valid),
      .m_uc_ready      (1'b0),
      .m_uc_addr       (uc_addr),
      .m_uc_size       (uc_size),
      .m_uc_data       (uc_data),
      .m_uc_mask       (uc_mask),
      .m_uc_done_valid (1'b0),
      .m_uc_done_error (1'b0),
      .cmp_valid       (cmp_valid),
      .cmp_ssn         (cmp_ssn),
      .l1_ssn_valid    (l1_ssn_valid),
      .l1_ssn          (l1_ssn),
      .full            (full),
      .bus_error       (bus_error)
  );

  // Answer the fill read one cycle later by slot bits, as the SQ does
  always @(posedge clk) begin
    if (sbf_rd_en) begin
      sbf_op       <= slot_op[sbf_rd_ssn[`BSK_SQ_IDX_W-1:0]];
      sbf_size     <= slot_size[sbf_rd_ssn[`BSK_SQ_IDX_W-1:0]];
      sbf_paddr    <= slot_paddr[sbf_rd_ssn[`BSK_SQ_IDX_W-1:0]];
      sbf_uncached <= slot_uncached[sbf_rd_ssn[`BSK_SQ_IDX_W-1:0]];
      sbf_data     <= slot_data[sbf_rd_ssn[`BSK_SQ_IDX_W-1:0]];
    end
  end

  int errors = 0;

  task automatic write_slot(int ssn, logic [`BSK_OP_W-1:0] op, logic [PA-1:0] paddr,
                            logic uncached);
    slot_op[ssn%SQN] = op;
    slot_size[ssn%SQN] = 2'd3;
    slot_paddr[ssn%SQN] = paddr;
    slot_uncached[ssn%SQN] = uncached;
    slot_data[ssn%SQN] = {$urandom, $urandom};
  endtask

  // Run one case: SSN 1 is an SC that fails, SSN 2 a cached store
  // The atomics unit completes the SC while DSC off holds eligibility at 0.
  // Dispatch then reuses slot 1 for SSN 1 + SQN, which a rollback squashes.
  task automatic run_case(string name, logic squashed_uncached);
    logic [PA-1:0] squashed_addr;
    bit good_seen;
    int errors_before;
    errors_before = errors;
    squashed_addr = squashed_uncached ? DEVICE_ADDR : SQUASHED_ADDR;
    $display("case %s: start", name);

    // Reset with every slot holding a plain store
    rst_n = 1'b0;
    elig_ssn = '0;
    ssn_complete = '0;
    for (int slot = 0; slot < SQN; slot++) write_slot(slot, `BSK_OP_STORE, GOOD_ADDR, 1'b0);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Complete the failed SC ahead of eligibility
    write_slot(1, `BSK_OP_SC, GOOD_ADDR, 1'b0);
    write_slot(2, `BSK_OP_STORE, GOOD_ADDR, 1'b0);
    repeat (2) @(posedge clk);
    #1;
    ssn_complete = SSN'(1);
    repeat (4) @(posedge clk);
    #1;

    // Hand slot 1 to the squashed store
    write_slot(1 + SQN, `BSK_OP_STORE, squashed_addr, squashed_uncached);
    $display("case %s: SC 1 complete, slot 1 holds a squashed store to %h", name, squashed_addr);

    // Retire the checkpoint, making SSN 1 and 2 eligible
    elig_ssn = SSN'(2);

    // Watch the drain and uncached ports
    good_seen = 1'b0;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      for (int lane = 0; lane < 2; lane++) begin
        if (dr_req_valid[lane]) begin
          if (dr_req_line[lane*LINE+:LINE] == squashed_addr[PA-1:`BSK_ADDR_LINE_LSB]) begin
            $display("case %s: ERROR lane %0d asks for line %h of the squashed store", name, lane,
                     dr_req_line[lane*LINE+:LINE]);
            errors++;
            cycle = WATCH_CYCLES;
          end else if (dr_req_line[lane*LINE+:LINE] == GOOD_ADDR[PA-1:`BSK_ADDR_LINE_LSB]) begin
            good_seen = 1'b1;
          end
        end
      end
      if (uc_valid) begin
        $display("case %s: ERROR uncached write to %h of the squashed store", name, uc_addr);
        errors++;
        cycle = WATCH_CYCLES;
      end
    end
    if (!good_seen && errors == errors_before) begin
      $display("case %s: ERROR store 2 never asked for its line", name);
      errors++;
    end
    $display("case %s: done, %0d errors so far", name, errors);
  endtask

  initial begin
    sbf_op = '0;
    sbf_size = '0;
    sbf_paddr = '0;
    sbf_uncached = 1'b0;
    sbf_data = '0;
    run_case("cached", 1'b0);
    run_case("device", 1'b1);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
