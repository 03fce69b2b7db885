// Commit-point wait report test

`include "bsk_defines.vh"

module tb_bsk_verify_wait;

  localparam int SSN = `BSK_SSN_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int CKW = `BSK_CKPT_W;
  localparam int VLDW = `BSK_VLD_W;
  localparam int SLOTS = `BSK_DISP_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int errors;
  int checks;
  always @(posedge clk) cycle++;

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Stimulus
  logic rb_valid;
  logic running;
  logic rbq_valid;
  logic [LQP-1:0] lq_commit;
  logic [SSN-1:0] ssn_verify;
  logic [SSN-1:0] ssn_complete;
  logic [LQP-1:0] cons_lq;
  logic [SLOTS-1:0] disp_lq_alloc;
  logic [SLOTS*LQP-1:0] disp_lq_ptr;
  logic [SLOTS*SSN-1:0] disp_ssn_older;
  logic [SLOTS*CKW-1:0] disp_ckpt;
  logic [SLOTS*`BSK_OP_W-1:0] disp_op;
  logic [SLOTS*`BSK_AUX_W-1:0] disp_aux;
  logic l0_present;
  logic take_l0;
  logic [VLDW-1:0] l0_class;
  logic l0_release;
  logic [LQP-1:0] l0_ptr;
  logic [SSN-1:0] l0_ssn_older;
  logic [CKW-1:0] l0_ckpt;
  logic l1_present;
  logic take_l1;
  logic [VLDW-1:0] l1_class;
  logic l1_release;
  logic [LQP-1:0] l1_ptr;
  logic [SSN-1:0] l1_ssn_older;
  logic [CKW-1:0] l1_ckpt;
  logic decide_perform;
  logic [LQP-1:0] at_ptr;
  logic [SSN-1:0] at_ssn_older;
  logic [CKW-1:0] at_ckpt;
  logic at_busy;
  logic at_performed;
  logic rx_waiting;
  logic [LQP-1:0] rx_wait_ptr;
  logic [SSN-1:0] rx_wait_ssn_older;
  logic [CKW-1:0] rx_wait_ckpt;
  logic split_req;

  wire wait_valid;
  wire wait_complete;
  wire wait_load;
  wire [SSN-1:0] wait_ssn_older;
  wire [CKW-1:0] wait_ckpt;
  wire [LQP-1:0] wait_ptr;
  wire split_now;

  bsk_verify_wait dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rb_valid         (rb_valid),
      .running          (running),
      .rbq_valid        (rbq_valid),
      .lq_commit        (lq_commit),
      .ssn_verify       (ssn_verify),
      .ssn_complete     (ssn_complete),
      .cons_lq          (cons_lq),
      .disp_lq_alloc    (disp_lq_alloc),
      .disp_lq_ptr      (disp_lq_ptr),
      .disp_ssn_older   (disp_ssn_older),
      .disp_ckpt        (disp_ckpt),
      .disp_op          (disp_op),
      .disp_aux         (disp_aux),
      .l0_present       (l0_present),
      .take_l0          (take_l0),
      .l0_class         (l0_class),
      .l0_release       (l0_release),
      .l0_ptr           (l0_ptr),
      .l0_ssn_older     (l0_ssn_older),
      .l0_ckpt          (l0_ckpt),
      .l1_present       (l1_present),
      .take_l1          (take_l1),
      .l1_class         (l1_class),
      .l1_release       (l1_release),
      .l1_ptr           (l1_ptr),
      .l1_ssn_older     (l1_ssn_older),
      .l1_ckpt          (l1_ckpt),
      .decide_perform   (decide_perform),
      .at_ptr           (at_ptr),
      .at_ssn_older     (at_ssn_older),
      .at_ckpt          (at_ckpt),
      .at_busy          (at_busy),
      .at_performed     (at_performed),
      .rx_waiting       (rx_waiting),
      .rx_wait_ptr      (rx_wait_ptr),
      .rx_wait_ssn_older(rx_wait_ssn_older),
      .rx_wait_ckpt     (rx_wait_ckpt),
      .wait_valid       (wait_valid),
      .wait_complete    (wait_complete),
      .wait_load        (wait_load),
      .wait_ssn_older   (wait_ssn_older),
      .wait_ckpt        (wait_ckpt),
      .wait_ptr         (wait_ptr),
      .split_req        (split_req),
      .split_now        (split_now)
  );

  // Quiet every input
  task automatic idle();
    rb_valid = 1'b0;
    running = 1'b1;
    rbq_valid = 1'b0;
    disp_lq_alloc = '0;
    disp_lq_ptr = '0;
    disp_ssn_older = '0;
    disp_ckpt = '0;
    disp_op = '0;
    disp_aux = '0;
    l0_present = 1'b0;
    take_l0 = 1'b0;
    l0_class = `BSK_VLD_CHECK;
    l0_release = 1'b0;
    l0_ptr = '0;
    l0_ssn_older = '0;
    l0_ckpt = '0;
    l1_present = 1'b0;
    take_l1 = 1'b0;
    l1_class = `BSK_VLD_CHECK;
    l1_release = 1'b0;
    l1_ptr = '0;
    l1_ssn_older = '0;
    l1_ckpt = '0;
    decide_perform = 1'b0;
    at_ptr = '0;
    at_ssn_older = '0;
    at_ckpt = '0;
    at_busy = 1'b0;
    at_performed = 1'b0;
    rx_waiting = 1'b0;
    rx_wait_ptr = '0;
    rx_wait_ssn_older = '0;
    rx_wait_ckpt = '0;
    split_req = 1'b0;
  endtask

  // Drop the kept record with a rollback
  task automatic flush();
    idle();
    rb_valid = 1'b1;
    @(posedge clk);
    #1 rb_valid = 1'b0;
  endtask

  // Place the commit point and the completed stores
  task automatic commit_at(input logic [LQP-1:0] ptr, input logic [SSN-1:0] older,
                           input logic [SSN-1:0] complete);
    cons_lq = ptr;
    lq_commit = ptr;
    ssn_verify = older;
    ssn_complete = complete;
  endtask

  // Show a record on port 0 for one cycle, then hold it back
  task automatic show_l0(input logic [VLDW-1:0] class_value, input logic release_bit,
                         input logic [LQP-1:0] ptr, input logic [SSN-1:0] older,
                         input logic [CKW-1:0] ckpt);
    l0_present = 1'b1;
    l0_class = class_value;
    l0_release = release_bit;
    l0_ptr = ptr;
    l0_ssn_older = older;
    l0_ckpt = ckpt;
    @(posedge clk);
    #1;
  endtask

  task automatic expect_wait(input string name, input logic valid, input logic complete,
                             input logic load, input logic [LQP-1:0] ptr,
                             input logic [SSN-1:0] older, input logic [CKW-1:0] ckpt);
    checks++;
    if (wait_valid !== valid || (valid && (wait_complete !== complete || wait_load !== load)))
      fail($sformatf(
           "%s: wait_valid %b wait_complete %b wait_load %b, expected %b %b %b",
           name,
           wait_valid,
           wait_complete,
           wait_load,
           valid,
           complete,
           load
           ));
    else if (valid && (wait_ptr !== ptr || wait_ssn_older !== older || wait_ckpt !== ckpt))
      fail($sformatf(
           "%s: wait at ptr %h ssn_older %h ckpt %0d, expected %h %h %0d",
           name,
           wait_ptr,
           wait_ssn_older,
           wait_ckpt,
           ptr,
           older,
           ckpt
           ));
    else
      $display(
          "[wait] %s: wait_valid %b wait_complete %b wait_load %b",
          name,
          wait_valid,
          wait_complete,
          wait_load
      );
  endtask

  initial begin
    idle();
    commit_at('0, '0, '0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // LR with rl behind incomplete stores of its checkpoint
    flush();
    commit_at(LQP'(6'h20), SSN'(16'h015e), SSN'(16'h015b));
    show_l0(`BSK_VLD_CHECK, 1'b1, LQP'(6'h20), SSN'(16'h015e), CKW'(7));
    expect_wait("LR rl, stores incomplete", 1'b1, 1'b1, 1'b0, LQP'(6'h20), SSN'(16'h015e), CKW'(7));

    // Request SPLIT there
    split_req = 1'b1;
    #1;
    checks++;
    if (split_now !== 1'b1) fail("split_now low at an LR with rl");
    split_req = 1'b0;

    // Report nothing once the stores have completed
    ssn_complete = SSN'(16'h015e);
    #1;
    expect_wait("LR rl, stores complete", 1'b0, 1'b0, 1'b0, '0, '0, '0);

    // LR without rl waits as a load only
    flush();
    commit_at(LQP'(6'h21), SSN'(16'h0160), SSN'(16'h015b));
    show_l0(`BSK_VLD_CHECK, 1'b0, LQP'(6'h21), SSN'(16'h0160), CKW'(3));
    expect_wait("LR without rl", 1'b1, 1'b0, 1'b1, LQP'(6'h21), SSN'(16'h0160), CKW'(3));

    // LR with rl still waiting for its result
    flush();
    commit_at(LQP'(6'h22), SSN'(16'h0161), SSN'(16'h015b));
    show_l0(`BSK_VLD_WAIT, 1'b1, LQP'(6'h22), SSN'(16'h0161), CKW'(4));
    expect_wait("LR rl without result", 1'b1, 1'b0, 1'b1, LQP'(6'h22), SSN'(16'h0161), CKW'(4));

    // Reclassify the LR once its DATA result is read again
    show_l0(`BSK_VLD_CHECK, 1'b1, LQP'(6'h22), SSN'(16'h0161), CKW'(4));
    expect_wait("LR rl after its result", 1'b1, 1'b1, 1'b0, LQP'(6'h22), SSN'(16'h0161), CKW'(4));

    // LR with rl dispatched right at the consume point
    flush();
    commit_at(LQP'(6'h28), SSN'(16'h0166), SSN'(16'h015b));
    disp_lq_alloc[0] = 1'b1;
    disp_lq_ptr[0+:LQP] = LQP'(6'h28);
    disp_ssn_older[0+:SSN] = SSN'(16'h0166);
    disp_ckpt[0+:CKW] = CKW'(8);
    disp_op[0+:`BSK_OP_W] = `BSK_OP_LR;
    disp_aux[`BSK_AUX_RL] = 1'b1;
    @(posedge clk);
    #1 disp_lq_alloc = '0;
    expect_wait("LR rl at dispatch", 1'b1, 1'b0, 1'b1, LQP'(6'h28), SSN'(16'h0166), CKW'(8));
    show_l0(`BSK_VLD_WAIT, 1'b1, LQP'(6'h28), SSN'(16'h0166), CKW'(8));
    show_l0(`BSK_VLD_CHECK, 1'b1, LQP'(6'h28), SSN'(16'h0166), CKW'(8));
    expect_wait("LR rl read back with DATA", 1'b1, 1'b1, 1'b0, LQP'(6'h28), SSN'(16'h0166),
                CKW'(8));

    // LR with rl behind a load taken in the same cycle
    flush();
    commit_at(LQP'(6'h24), SSN'(16'h0162), SSN'(16'h015b));
    l1_present = 1'b1;
    take_l0 = 1'b1;
    l1_class = `BSK_VLD_CHECK;
    l1_release = 1'b1;
    l1_ptr = LQP'(6'h24);
    l1_ssn_older = SSN'(16'h0162);
    l1_ckpt = CKW'(5);
    show_l0(`BSK_VLD_CHECK, 1'b0, LQP'(6'h23), SSN'(16'h0162), CKW'(5));
    expect_wait("LR rl on port 1", 1'b1, 1'b1, 1'b0, LQP'(6'h24), SSN'(16'h0162), CKW'(5));

    // FENCE W,R
    flush();
    commit_at(LQP'(6'h25), SSN'(16'h0163), SSN'(16'h015b));
    show_l0(`BSK_VLD_FENCE_WAIT, 1'b0, LQP'(6'h25), SSN'(16'h0163), CKW'(6));
    expect_wait("FENCE W,R", 1'b1, 1'b1, 1'b0, LQP'(6'h25), SSN'(16'h0163), CKW'(6));

    // LR re-executed by the SSBF
    flush();
    commit_at(LQP'(6'h26), SSN'(16'h0164), SSN'(16'h015b));
    rx_waiting = 1'b1;
    rx_wait_ptr = LQP'(6'h26);
    rx_wait_ssn_older = SSN'(16'h0164);
    rx_wait_ckpt = CKW'(2);
    #1;
    expect_wait("re-executed LR", 1'b1, 1'b1, 1'b0, LQP'(6'h26), SSN'(16'h0164), CKW'(2));

    // SC or AMO handed to the atomics unit
    flush();
    commit_at(LQP'(6'h27), SSN'(16'h0165), SSN'(16'h015b));
    decide_perform = 1'b1;
    at_ptr = LQP'(6'h27);
    at_ssn_older = SSN'(16'h0165);
    at_ckpt = CKW'(1);
    @(posedge clk);
    #1 decide_perform = 1'b0;
    at_busy = 1'b1;
    #1;
    expect_wait("SC or AMO", 1'b1, 1'b1, 1'b0, LQP'(6'h27), SSN'(16'h0165), CKW'(1));

    idle();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
