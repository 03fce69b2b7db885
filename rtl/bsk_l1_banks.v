// L1 bank arbiter and data copies

`include "bsk_defines.vh"

module bsk_l1_banks (
    input wire clk,
    input wire rst_n,

    // Load pipe reads
    input  wire [                 1:0] s_lp_s3_rd_valid,
    input  wire [ 2*`BSK_L1_SET_W-1:0] s_lp_s3_set,
    input  wire [ 2*`BSK_L1_WAY_W-1:0] s_lp_s3_way,
    input  wire [2*`BSK_L1_BANK_W-1:0] s_lp_s3_bank,
    output reg  [                 1:0] s_lp_s3_grant,
    output wire [     2*`BSK_XLEN-1:0] s_lp_s4_data,
    output reg  [                 1:0] touch_valid,

    // Drain priority
    input wire sb_full,
    input wire drain_urgent,

    // Whole-line access for fills and snoops
    input  wire [                          1:0] maint_valid,
    input  wire [            `BSK_L1_BANKS-1:0] maint_banks,
    input  wire                                 maint_yield,
    output reg  [            `BSK_L1_BANKS-1:0] maint_taken,
    output reg                                  load_blocked,
    output wire                                 load_starved,
    input  wire [                          1:0] maint_write,
    input  wire [     2*`BSK_L1_WORD_IDX_W-1:0] maint_addr,
    input  wire [            2*`BSK_BEAT_W-1:0] maint_wdata,
    output wire [2*`BSK_L1_BANKS*`BSK_XLEN-1:0] copy_rdata,
    output reg                                  drain_lost,

    // Drain lane words
    input  wire [                     1:0] bank_wr_req,
    input  wire [                     1:0] bank_rd_req,
    input  wire [    2*`BSK_L1_BANK_W-1:0] bank_sel,
    input  wire [2*`BSK_L1_WORD_IDX_W-1:0] bank_addr,
    input  wire [         2*`BSK_XLEN-1:0] bank_wdata,
    input  wire [                     1:0] rmw_busy,
    output reg  [                     1:0] bank_wr_grant,
    output reg  [                     1:0] bank_rd_grant,
    output wire [         2*`BSK_XLEN-1:0] bank_rd_data,

    // Atomic word read
    input  wire                          at_rd_req,
    input  wire [    `BSK_L1_BANK_W-1:0] at_rd_bank,
    input  wire [`BSK_L1_WORD_IDX_W-1:0] at_rd_addr,
    output reg                           at_rd_grant,
    output wire [         `BSK_XLEN-1:0] at_rd_data
);

  localparam BANKS = `BSK_L1_BANKS;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam BKW = `BSK_L1_BANK_W;
  localparam AW = `BSK_L1_WORD_IDX_W;
  localparam XW = `BSK_XLEN;

  // Refused-read marks
  localparam MARK_W = SW + WW + BKW;
  localparam MARK_AGE_W = 4;
  localparam [MARK_AGE_W-1:0] MARK_AGE_LIMIT = {MARK_AGE_W{1'b1}};
  reg [1:0] mark_valid_reg;
  reg [2*MARK_W-1:0] mark_word_reg;
  reg [2*MARK_AGE_W-1:0] mark_age_reg;
  reg mark_older_reg;
  reg [1:0] mark_strike_reg;

  // Fill hold-back limit
  localparam STRIKE_AGE_W = 5;
  localparam [STRIKE_AGE_W-1:0] STRIKE_LIMIT = 5'd30;
  reg [STRIKE_AGE_W-1:0] strike_age_reg;

  // Arbitrate the data banks
  wire drain_first = sb_full || drain_urgent;
  // Whole-line fill and snoop accesses come first. The drain takes banks that
  // the loads leave free, or any bank while the store buffer is full or a
  // snoop or fill waits for a locked line.
  reg [2*BANKS-1:0] bank_en;
  reg [2*BANKS-1:0] bank_we;
  reg [2*BANKS*AW-1:0] ram_addr;
  reg [2*BANKS*XW-1:0] ram_wdata;
  reg [2*BANKS-1:0] maint_use;
  reg [2*BANKS-1:0] maint_hold;
  reg [2*BANKS-1:0] load_want;
  reg [2*BANKS-1:0] load_use;
  reg [2*BANKS-1:0] drain_use;
  reg [1:0] lane_blocked;
  reg [1:0] rd_copy;
  reg [2:0] lane_free;
  reg lane_counted;
  reg at_rd_copy;
  reg [2*MARK_W-1:0] load_word;
  reg [1:0] marked;
  reg [1:0] own_free;
  reg [1:0] other_free;
  reg [1:0] borrow;
  reg [1:0] clash;
  reg [1:0] borrow_first;
  reg [1:0] load_copy;
  reg [1:0] mark_set;
  reg [1:0] mark_keep;
  reg [1:0] blocked;
  always @* begin : p_banks
    integer c;
    integer b;
    integer l;
    integer sel;
    integer other;
    // Give the copy 0 write of a clean victim's write stage up in every bank
    // that a load or the atomic read asks for. The fill writes those banks
    // in its install stage. The request alone decides, to keep the grant
    // logic off the RAM write enables.
    for (c = 0; c < 2; c = c + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        load_want[c*BANKS+b] = s_lp_s3_rd_valid[c] && (s_lp_s3_bank[c*BKW+:BKW] == b[BKW-1:0]);
      end
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      maint_taken[b] = maint_yield && (load_want[b] || load_want[BANKS+b] ||
          (at_rd_req && (at_rd_bank == b[BKW-1:0])));
      maint_use[b] = maint_valid[0] && maint_banks[b];
      maint_use[BANKS+b] = maint_valid[1];
      maint_hold[b] = maint_use[b] && !maint_taken[b];
      maint_hold[BANKS+b] = maint_use[BANKS+b];
    end

    // Count a load's bank in the copy it will read
    for (c = 0; c < 2; c = c + 1) begin
      other = 1 - c;
      for (b = 0; b < BANKS; b = b + 1) begin
        load_use[c*BANKS+b] = (load_want[c*BANKS+b] && !maint_hold[c*BANKS+b]) ||
            (load_want[other*BANKS+b] && maint_hold[other*BANKS+b]);
      end
    end

    // Serve lane 0 first, and keep a lane off a bank with the other's merge
    lane_blocked[0] = rmw_busy[1] && (bank_sel[0+:BKW] == bank_sel[BKW+:BKW]);
    lane_blocked[1] = !lane_blocked[0] && (bank_sel[0+:BKW] == bank_sel[BKW+:BKW]) &&
        (bank_wr_req[0] || bank_rd_req[0] || rmw_busy[0]);
    drain_use = {2 * BANKS{1'b0}};
    drain_lost = 1'b0;
    for (l = 0; l < 2; l = l + 1) begin
      sel = {29'd0, bank_sel[l*BKW+:BKW]};
      lane_free[0] = !maint_use[sel] && (drain_first || !load_use[sel]);
      lane_free[1] = !maint_use[BANKS+sel] && (drain_first || !load_use[BANKS+sel]);
      lane_free[2] = !lane_blocked[l] && !drain_use[sel] && !drain_use[BANKS+sel];
      bank_wr_grant[l] = bank_wr_req[l] && lane_free[0] && lane_free[1] && lane_free[2] && rst_n;
      bank_rd_grant[l] = bank_rd_req[l] && (lane_free[0] || lane_free[1]) && lane_free[2] && rst_n;
      rd_copy[l] = !lane_free[0];
      // A word behind loads whose bank a load asks for holds nothing back,
      // because the load would take the bank anyway. The requests decide, to
      // keep the grants off this path.
      lane_counted = drain_first || !(load_want[sel] || load_want[BANKS+sel]);
      if (lane_counted && ((bank_wr_req[l] && (maint_use[sel] || maint_use[BANKS+sel])) ||
                           (bank_rd_req[l] && maint_use[sel] && maint_use[BANKS+sel]))) begin
        drain_lost = 1'b1;
      end
      if (bank_wr_grant[l]) begin
        drain_use[sel] = 1'b1;
        drain_use[BANKS+sel] = 1'b1;
      end
      if (bank_rd_grant[l]) begin
        drain_use[rd_copy[l]*BANKS+sel] = 1'b1;
      end
    end

    // Read the atomic word from a free copy ahead of the loads
    sel = {29'd0, at_rd_bank};
    at_rd_copy = maint_hold[sel] || drain_use[sel];
    at_rd_grant = at_rd_req && rst_n && !(at_rd_copy && (maint_hold[BANKS+sel] ||
        drain_use[BANKS+sel]));
    if (at_rd_grant) begin
      drain_use[{at_rd_copy, at_rd_bank}] = 1'b1;
    end

    // Read a load's own copy, or the other copy when the bank is taken there
    for (c = 0; c < 2; c = c + 1) begin
      other = 1 - c;
      sel = {29'd0, s_lp_s3_bank[c*BKW+:BKW]};
      own_free[c] = !maint_hold[c*BANKS+sel] && !drain_use[c*BANKS+sel];
      other_free[c] = !maint_hold[other*BANKS+sel] && !drain_use[other*BANKS+sel];
      borrow[c] = s_lp_s3_rd_valid[c] && !own_free[c] && other_free[c];
      load_word[c*MARK_W+:MARK_W] = {
        s_lp_s3_set[c*SW+:SW], s_lp_s3_way[c*WW+:WW], s_lp_s3_bank[c*BKW+:BKW]
      };
      // Match only a valid read. An idle pipe still drives a set, way and bank,
      // often all zero, and a stale match would renew the mark for good.
      marked[c] = mark_valid_reg[c] && s_lp_s3_rd_valid[c] &&
          (mark_word_reg[c*MARK_W+:MARK_W] == load_word[c*MARK_W+:MARK_W]);
    end

    // Settle a borrowed bank that the copy's own pipe reads too
    // A marked load goes first, the older mark when both are marked, and
    // otherwise the load of the copy's own pipe.
    for (c = 0; c < 2; c = c + 1) begin
      other = 1 - c;
      clash[c] = borrow[c] && s_lp_s3_rd_valid[other] && own_free[other] &&
          (s_lp_s3_bank[c*BKW+:BKW] == s_lp_s3_bank[other*BKW+:BKW]);
      borrow_first[c] = marked[c] && (!marked[other] || (mark_older_reg == c[0]));
    end
    for (c = 0; c < 2; c = c + 1) begin
      other = 1 - c;
      s_lp_s3_grant[c] = rst_n && ((s_lp_s3_rd_valid[c] && own_free[c] &&
          !(clash[other] && borrow_first[other])) || (borrow[c] && !(clash[c] && !borrow_first[c])));
      load_copy[c] = own_free[c] ? c[0] : other[0];
      touch_valid[c] = s_lp_s3_grant[c];
    end

    // Report a load that whole-line accesses keep out of both copies
    for (c = 0; c < 2; c = c + 1) begin
      sel = {29'd0, s_lp_s3_bank[c*BKW+:BKW]};
      blocked[c] = s_lp_s3_rd_valid[c] && maint_hold[sel] && maint_hold[BANKS+sel];
    end
    load_blocked = |blocked;

    // Mark a refused word, and keep a mark until its word is granted
    for (c = 0; c < 2; c = c + 1) begin
      mark_set[c] = !mark_valid_reg[c] && s_lp_s3_rd_valid[c] && !s_lp_s3_grant[c];
      mark_keep[c] = mark_valid_reg[c] && !(marked[c] && s_lp_s3_grant[c]) &&
          (mark_age_reg[c*MARK_AGE_W+:MARK_AGE_W] != MARK_AGE_LIMIT);
    end

    // Drive the RAM ports
    for (c = 0; c < 2; c = c + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        bank_en[c*BANKS+b] = 1'b0;
        bank_we[c*BANKS+b] = 1'b0;
        ram_addr[(c*BANKS+b)*AW+:AW] = {s_lp_s3_set[c*SW+:SW], s_lp_s3_way[c*WW+:WW]};
        ram_wdata[(c*BANKS+b)*XW+:XW] = maint_wdata[b*XW+:XW];
        for (l = 0; l < 2; l = l + 1) begin
          if (s_lp_s3_grant[l] && (load_copy[l] == c[0]) &&
              (s_lp_s3_bank[l*BKW+:BKW] == b[BKW-1:0])) begin
            bank_en[c*BANKS+b] = 1'b1;
            ram_addr[(c*BANKS+b)*AW+:AW] = {s_lp_s3_set[l*SW+:SW], s_lp_s3_way[l*WW+:WW]};
          end
        end
        for (l = 1; l >= 0; l = l - 1) begin
          if (bank_sel[l*BKW+:BKW] == b[BKW-1:0]) begin
            if (bank_wr_grant[l] || (bank_rd_grant[l] && (rd_copy[l] == c[0]))) begin
              bank_en[c*BANKS+b] = 1'b1;
              bank_we[c*BANKS+b] = bank_wr_grant[l];
              ram_addr[(c*BANKS+b)*AW+:AW] = bank_addr[l*AW+:AW];
              ram_wdata[(c*BANKS+b)*XW+:XW] = bank_wdata[l*XW+:XW];
            end
          end
        end
        if (at_rd_grant && (at_rd_copy == c[0]) && (at_rd_bank == b[BKW-1:0])) begin
          bank_en[c*BANKS+b] = 1'b1;
          bank_we[c*BANKS+b] = 1'b0;
          ram_addr[(c*BANKS+b)*AW+:AW] = at_rd_addr;
        end
        if (maint_hold[c*BANKS+b]) begin
          bank_en[c*BANKS+b] = 1'b1;
          bank_we[c*BANKS+b] = maint_write[c];
          ram_addr[(c*BANKS+b)*AW+:AW] = maint_addr[c*AW+:AW];
          ram_wdata[(c*BANKS+b)*XW+:XW] = maint_wdata[b*XW+:XW];
        end
      end
    end
  end

  // Next mark state
  // A strike ends after STRIKE_LIMIT cycles even while its mark is kept. The
  // mark stays, so its load still goes first on a borrowed bank.
  wire strike_over = load_starved && (strike_age_reg == STRIKE_LIMIT - 1'b1);
  wire [1:0] mark_valid_next = mark_set | mark_keep;
  wire [1:0] mark_strike_next = mark_keep & (mark_strike_reg | (marked & blocked)) &
      {2{!strike_over}};
  wire [STRIKE_AGE_W-1:0] strike_age_next = (load_starved && !strike_over) ?
      strike_age_reg + 1'b1 : {STRIKE_AGE_W{1'b0}};

  // Keep one refused word per pipe
  // A mark is freed when its word is granted, or at the end of the 16th cycle
  // after the last refusal of that word, so that a squashed load does not
  // keep it.
  always @(posedge clk) begin : p_marks
    integer c;
    if (!rst_n) begin
      mark_valid_reg <= 2'b00;
      mark_age_reg <= {2 * MARK_AGE_W{1'b0}};
      mark_older_reg <= 1'b0;
      mark_strike_reg <= 2'b00;
      strike_age_reg <= {STRIKE_AGE_W{1'b0}};
    end else begin
      mark_valid_reg  <= mark_valid_next;
      mark_strike_reg <= mark_strike_next;
      strike_age_reg  <= strike_age_next;
      for (c = 0; c < 2; c = c + 1) begin
        if (mark_set[c] || (marked[c] && !s_lp_s3_grant[c])) begin
          mark_age_reg[c*MARK_AGE_W+:MARK_AGE_W] <= {MARK_AGE_W{1'b0}};
        end else if (mark_valid_reg[c]) begin
          mark_age_reg[c*MARK_AGE_W+:MARK_AGE_W] <= mark_age_reg[c*MARK_AGE_W+:MARK_AGE_W] + 1'b1;
        end
      end
      if (mark_set[0] && mark_set[1]) begin
        mark_older_reg <= 1'b0;
      end else if (mark_set[0]) begin
        mark_older_reg <= mark_keep[1];
      end else if (mark_set[1]) begin
        mark_older_reg <= !mark_keep[0];
      end
    end
  end

  // Hold back fills while a marked load was kept out of both copies again
  assign load_starved = |mark_strike_reg;

  // Capture refused words
  always @(posedge clk) begin : p_mark_words
    integer c;
    for (c = 0; c < 2; c = c + 1) begin
      if (mark_set[c]) begin
        mark_word_reg[c*MARK_W+:MARK_W] <= load_word[c*MARK_W+:MARK_W];
      end
    end
  end

  // Data copies
  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_data
      bsk_l1_data u_data (
          .clk       (clk),
          .bank_en   (bank_en[copy*BANKS+:BANKS]),
          .bank_we   (bank_we[copy*BANKS+:BANKS]),
          .bank_addr (ram_addr[copy*BANKS*AW+:BANKS*AW]),
          .bank_wdata(ram_wdata[copy*BANKS*XW+:BANKS*XW]),
          .bank_rdata(copy_rdata[copy*BANKS*XW+:BANKS*XW])
      );
    end
  endgenerate

  // Return load and merge read data
  reg [1:0] rd_copy_reg;
  reg [2*BKW-1:0] rd_bank_reg;
  reg [2*BKW-1:0] s4_bank_reg;
  reg [1:0] s4_copy_reg;
  reg at_rd_copy_reg;
  reg [BKW-1:0] at_rd_bank_reg;
  always @(posedge clk) begin
    rd_copy_reg <= rd_copy;
    rd_bank_reg <= bank_sel;
    s4_bank_reg <= s_lp_s3_bank;
    s4_copy_reg <= load_copy;
    at_rd_copy_reg <= at_rd_copy;
    at_rd_bank_reg <= at_rd_bank;
  end
  assign at_rd_data = copy_rdata[{at_rd_copy_reg, at_rd_bank_reg}*XW+:XW];

  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_read
      assign s_lp_s4_data[pipe*XW+:XW] =
          copy_rdata[{s4_copy_reg[pipe], s4_bank_reg[pipe*BKW+:BKW]}*XW+:XW];
      assign bank_rd_data[pipe*XW+:XW] =
          copy_rdata[{rd_copy_reg[pipe], rd_bank_reg[pipe*BKW+:BKW]}*XW+:XW];
    end
  endgenerate

endmodule
