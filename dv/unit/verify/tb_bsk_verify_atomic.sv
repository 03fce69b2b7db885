// Verify pipe test of performed operations and LR ordering

`include "bsk_defines.vh"

module tb_bsk_verify_atomic;

  localparam int SSN = `BSK_SSN_W;
  localparam int EVT = `BSK_EVT_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int PA = `BSK_PA_W;
  localparam int XLEN = `BSK_XLEN;
  localparam int GRAN_W = `BSK_GRAN_W;
  localparam int OPS = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int errors;
  always @(posedge clk) begin
    cycle++;
    if (cycle > 200000) $fatal(1, "watchdog expired");
  end

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic logic ssn_older(logic [SSN-1:0] a, logic [SSN-1:0] b);
    logic [SSN-1:0] diff = b - a;
    return (diff != '0) && !diff[SSN-1];
  endfunction

  // Program, one entry per LQ operation and per store
  typedef struct {
    logic [2:0] op;
    logic [7:0] aux;
    logic [LQP-1:0] ptr;
    logic [SSN-1:0] ssn;
    logic [SSN-1:0] ssn_older;
    bit in_lq;
    bit in_sq;
  } prog_t;

  prog_t prog[OPS];
  int lq_op[int];
  int sq_op[int];
  int lq_count;
  int sq_count;

  // Each operation has a granule of its own, so SSBF reads name the operation
  function automatic logic [PA-1:0] op_pa(int index);
    return 48'h0000_8000_0000 + 48'(index * 8);
  endfunction

  // Tracker and horizon
  logic [LQP-1:0] lq_tail;
  logic [LQP-1:0] lq_commit;
  logic [SSN-1:0] ssn_dispatch;
  logic [SSN-1:0] ssn_verify;
  logic [SSN-1:0] ssn_complete;
  logic rb_valid;
  logic [LQP-1:0] rb_lq_ptr;
  logic [LQP-1:0] rb_old_lq_ptr;
  logic [SSN-1:0] rb_ssn;

  // LQ and SQ reads
  wire [1:0] lqv_rd_en;
  wire [2*LQI-1:0] lqv_rd_idx;
  logic [1:0] lqv_done;
  logic [5:0] lqv_op;
  logic [3:0] lqv_size;
  logic [15:0] lqv_aux;
  logic [2*SSN-1:0] lqv_ssn_older;
  logic [3:0] lqv_status;
  logic [2*PA-1:0] lqv_paddr;
  logic [2*XLEN-1:0] lqv_value;
  wire sqv_rd_en;
  wire [SSN-1:0] sqv_rd_ssn;
  logic sqv_addr_valid;
  logic sqv_data_valid;
  logic [2:0] sqv_op;
  logic [PA-1:0] sqv_paddr;

  // SSBF stand-in, every stamp older than every nvul
  wire [1:0] ssbf_rd_valid;
  wire [2*GRAN_W-1:0] ssbf_rd_gran;
  wire ssbf_gw_valid;
  wire [GRAN_W-1:0] ssbf_gw_gran;
  wire [SSN-1:0] ssbf_gw_ssn;

  // Atomics stand-in
  wire at_start;
  wire [LQP-1:0] at_start_ptr;
  wire [2:0] at_start_op;
  wire [SSN-1:0] at_start_ssn_older;
  wire [PA-1:0] at_start_paddr;
  logic at_busy;
  logic at_commit;
  logic at_commit_store;
  logic at_stamp_valid;
  logic at_rbq_valid;
  logic [1:0] at_rbq_kind;
  logic [LQP-1:0] at_rbq_lq_ptr;
  logic [SSN-1:0] at_rbq_ssn;
  wire lr_commit;
  wire [1:0] ld_commit_n;
  wire st_commit;
  wire performed;
  wire rbq_valid;
  wire [1:0] rbq_kind;
  wire [LQP-1:0] rbq_lq_ptr;
  wire [SSN-1:0] rbq_ssn;

  bsk_verify u_verify (
      .clk               (clk),
      .rst_n             (rst_n),
      .lq_tail           (lq_tail),
      .lq_commit         (lq_commit),
      .ssn_dispatch      (ssn_dispatch),
      .ssn_verify        (ssn_verify),
      .ssn_complete      (ssn_complete),
      .s_hzn_valid       (1'b1),
      .s_hzn_lq_ptr      (lq_tail),
      .s_hzn_ssn         (ssn_dispatch),
      .rb_valid          (rb_valid),
      .rb_lq_ptr         (rb_lq_ptr),
      .rb_old_lq_ptr     (rb_old_lq_ptr),
      .rb_ssn            (rb_ssn),
      .ckpt_rb_valid     (rb_valid),
      .ckpt_rb_id        (4'd0),
      .disp_lq_alloc     ('0),
      .disp_lq_ptr       ('0),
      .disp_ssn_older    ('0),
      .disp_ckpt         ('0),
      .disp_op           ('0),
      .disp_aux          ('0),
      .m_lqv_rd_en       (lqv_rd_en),
      .m_lqv_rd_idx      (lqv_rd_idx),
      .m_lqv_done        (lqv_done),
      .m_lqv_op          (lqv_op),
      .m_lqv_size        (lqv_size),
      .m_lqv_signed      (2'b00),
      .m_lqv_aux         (lqv_aux),
      .m_lqv_pc          ('0),
      .m_lqv_ckpt        ('0),
      .m_lqv_ssn_older   (lqv_ssn_older),
      .m_lqv_status      (lqv_status),
      .m_lqv_paddr       (lqv_paddr),
      .m_lqv_paddr2      (lqv_paddr),
      .m_lqv_split       (2'b00),
      .m_lqv_nvul_ssn    (lqv_ssn_older),
      .m_lqv_nvul_evt    ('0),
      .m_lqv_value       (lqv_value),
      .m_lqv_cause       ('0),
      .m_lqv_uncached    (2'b00),
      .m_sqv_rd_en       (sqv_rd_en),
      .m_sqv_rd_ssn      (sqv_rd_ssn),
      .m_sqv_addr_valid  (sqv_addr_valid),
      .m_sqv_data_valid  (sqv_data_valid),
      .m_sqv_op          (sqv_op),
      .m_sqv_size        (2'd3),
      .m_sqv_ckpt        ('0),
      .m_sqv_paddr       (sqv_paddr),
      .m_sqv_paddr2      (sqv_paddr),
      .m_sqv_split       (1'b0),
      .m_sqv_fault       (1'b0),
      .m_sqv_cause       ('0),
      .m_sqv_tval        ('0),
      .m_ssbf_rd_valid   (ssbf_rd_valid),
      .m_ssbf_rd_gran    (ssbf_rd_gran),
      .m_ssbf_rd_ssn     ('0),
      .m_ssbf_rd_evt     ('0),
      .m_ssbf_gw_valid   (ssbf_gw_valid),
      .m_ssbf_gw_gran    (ssbf_gw_gran),
      .m_ssbf_gw_ssn     (ssbf_gw_ssn),
      .m_rx_valid        (),
      .m_rx_ready        (2'b11),
      .m_rx_lq_idx       (),
      .m_rx_size         (),
      .m_rx_signed       (),
      .m_rx_paddr        (),
      .m_rx_paddr2       (),
      .m_rx_split        (),
      .m_rx_value        (),
      .s_rxr_valid       (2'b00),
      .s_rxr_lq_idx      ('0),
      .s_rxr_status      ('0),
      .s_rxr_value       ('0),
      .s_rxr_wake        ('0),
      .s_rxr_mshr        ('0),
      .wake_fill_valid   (1'b0),
      .wake_fill_mshr    ('0),
      .wake_mshr_free    (1'b0),
      .m_train_valid     (),
      .m_train_pc        (),
      .m_train_ssn_older (),
      .m_train_ssn       (),
      .at_start          (at_start),
      .at_start_ptr      (at_start_ptr),
      .at_start_op       (at_start_op),
      .at_start_size     (),
      .at_start_signed   (),
      .at_start_func     (),
      .at_start_ckpt     (),
      .at_start_ssn_older(at_start_ssn_older),
      .at_start_paddr    (at_start_paddr),
      .at_start_va       (),
      .at_busy           (at_busy),
      .at_commit         (at_commit),
      .at_commit_store   (at_commit_store),
      .at_performed      (at_busy),
      .at_stamp_valid    (at_stamp_valid),
      .at_stamp_gran     (at_start_paddr[PA-1:3]),
      .at_stamp_ssn      (ssn_verify + 1'b1),
      .at_rbq_valid      (at_rbq_valid),
      .at_rbq_kind       (at_rbq_kind),
      .at_rbq_ckpt       ('0),
      .at_rbq_lq_ptr     (at_rbq_lq_ptr),
      .at_rbq_ssn        (at_rbq_ssn),
      .at_rbq_cause      ('0),
      .at_rbq_tval       ('0),
      .lr_commit         (lr_commit),
      .lr_line           (),
      .ld_commit_n       (ld_commit_n),
      .st_commit         (st_commit),
      .performed         (performed),
      .m_rbq_valid       (rbq_valid),
      .m_rbq_kind        (rbq_kind),
      .m_rbq_ckpt        (),
      .m_rbq_lq_ptr      (rbq_lq_ptr),
      .m_rbq_ssn         (rbq_ssn),
      .m_rbq_cause       (),
      .m_rbq_tval        (),
      .rx_started        (),
      .mismatch          (),
      .mode_hold         (1'b0),
      .wait_valid        (),
      .wait_complete     (),
      .wait_load         (),
      .wait_ssn_older    (),
      .wait_ckpt         (),
      .split_req         (1'b0)
  );

  // Answer LQ and SQ reads in the next cycle
  always @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      automatic logic [LQI-1:0] idx = lqv_rd_idx[bank*LQI+:LQI];
      automatic int index = lq_op.exists(idx) ? lq_op[idx] : -1;
      lqv_done[bank] <= 1'b1;
      if (index >= 0) begin
        automatic prog_t p = prog[index];
        automatic bit deferred = p.op == `BSK_OP_AMO || p.op == `BSK_OP_SC || p.op == `BSK_OP_SFENCE ||
            p.aux[7];
        lqv_op[bank*3+:3] <= p.op;
        lqv_size[bank*2+:2] <= 2'd3;
        lqv_aux[bank*8+:8] <= (p.op == `BSK_OP_FENCE) ? 8'h12 : {1'b0, p.aux[6:0]};
        lqv_ssn_older[bank*SSN+:SSN] <= p.ssn_older;
        lqv_status[bank*2+:2] <= deferred ? `BSK_RES_DEFER : `BSK_RES_DATA;
        lqv_paddr[bank*PA+:PA] <= op_pa(index);
        lqv_value[bank*XLEN+:XLEN] <= 64'(index);
      end
    end
    sqv_addr_valid <= 1'b1;
    sqv_data_valid <= 1'b1;
    sqv_op <= sq_op.exists(int'(sqv_rd_ssn)) ? prog[sq_op[int'(sqv_rd_ssn)]].op : `BSK_OP_STORE;
    sqv_paddr <= sq_op.exists(int'(sqv_rd_ssn)) ? op_pa(sq_op[int'(sqv_rd_ssn)]) : '0;
  end

  // Tracker: commit counters, and a store buffer that completes plain stores only
  always @(posedge clk) begin
    if (!rst_n) begin
      lq_commit <= '0;
      ssn_verify <= '0;
      ssn_complete <= '0;
    end else begin
      lq_commit <= lq_commit + LQP'(ld_commit_n);
      ssn_verify <= ssn_verify + SSN'(st_commit);
      if (at_commit_store) begin
        ssn_complete <= ssn_complete + 1'b1;
      end else if (ssn_older(ssn_complete, ssn_verify) && $urandom_range(2) == 0 &&
                   prog[sq_op[int'(ssn_complete + 1'b1)]].op == `BSK_OP_STORE) begin
        ssn_complete <= ssn_complete + 1'b1;
      end
    end
  end

  // Atomics stand-in: wait for older stores, then commit, fault or refetch
  int at_index;
  int at_wait;
  bit fault_once[int];
  always @(posedge clk) begin
    if (!rst_n) begin
      at_busy <= 0;
      at_commit <= 0;
      at_commit_store <= 0;
      at_stamp_valid <= 0;
      at_rbq_valid <= 0;
    end else begin
      at_commit <= 0;
      at_commit_store <= 0;
      at_stamp_valid <= 0;
      at_rbq_valid <= 0;
      if (at_start) begin
        at_busy  <= 1;
        at_index <= lq_op[at_start_ptr[LQI-1:0]];
        at_wait  <= $urandom_range(6);
      end else if (at_busy && !at_commit && !at_rbq_valid) begin
        if (ssn_complete == prog[at_index].ssn_older && at_wait == 0) begin
          automatic bit has_ssn = prog[at_index].op == `BSK_OP_AMO || prog[at_index].op == `BSK_OP_SC;
          if (!fault_once.exists(at_index) && $urandom_range(9) == 0) begin
            fault_once[at_index] = 1;
            at_rbq_valid  <= 1;
            at_rbq_kind   <= `BSK_RBQ_FAULT;
            at_rbq_lq_ptr <= prog[at_index].ptr;
            at_rbq_ssn    <= prog[at_index].ssn_older;
          end else begin
            at_commit <= 1;
            at_commit_store <= has_ssn;
            at_stamp_valid <= has_ssn;
            if (prog[at_index].op == `BSK_OP_SFENCE) begin
              at_rbq_valid  <= 1;
              at_rbq_kind   <= `BSK_RBQ_REFETCH;
              at_rbq_lq_ptr <= prog[at_index].ptr + 1'b1;
              at_rbq_ssn    <= prog[at_index].ssn_older;
            end
          end
        end else if (at_wait != 0) begin
          at_wait <= at_wait - 1;
        end
      end else if (at_commit || at_rbq_valid) begin
        at_busy <= 0;
      end
    end
  end

  // Core stand-in: roll back to the requested position
  always @(posedge clk) begin
    rb_valid <= 1'b0;
    if (rst_n && rbq_valid && !rb_valid && $urandom_range(3) == 0) begin
      rb_valid <= 1'b1;
      rb_lq_ptr <= rbq_lq_ptr;
      rb_old_lq_ptr <= lq_tail;
      rb_ssn <= rbq_ssn;
    end
  end

  // Check the order of commits and of SSBF reads
  int next_commit;
  int committed[int];
  int starts;
  int lr_release_checks;
  int lr_acquire_checks;
  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < int'(ld_commit_n); k++) committed[int'(lq_commit + LQP'(k))] = cycle;

      if (at_start) begin
        automatic int index = lq_op[at_start_ptr[LQI-1:0]];
        starts++;
        if (lq_commit + LQP'(ld_commit_n) != at_start_ptr)
          fail($sformatf("atomic %0d started with LQ commit at %h", index, lq_commit));
        if (ssn_verify + SSN'(st_commit) != prog[index].ssn_older)
          fail($sformatf("atomic %0d started with older SQ operations unverified", index));
        if (at_start_op != prog[index].op || at_start_paddr != op_pa(index))
          fail("atomic handed over with the wrong fields");
      end
      if (at_busy && (ld_commit_n != 0 && !at_commit)) fail("commit while an atomic is held");
      if (at_busy && ssbf_rd_valid != 0) fail("SSBF read while an atomic is held");
      if (performed != at_busy) fail("performed mark not passed through");

      for (int port = 0; port < 2; port++) begin
        if (ssbf_rd_valid[port]) begin
          automatic int index = int'((ssbf_rd_gran[port*GRAN_W+:GRAN_W] - (48'h0000_8000_0000 >> 3)));
          if (index < 0 || index >= OPS) begin
            fail("SSBF read of an unknown granule");
          end else begin
            automatic prog_t p = prog[index];
            // An LR with rl reads only once its older stores are complete
            if (p.op == `BSK_OP_LR && p.aux[`BSK_AUX_RL]) begin
              lr_release_checks++;
              if (ssn_older(ssn_complete, p.ssn_older))
                fail($sformatf("LR %0d with rl verified before older stores completed", index));
            end
            // No load reads behind an LR with aq that has not committed
            for (int older = index - 1; older >= 0 && older >= index - 8; older--) begin
              if (prog[older].op == `BSK_OP_LR && prog[older].aux[`BSK_AUX_AQ]) begin
                lr_acquire_checks++;
                if (!committed.exists(int'(prog[older].ptr)))
                  fail($sformatf("load %0d verified before LR %0d with aq committed", index,
                                 older));
              end
            end
          end
        end
      end
    end
  end

  initial begin
    int ptr = 0;
    int ssn = 1;
    for (int i = 0; i < OPS; i++) begin
      automatic int pick = $urandom_range(99);
      prog[i].aux = 8'h00;
      if (pick < 40) prog[i].op = `BSK_OP_LOAD;
      else if (pick < 60) prog[i].op = `BSK_OP_STORE;
      else if (pick < 75) begin
        prog[i].op = `BSK_OP_LR;
        prog[i].aux = 8'($urandom_range(3) << 4);
      end else if (pick < 85) prog[i].op = `BSK_OP_AMO;
      else if (pick < 90) prog[i].op = `BSK_OP_SC;
      else if (pick < 95) begin
        prog[i].op = `BSK_OP_LOAD;
        prog[i].aux = 8'h80;
      end else if (pick < 98) prog[i].op = `BSK_OP_SFENCE;
      else prog[i].op = `BSK_OP_FENCE;
      prog[i].in_lq = prog[i].op != `BSK_OP_STORE;
      prog[i].in_sq = prog[i].op == `BSK_OP_STORE || prog[i].op == `BSK_OP_AMO ||
          prog[i].op == `BSK_OP_SC;
      prog[i].ssn_older = SSN'(ssn - 1);
      if (prog[i].in_sq) begin
        prog[i].ssn = SSN'(ssn);
        sq_op[ssn] = i;
        ssn++;
      end
      if (prog[i].in_lq) begin
        prog[i].ptr = LQP'(ptr);
        lq_op[ptr] = i;
        ptr++;
      end
    end
    lq_count = ptr;
    sq_count = ssn - 1;
    lq_tail = LQP'(lq_count);
    ssn_dispatch = SSN'(sq_count);
    rb_valid = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (lq_commit != lq_tail || ssn_verify != ssn_dispatch) begin
      @(negedge clk);
      if (cycle % 200 == 0)
        $display("cycle %0d: %0d of %0d LQ operations committed, %0d atomics", cycle,
                 int'(lq_commit), lq_count, starts);
    end
    $display("%0d LQ operations and %0d SQ operations committed, %0d atomics", lq_count, sq_count,
             starts);
    $display("%0d LR release checks, %0d LR acquire checks", lr_release_checks,
             lr_acquire_checks);
    if (starts == 0 || lr_release_checks == 0 || lr_acquire_checks == 0)
      fail("a case was never reached");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
