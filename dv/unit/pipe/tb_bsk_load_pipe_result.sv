// Load pipe final result and operand read test

`include "bsk_defines.vh"

module tb_bsk_load_pipe_result;

  localparam int SSN = `BSK_SSN_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LQP = `BSK_LQ_PTR_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int errors;
  always @(posedge clk) begin
    cycle++;
    if (cycle > 100000) $fatal(1, "watchdog expired");
  end

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Stimulus
  logic s_ld_valid = 1'b0;
  logic s_rx_valid = 1'b0;
  logic s_pr_valid = 1'b0;
  logic [LQI-1:0] s_pr_lq_idx;
  logic s_pr_fault;
  logic [3:0] s_pr_cause;
  logic [63:0] s_pr_data;
  logic s_pr_report;
  logic s_sqf_valid = 1'b0;
  logic l1_s4_kept = 1'b0;
  logic [SSN-1:0] s_sqf_ssn;
  logic rb_valid = 1'b0;
  logic [LQP-1:0] rb_lq_ptr;
  logic [LQP-1:0] rb_old_lq_ptr;

  // Observed
  logic s_ld_ready;
  logic s_rx_ready;
  logic s_pr_ready;
  logic m_ldr_valid;
  logic [LQI-1:0] m_ldr_lq_idx;
  logic [1:0] m_ldr_status;
  logic [63:0] m_ldr_data;
  logic [3:0] m_ldr_cause;
  logic m_rxr_valid;
  logic m_fw_rd_en;
  logic [SSN-1:0] m_fw_rd_ssn;
  logic m_exe_valid;
  logic [LQI-1:0] m_exe_lq_idx;
  logic [1:0] m_exe_status;
  logic [63:0] m_exe_value;
  logic [3:0] m_exe_cause;
  logic m_tlb_valid;
  logic m_l1_s1_valid;
  logic m_l1_s3_rd_valid;
  logic m_l1_s3_miss_valid;

  bsk_load_pipe #(
      .PIPE(0)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_ld_valid         (s_ld_valid),
      .s_ld_ready         (s_ld_ready),
      .s_ld_lq_idx        ('0),
      .s_ld_op            (`BSK_OP_LOAD),
      .s_ld_size          (2'd3),
      .s_ld_signed        (1'b0),
      .s_ld_ssn_older     ('0),
      .s_ld_pred_hit      (1'b0),
      .s_ld_pred_ssn      ('0),
      .s_ld_base          ('0),
      .s_ld_imm           ('0),
      .s_ld_asid          ('0),
      .m_ldr_valid        (m_ldr_valid),
      .m_ldr_lq_idx       (m_ldr_lq_idx),
      .m_ldr_status       (m_ldr_status),
      .m_ldr_data         (m_ldr_data),
      .m_ldr_cause        (m_ldr_cause),
      .m_ldr_wake         (),
      .m_ldr_wake_arg     (),
      .s_rx_valid         (s_rx_valid),
      .s_rx_ready         (s_rx_ready),
      .s_rx_lq_idx        ('0),
      .s_rx_size          (2'd3),
      .s_rx_signed        (1'b0),
      .s_rx_paddr         ('0),
      .s_rx_paddr2        ('0),
      .s_rx_split         (1'b0),
      .s_rx_value         ('0),
      .m_rxr_valid        (m_rxr_valid),
      .m_rxr_lq_idx       (),
      .m_rxr_status       (),
      .m_rxr_value        (),
      .s_pr_valid         (s_pr_valid),
      .s_pr_ready         (s_pr_ready),
      .s_pr_lq_idx        (s_pr_lq_idx),
      .s_pr_fault         (s_pr_fault),
      .s_pr_cause         (s_pr_cause),
      .s_pr_data          (s_pr_data),
      .s_pr_report        (s_pr_report),
      .s_sqf_valid        (s_sqf_valid),
      .s_sqf_ssn          (s_sqf_ssn),
      .m_tlb_valid        (m_tlb_valid),
      .m_tlb_va           (),
      .m_tlb_store        (),
      .m_tlb_atomic       (),
      .m_tlb_len          (),
      .m_tlb_hit          (1'b0),
      .m_tlb_miss         (1'b0),
      .m_tlb_pa           ('0),
      .m_tlb_fault        (1'b0),
      .m_tlb_cause        ('0),
      .m_tlb_chk_fault    (1'b0),
      .m_tlb_chk_cause    ('0),
      .m_tlb_uncached     (1'b0),
      .m_l1_s1_valid      (m_l1_s1_valid),
      .m_l1_s1_set        (),
      .m_l1_s2_valid      (),
      .m_l1_s2_ptag       (),
      .m_l1_s2_hit        (1'b0),
      .m_l1_s2_way        ('0),
      .m_l1_s2_mshr_hit   (1'b0),
      .m_l1_s2_mshr_id    ('0),
      .m_l1_s2_err        (1'b0),
      .m_l1_s3_rd_valid   (m_l1_s3_rd_valid),
      .m_l1_s3_set        (),
      .m_l1_s3_way        (),
      .m_l1_s3_bank       (),
      .m_l1_s3_grant      (1'b0),
      .m_l1_s3_miss_valid (m_l1_s3_miss_valid),
      .m_l1_s3_miss_line  (),
      .m_l1_s3_miss_unique(),
      .m_l1_s3_lq_idx     (),
      .m_l1_s3_miss_ack   (1'b0),
      .m_l1_s3_miss_id    ('0),
      .m_l1_s4_data       ({$urandom, $urandom}),
      .m_l1_s4_kept       (l1_s4_kept),
      .m_l1_s4_cancel     (1'b0),
      .m_fw_rd_en         (m_fw_rd_en),
      .m_fw_rd_ssn        (m_fw_rd_ssn),
      .m_fw_ssn_match     (1'b1),
      .m_fw_addr_valid    (1'b1),
      .m_fw_data_valid    (1'b1),
      .m_fw_op            (`BSK_OP_STORE),
      .m_fw_size          (2'd3),
      .m_fw_paddr         ('0),
      .m_fw_split         (1'b0),
      .m_fw_data          ({$urandom, $urandom}),
      .m_fw_fault         (1'b0),
      .m_exe_valid        (m_exe_valid),
      .m_exe_lq_idx       (m_exe_lq_idx),
      .m_exe_status       (m_exe_status),
      .m_exe_paddr        (),
      .m_exe_paddr2       (),
      .m_exe_split        (),
      .m_exe_nvul_ssn     (),
      .m_exe_nvul_evt     (),
      .m_exe_value        (m_exe_value),
      .m_exe_cause        (m_exe_cause),
      .m_exe_uncached     (),
      .ssn_complete       ('0),
      .evt_count          ('0),
      .mode_ssbd          (1'b1),
      .mode_dsc_off       (1'b0),
      .rb_valid           (rb_valid),
      .rb_lq_ptr          (rb_lq_ptr),
      .rb_old_lq_ptr      (rb_old_lq_ptr),
      .lq_head            ('0),
      .lq_tail            (LQP'(1 << LQI)),
      .wake_st_valid      (2'b00),
      .wake_st_ssn        ('0),
      .wake_fill_valid    (1'b0),
      .wake_fill_mshr     ('0),
      .wake_tlb           (1'b0),
      .m_mark_lq_idx      (),
      .s_mark             (1'b0),
      .pred_miss          (),
      .forward            (),
      .delay              ()
  );

  // Expected results, four cycles after the result is taken
  typedef struct {
    int due;
    logic [LQI-1:0] idx;
    bit fault;
    logic [3:0] cause;
    logic [63:0] data;
    bit report;
  } result_t;

  result_t pending[$];
  int written;
  int reported;
  int written_kept;
  bit kept_s4;

  function automatic bit squashes(input logic [LQI-1:0] idx);
    logic [LQI-1:0] distance = idx - rb_lq_ptr[LQI-1:0];
    logic [LQP-1:0] span = rb_old_lq_ptr - rb_lq_ptr;
    return rb_valid && {1'b0, distance} < span;
  endfunction

  // Check the pipe outputs at every falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      automatic bit due_now = pending.size() != 0 && pending[0].due == cycle;
      result_t r;

      // Take, squash and retire expectations
      foreach (pending[i]) if (squashes(pending[i].idx)) pending[i].report = 0;
      if (s_pr_valid && s_pr_ready) begin
        r.due = cycle + 4;
        r.idx = s_pr_lq_idx;
        r.fault = s_pr_fault;
        r.cause = s_pr_cause;
        r.data = s_pr_data;
        r.report = s_pr_report && !squashes(s_pr_lq_idx);
        pending.push_back(r);
      end

      if (m_tlb_valid || m_l1_s1_valid || m_l1_s3_rd_valid || m_l1_s3_miss_valid || m_rxr_valid)
        fail("a final result or operand read reached the DTLB or the L1");
      if (s_sqf_valid && (!m_fw_rd_en || m_fw_rd_ssn != s_sqf_ssn)) fail("operand read not sent");
      if (!s_sqf_valid && m_fw_rd_en) fail("forwarding read without a request");
      if ((s_sqf_valid || s_pr_valid || s_rx_valid) && s_ld_ready) fail("issue not held back");

      if (due_now) begin
        r = pending.pop_front();
        if (!m_exe_valid || m_exe_lq_idx != r.idx ||
            m_exe_status != (r.fault ? `BSK_RES_FAULT : `BSK_RES_DATA) || m_exe_value != r.data)
          fail($sformatf("LQ write of %0d: valid %0b idx %0d status %0d value %h", r.idx,
                         m_exe_valid, m_exe_lq_idx, m_exe_status, m_exe_value));
        if (r.fault && m_exe_cause != r.cause) fail("LQ write cause");
        if (m_ldr_valid != r.report) fail($sformatf("result reported %0b, expected %0b",
                                                    m_ldr_valid, r.report));
        if (m_ldr_valid && (m_ldr_lq_idx != r.idx || m_ldr_data != r.data ||
                            m_ldr_status != (r.fault ? `BSK_RES_FAULT : `BSK_RES_DATA) ||
                            (r.fault && m_ldr_cause != r.cause)))
          fail("reported result differs");
        written++;
        if (m_ldr_valid) reported++;
        if (kept_s4) written_kept++;
      end else if (m_exe_valid || m_ldr_valid) begin
        fail("result with nothing due");
      end
      kept_s4 = l1_s4_kept;
    end
  end

  // Drive one random cycle of stimulus at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      s_pr_valid  <= $urandom_range(2) != 0;
      s_pr_lq_idx <= LQI'($urandom_range(7) * 2);
      s_pr_fault  <= $urandom_range(4) == 0;
      s_pr_cause  <= 4'($urandom);
      s_pr_data   <= {$urandom, $urandom};
      s_pr_report <= $urandom_range(4) != 0;
      s_sqf_valid <= $urandom_range(5) == 0;
      s_sqf_ssn   <= SSN'($urandom);
      l1_s4_kept  <= $urandom_range(1) != 0;
      s_ld_valid  <= 1'b0;
      rb_valid    <= $urandom_range(7) == 0;
      rb_lq_ptr   <= LQP'($urandom_range(15));
      rb_old_lq_ptr <= LQP'($urandom_range(15) + 8);
    end
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int step = 1; step <= 4; step++) begin
      repeat (5000) @(negedge clk);
      $display("cycle %0d: %0d final results written, %0d reported", cycle, written, reported);
    end
    $display("%0d final results written, %0d reported", written, reported);
    $display("%0d written after a cycle with m_l1_s4_kept high", written_kept);
    if (written < 5000 || reported < 2000 || written == reported)
      fail("too few results, or none kept from the core");
    if (written_kept < 1000) fail("too few results with m_l1_s4_kept high");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
