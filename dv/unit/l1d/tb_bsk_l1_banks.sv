// L1 bank arbiter mark testbench

`include "bsk_defines.vh"

module tb_bsk_l1_banks;

  localparam int SW = `BSK_L1_SET_W;
  localparam int WW = `BSK_L1_WAY_W;
  localparam int BKW = `BSK_L1_BANK_W;
  localparam int AW = `BSK_L1_WORD_IDX_W;
  localparam int XW = `BSK_XLEN;
  localparam int BW = `BSK_BEAT_W;
  localparam int BANKS = `BSK_L1_BANKS;

  // A mark lives until the end of the 16th cycle after the last refusal of
  // its word, so the fill hold is gone in the 17th.
  localparam int HOLD_LIMIT = 16;

  logic clk;
  logic rst_n;
  logic [1:0] rd_valid;
  logic [2*SW-1:0] rd_set;
  logic [2*WW-1:0] rd_way;
  logic [2*BKW-1:0] rd_bank;
  wire [1:0] rd_grant;
  logic [1:0] maint_valid;
  logic [BANKS-1:0] maint_banks;
  wire load_blocked;
  wire load_starved;

  // Outputs that the mark cases do not look at
  // verilator lint_off UNUSEDSIGNAL
  wire [2*XW-1:0] s4_data;
  wire [1:0] touch_valid;
  wire [BANKS-1:0] maint_taken;
  wire [2*BANKS*XW-1:0] copy_rdata;
  wire drain_lost;
  wire [1:0] bank_wr_grant;
  wire [1:0] bank_rd_grant;
  wire [2*XW-1:0] bank_rd_data;
  wire at_rd_grant;
  wire [XW-1:0] at_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  bsk_l1_banks u_banks (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_lp_s3_rd_valid(rd_valid),
      .s_lp_s3_set     (rd_set),
      .s_lp_s3_way     (rd_way),
      .s_lp_s3_bank    (rd_bank),
      .s_lp_s3_grant   (rd_grant),
      .s_lp_s4_data    (s4_data),
      .touch_valid     (touch_valid),
      .sb_full         (1'b0),
      .drain_urgent    (1'b0),
      .maint_valid     (maint_valid),
      .maint_banks     (maint_banks),
      .maint_yield     (1'b0),
      .maint_taken     (maint_taken),
      .load_blocked    (load_blocked),
      .load_starved    (load_starved),
      .maint_write     (2'b00),
      .maint_addr      ({2 * AW{1'b0}}),
      .maint_wdata     ({2 * BW{1'b0}}),
      .copy_rdata      (copy_rdata),
      .drain_lost      (drain_lost),
      .bank_wr_req     (2'b00),
      .bank_rd_req     (2'b00),
      .bank_sel        ({2 * BKW{1'b0}}),
      .bank_addr       ({2 * AW{1'b0}}),
      .bank_wdata      ({2 * XW{1'b0}}),
      .rmw_busy        (2'b00),
      .bank_wr_grant   (bank_wr_grant),
      .bank_rd_grant   (bank_rd_grant),
      .bank_rd_data    (bank_rd_data),
      .at_rd_req       (1'b0),
      .at_rd_bank      ({BKW{1'b0}}),
      .at_rd_addr      ({AW{1'b0}}),
      .at_rd_grant     (at_rd_grant),
      .at_rd_data      (at_rd_data)
  );

  typedef struct packed {
    logic [SW-1:0]  set;
    logic [WW-1:0]  way;
    logic [BKW-1:0] bank;
  } word_t;

  int cycle;
  int checks;

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  // Drive one cycle of pipe reads and whole-line holds
  // An idle pipe keeps driving the word it is given, as the load pipe does
  // with the fields of its last or squashed load.
  task automatic step(bit [1:0] valid, word_t word0, word_t word1, bit hold_both);
    rd_valid = valid;
    rd_set = {word1.set, word0.set};
    rd_way = {word1.way, word0.way};
    rd_bank = {word1.bank, word0.bank};
    maint_valid = hold_both ? 2'b11 : 2'b00;
    maint_banks = '1;
    #1;
    if (hold_both && (rd_grant & valid) != 2'b00) fail("read granted while both copies are held");
    if (hold_both && !load_blocked) fail("refusal by whole-line holds not reported");
    if (!hold_both && (rd_grant != valid)) fail("read refused with both copies free");
    @(posedge clk);
    cycle++;
    #1;
  endtask

  // Refuse one word twice on a pipe, which sets its mark and then the hold
  task automatic strike(int pipe, word_t word, word_t other);
    repeat (2) begin
      if (pipe == 0) step(2'b01, word, other, 1);
      else step(2'b10, other, word, 1);
    end
    if (!load_starved) fail($sformatf("pipe %0d: no fill hold after a marked refusal", pipe));
  endtask

  // Leave a pipe idle on the given word and expect the hold to end in time
  task automatic idle_release(string name, int pipe, word_t idle_word);
    word_t zero;
    int held;
    zero = '0;
    held = 0;
    while (load_starved) begin
      if (held == HOLD_LIMIT) begin
        fail($sformatf("%s: fill hold still on %0d cycles after the last refusal", name, held + 1));
      end
      if (pipe == 0) step(2'b00, idle_word, zero, 0);
      else step(2'b00, zero, idle_word, 0);
      held++;
    end
    checks++;
    $display("[%0d] %s: fill hold ended %0d cycles after the last refusal", cycle, name, held);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    word_t zero;
    word_t word;
    word_t other;
    zero = '0;
    cycle = 0;
    checks = 0;
    rst_n = 1'b0;
    rd_valid = 2'b00;
    rd_set = '0;
    rd_way = '0;
    rd_bank = '0;
    maint_valid = 2'b00;
    maint_banks = '1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) step(2'b00, zero, zero, 0);

    // Squashed load of word zero, then an idle pipe with zero fields
    for (int pipe = 0; pipe < 2; pipe++) begin
      $display("[%0d] pipe %0d: word 0 refused twice, pipe idle on word 0", cycle, pipe);
      strike(pipe, zero, zero);
      idle_release($sformatf("pipe %0d idle on word 0", pipe), pipe, zero);
    end

    // Squashed load of another word, and the idle pipe keeps its fields
    word  = '{set: 6'd37, way: 3'd5, bank: 3'd2};
    other = '{set: 6'd12, way: 3'd1, bank: 3'd6};
    for (int pipe = 0; pipe < 2; pipe++) begin
      $display("[%0d] pipe %0d: word %h refused twice, pipe idle on it", cycle, pipe, word);
      strike(pipe, word, other);
      idle_release($sformatf("pipe %0d idle on its own word", pipe), pipe, word);
    end

    // Refusals 5 cycles apart keep the hold, and it ends after the last one
    $display("[%0d] pipe 1: word %h refused every 5 cycles", cycle, word);
    strike(1, word, other);
    repeat (6) begin
      repeat (4) begin
        step(2'b00, zero, word, 0);
        if (!load_starved) fail("fill hold ended although the marked word is refused again");
      end
      step(2'b10, zero, word, 1);
    end
    idle_release("pipe 1 after repeated refusals", 1, word);

    // A grant of the marked word ends the hold at once
    $display("[%0d] pipe 0: word %h refused twice, then granted", cycle, word);
    strike(0, word, other);
    step(2'b01, word, other, 0);
    if (load_starved) fail("fill hold still on after the marked word was granted");
    checks++;

    $display("[%0d] %0d checks of the fill hold", cycle, checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "timeout");
  end

endmodule
