// Store buffer order proof harness

`include "bsk_defines.vh"

module bsk_sb_formal (
    input logic clk,
    input logic rst_n,

    // Watched line, held from the first cycle
    input logic [1:0] watch_line,

    // New SQ entry when elig_ssn moves
    input logic       elig_step,
    input logic       new_atomic,
    input logic [1:0] new_line,
    input logic [5:0] new_offset,
    input logic [1:0] new_size,

    // Completion of an atomic by another unit
    input logic atomic_step,

    // L1 and cluster side
    input logic [1:0] grant_valid,
    input logic [1:0] wr_ready,
    input logic       uc_ready,
    input logic       uc_done_valid
);

  localparam int SSN = `BSK_SSN_W;
  localparam int LINE = `BSK_LINE_W;
  localparam int PA = `BSK_PA_W;
  localparam logic [SSN-1:0] ONE = SSN'(1);
  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int SLW = `BSK_DR_SLOT_W;

  // Reduce the store queue, slot = SSN modulo its depth
  localparam int SQ_W = 3;
  localparam int SQ_N = 1 << SQ_W;

  // Map line 3 to uncached I/O and lines 0 to 2 to cacheable memory
  localparam logic [1:0] IO_LINE = 2'd3;

  // Watch the first byte of bank 1 in the watched line
  // A fixed offset keeps the symbolic mux over 4,096 data bits out of the proof.
  localparam logic [5:0] WATCH_BYTE = 6'd8;

  function automatic logic ssn_after(input logic [SSN-1:0] a, input logic [SSN-1:0] b);
    logic [SSN-1:0] distance;
    distance = a - b;
    return distance != '0 && distance < (SSN'(1) << (SSN - 1));
  endfunction

  // The proof tools start from the declaration value, so it stands in for a reset
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [1:0] watch_line_reg;
  always_ff @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    watch_line_reg  <= watch_line;
  end

  // Hold reset in the first cycle only, and the watched line after it
  always_comb begin
    assume (rst_n == !first_cycle_reg);
    if (!first_cycle_reg) assume (watch_line == watch_line_reg);
    assume (watch_line != IO_LINE);
  end

  // Hold the store queue contents
  logic [SQ_N-1:0] sq_atomic_reg;
  logic [1:0] sq_line_reg[SQ_N];
  logic [5:0] sq_offset_reg[SQ_N];
  logic [1:0] sq_size_reg[SQ_N];

  logic [SSN-1:0] elig_ssn_reg;
  logic [SSN-1:0] ssn_complete_reg;
  wire [SSN-1:0] backlog = elig_ssn_reg - ssn_complete_reg;
  wire [SSN-1:0] elig_ssn_next = elig_ssn_reg + {{(SSN - 1) {1'b0}}, elig_step};

  // Keep atomics and I/O stores aligned, and keep line crossings out of I/O
  wire [3:0] new_bytes = 4'd1 << new_size;
  wire [6:0] new_end = {1'b0, new_offset} + {3'd0, new_bytes};
  wire new_misaligned = ({1'b0, new_offset[2:0]} + new_bytes) > 4'd8;
  always_comb begin
    if (elig_step) assume (backlog < SSN'(SQ_N));
    if (new_atomic) assume (new_line != IO_LINE && !new_misaligned && new_size >= 2'd2);
    if (new_line == IO_LINE) assume (!new_misaligned);
    if (new_end > 7'd64) assume (new_line < 2'd2);
  end

  always_ff @(posedge clk) begin
    if (elig_step && rst_n) begin
      sq_atomic_reg[elig_ssn_next[SQ_W-1:0]] <= new_atomic;
      sq_line_reg[elig_ssn_next[SQ_W-1:0]]   <= new_line;
      sq_offset_reg[elig_ssn_next[SQ_W-1:0]] <= new_offset;
      sq_size_reg[elig_ssn_next[SQ_W-1:0]]   <= new_size;
    end
  end

  // Answer the fill read the next cycle, every data byte carrying the SSN
  logic [SSN-1:0] fill_rd_ssn;
  logic [SSN-1:0] fill_ssn_reg;
  always_ff @(posedge clk) fill_ssn_reg <= fill_rd_ssn;

  wire  [     SQ_W-1:0] fill_slot = fill_ssn_reg[SQ_W-1:0];
  wire  [          1:0] fill_line = sq_line_reg[fill_slot];
  wire  [          5:0] fill_offset = sq_offset_reg[fill_slot];
  wire  [          1:0] fill_size = sq_size_reg[fill_slot];
  wire  [          3:0] fill_bytes = 4'd1 << fill_size;
  wire                  fill_split = ({1'b0, fill_offset[2:0]} + fill_bytes) > 4'd8;
  wire  [          7:0] fill_second = {fill_line, fill_offset[5:3], 3'd0} + 8'd8;
  wire  [       PA-1:0] fill_paddr = {{(PA - 8) {1'b0}}, fill_line, fill_offset};
  wire  [       PA-1:0] fill_paddr2 = {{(PA - 8) {1'b0}}, fill_second};
  wire  [`BSK_OP_W-1:0] fill_op = sq_atomic_reg[fill_slot] ? `BSK_OP_AMO : `BSK_OP_STORE;
  wire  [          7:0] fill_byte = 8'(fill_ssn_reg);
  wire  [`BSK_XLEN-1:0] fill_data = {8{fill_byte}};

  // Instantiate the store buffer
  logic [          1:0] req_valid;
  logic [   2*LINE-1:0] req_line;
  logic [    2*SLW-1:0] req_slot;
  logic [    2*SLW-1:0] wr_slot;
  logic [          1:0] wr_valid;
  logic [          5:0] wr_bank;
  logic [        127:0] wr_data;
  logic [         15:0] wr_mask;
  logic                 uc_valid;
  logic                 cmp_valid;
  logic [      SSN-1:0] cmp_ssn;

  // Leave the outputs outside the property open
  /* verilator lint_off PINCONNECTEMPTY */
  bsk_sb u_sb (
      .clk             (clk),
      .rst_n           (rst_n),
      .elig_ssn        (elig_ssn_reg),
      .ssn_complete    (ssn_complete_reg),
      .m_sbf_rd_en     (),
      .m_sbf_rd_ssn    (fill_rd_ssn),
      .m_sbf_op        (fill_op),
      .m_sbf_size      (fill_size),
      .m_sbf_paddr     (fill_paddr),
      .m_sbf_paddr2    (fill_paddr2),
      .m_sbf_split     (fill_split),
      .m_sbf_uncached  (fill_line == IO_LINE),
      .m_sbf_data      (fill_data),
      .m_dr_req_valid  (req_valid),
      .m_dr_req_line   (req_line),
      .m_dr_req_slot   (req_slot),
      .m_dr_grant_valid(grant_valid),
      .m_dr_grant_way  (6'd0),
      .m_dr_grant_error(2'b00),
      .m_dr_wr_valid   (wr_valid),
      .m_dr_wr_slot    (wr_slot),
      .m_dr_wr_bank    (wr_bank),
      .m_dr_wr_data    (wr_data),
      .m_dr_wr_mask    (wr_mask),
      .m_dr_wr_ready   (wr_ready),
      .m_dr_release    (),
      .m_uc_valid      (uc_valid),
      .m_uc_ready      (uc_ready),
      .m_uc_addr       (),
      .m_uc_size       (),
      .m_uc_data       (),
      .m_uc_mask       (),
      .m_uc_done_valid (uc_done_valid),
      .m_uc_done_error (1'b0),
      .cmp_valid       (cmp_valid),
      .cmp_ssn         (cmp_ssn),
      .l1_ssn_valid    (),
      .l1_ssn          (),
      .full            (),
      .bus_error       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Grant only a lane that requested in the cycle before, answer only a sent
  // uncached store
  logic uc_pending_reg;
  logic [1:0] req_prev_reg;
  always_comb begin
    assume (!grant_valid[0] || req_prev_reg[0]);
    assume (!grant_valid[1] || req_prev_reg[1]);
    assume (!uc_done_valid || uc_pending_reg);
  end

  // Move ssn_complete by the store buffer, or past an atomic at its turn
  wire [SSN-1:0] atomic_ssn = ssn_complete_reg + ONE;
  wire atomic_turn = atomic_step && sq_atomic_reg[atomic_ssn[SQ_W-1:0]] && !ssn_after(
      atomic_ssn, elig_ssn_reg
  );
  wire [SSN-1:0] ssn_complete_next = cmp_valid ? cmp_ssn : atomic_turn ? atomic_ssn :
      ssn_complete_reg;

  // Record the requested line of each lane and the granted line of each slot
  // The request drops in its grant cycle, so the granted line is the one
  // requested in the cycle before.
  logic [1:0] req_line_reg[2];
  logic [SLW-1:0] req_slot_reg[2];
  logic [1:0] slot_line_reg[2][SLOTS];
  logic [1:0] write_line[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elig_ssn_reg <= '0;
      ssn_complete_reg <= '0;
      uc_pending_reg <= 1'b0;
    end else begin
      elig_ssn_reg <= elig_ssn_next;
      ssn_complete_reg <= ssn_complete_next;
      if (uc_valid && uc_ready) uc_pending_reg <= 1'b1;
      else if (uc_done_valid) uc_pending_reg <= 1'b0;
    end
    req_prev_reg <= rst_n ? req_valid : 2'b00;
    for (int lane = 0; lane < 2; lane++) begin
      if (req_valid[lane]) begin
        req_line_reg[lane] <= req_line[lane*LINE+:2];
        req_slot_reg[lane] <= req_slot[lane*SLW+:SLW];
      end
      if (grant_valid[lane]) slot_line_reg[lane][req_slot_reg[lane]] <= req_line_reg[lane];
    end
  end

  // Pick out writes of the watched byte
  logic [1:0] lane_hit;
  logic [SSN-1:0] lane_value[2];
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      write_line[lane] = grant_valid[lane] && wr_slot[lane*SLW+:SLW] == req_slot_reg[lane] ?
          req_line_reg[lane] : slot_line_reg[lane][wr_slot[lane*SLW+:SLW]];
      lane_hit[lane] = wr_valid[lane] && wr_ready[lane] && write_line[lane] == watch_line &&
          wr_bank[lane*3+:3] == WATCH_BYTE[5:3] && wr_mask[lane*8+int'(WATCH_BYTE[2:0])];
      lane_value[lane] = wr_data[lane*64+WATCH_BYTE[2:0]*8+:SSN];
    end
  end
  wire write_now = |lane_hit;
  wire [SSN-1:0] write_ssn = lane_hit[1] ? lane_value[1] : lane_value[0];
  wire [SQ_W-1:0] write_slot = write_ssn[SQ_W-1:0];

  // Test whether the store in a slot covers the watched byte
  function automatic logic covers(input logic [SQ_W-1:0] slot);
    logic [8:0] first;
    logic [8:0] target;
    first  = {1'b0, sq_line_reg[slot], sq_offset_reg[slot]};
    target = {1'b0, watch_line, WATCH_BYTE};
    return target >= first && target < first + (9'd1 << sq_size_reg[slot]);
  endfunction

  // Remember the youngest SSN written to the watched byte
  logic written_reg;
  logic [SSN-1:0] written_ssn_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 1'b0;
      written_ssn_reg <= '0;
    end else if (write_now) begin
      written_reg <= 1'b1;
      written_ssn_reg <= write_ssn;
    end else if (ssn_after(ssn_complete_reg, written_ssn_reg + SSN'(SQ_N))) begin
      written_reg <= 1'b0;
    end
  end

  // Find the youngest store to the watched byte that completes this cycle
  logic due;
  logic [SSN-1:0] due_ssn;
  always_comb begin
    due = 1'b0;
    due_ssn = '0;
    for (int step = 1; step <= SQ_N; step++) begin
      if (SSN'(step) <= ssn_complete_next - ssn_complete_reg && covers(
              SQ_W'(ssn_complete_reg + SSN'(step))
          ) && !sq_atomic_reg[SQ_W'(ssn_complete_reg+SSN'(step))]) begin
        due = 1'b1;
        due_ssn = ssn_complete_reg + SSN'(step);
      end
    end
  end

  // Check order, uniqueness and origin of every write
  always_comb begin
    if (rst_n && write_now) begin
      assert (ssn_after(write_ssn, ssn_complete_reg));
      assert (!ssn_after(write_ssn, elig_ssn_reg));
      assert (covers(write_slot) && !sq_atomic_reg[write_slot]);
      assert (!written_reg || ssn_after(write_ssn, written_ssn_reg));
    end
  end

  // Complete nothing before its bytes are in the L1
  always_comb begin
    if (rst_n && due) begin
      assert ((written_reg || write_now) &&
              !ssn_after(due_ssn, write_now ? write_ssn : written_ssn_reg));
    end
  end

  // Move completion forward, over eligible stores only
  always_comb begin
    if (rst_n && cmp_valid) begin
      assert (ssn_after(cmp_ssn, ssn_complete_reg));
      assert (!ssn_after(cmp_ssn, elig_ssn_reg));
    end
  end

  // Cover the main cases at the proof depth
  always_comb begin
    if (rst_n) cover (due);
    if (rst_n) cover (write_now && written_reg);
    if (rst_n) cover (lane_hit[1]);
  end

endmodule
