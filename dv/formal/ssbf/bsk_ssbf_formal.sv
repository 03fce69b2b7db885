// SSBF invariant proof harness

`include "bsk_defines.vh"

module bsk_ssbf_formal (
    input logic clk,
    input logic rst_n,
    input logic [`BSK_GRAN_W-1:0] watch_gran,
    input logic [              2:0] watch_byte,

    input logic [              1:0] rd_valid,
    input logic [2*`BSK_GRAN_W-1:0] rd_gran,
    input logic [             15:0] rd_mask,

    input logic                   gw_valid,
    input logic [`BSK_GRAN_W-1:0] gw_gran,
    input logic [              7:0] gw_mask,
    input logic                   gw_second,
    input logic                   squash,

    input logic                   rw_valid,
    input logic [`BSK_LINE_W-1:0] rw_line,

    input logic                  verify_step,
    input logic [`BSK_SSN_W-1:0] complete_step,
    input logic                  l1_valid,
    input logic [`BSK_SSN_W-1:0] l1_ssn,

    input logic       mode_reset,
    input logic [1:0] mode_size_in,
    input logic       mode_hash_in
);

  localparam int SSN = `BSK_SSN_W;
  localparam int EVT = `BSK_EVT_W;
  localparam int GRAN = `BSK_GRAN_W;
  localparam int LINE = `BSK_LINE_W;
  localparam logic [SSN-1:0] ONE = SSN'(1);

  // Limit the verified stores not yet completed, a reduced SQ
  localparam logic [SSN-1:0] SQ_DEPTH = SSN'(4);

  // Let verify stamp stores up to three SSNs ahead of ssn_verify
  localparam int AHEAD = 3;
  localparam logic [SSN-1:0] STAMP_AHEAD = SSN'(AHEAD);

  // Trust comparisons only inside this distance of ssn_verify
  localparam logic [SSN-1:0] WINDOW = SSN'(1) << (SSN - 2);

  // Keep addresses in a few low lines so that rows alias under both hashes
  localparam int ADDR_BITS = 7;
  always_comb begin
    assume (watch_gran[GRAN-1:ADDR_BITS] == '0);
    assume (gw_gran[GRAN-1:ADDR_BITS] == '0);
    assume (rw_line[LINE-1:ADDR_BITS-3] == '0);
    assume (rd_gran[GRAN-1:ADDR_BITS] == '0);
    assume (rd_gran[2*GRAN-1:GRAN+ADDR_BITS] == '0);
  end

  // Hold the watched granule and byte from the first cycle
  logic [GRAN-1:0] watch_gran_reg;
  logic [2:0] watch_byte_reg;
  wire  [LINE-1:0] watch_line = watch_gran[GRAN-1:3];

  // Order stamps modulo 2^SSN, written apart from the design
  function automatic logic ssn_after(input logic [SSN-1:0] a, input logic [SSN-1:0] b);
    logic [SSN-1:0] distance;
    distance = a - b;
    return distance != '0 && distance < (SSN'(1) << (SSN - 1));
  endfunction

  function automatic logic stamp_below(input logic [SSN-1:0] a_ssn, input logic [EVT-1:0] a_evt,
                                       input logic [SSN-1:0] b_ssn, input logic [EVT-1:0] b_evt);
    return ssn_after(b_ssn, a_ssn) || (a_ssn == b_ssn && a_evt < b_evt);
  endfunction

  // The proof tools start from the declaration value, so it stands in for a reset
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    watch_gran_reg  <= watch_gran;
    watch_byte_reg  <= watch_byte;
  end

  // Hold reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_cycle_reg);
    if (!first_cycle_reg) assume (watch_gran == watch_gran_reg && watch_byte == watch_byte_reg);
  end

  // Model the tracker counters
  logic [SSN-1:0] ssn_verify_reg;
  logic [SSN-1:0] ssn_complete_reg;
  logic [SSN-1:0] last_stamp_reg;
  logic [SSN-1:0] next_stamp_reg;
  logic first_granule_reg;
  logic wrap_reset_reg;
  logic [1:0] mode_size_reg;
  logic mode_hash_reg;

  wire [SSN-1:0] backlog = ssn_verify_reg - ssn_complete_reg;
  wire [SSN-1:0] ssn_verify_next = ssn_verify_reg + {{(SSN - 1) {1'b0}}, verify_step};
  wire [SSN-1:0] ssn_complete_next = ssn_complete_reg + complete_step;

  // Keep ssn_complete behind ssn_verify and the backlog within the SQ
  always_comb begin
    assume (complete_step <= backlog);
    if (verify_step) assume (backlog < SQ_DEPTH);
  end

  // Stamp the next store, or the second granule of the store stamped last cycle
  // Stores are stamped in SSN order ahead of their commit. A squash drops the
  // stores above ssn_verify, and stamping starts again at ssn_verify + 1, so a
  // later stamp can lower the stamp of a squashed store.
  wire [SSN-1:0] gw_ssn = gw_second ? last_stamp_reg : next_stamp_reg;
  wire [SSN-1:0] stamp_offset = gw_ssn - ssn_verify_reg;
  always_comb begin
    if (gw_valid && gw_second) assume (first_granule_reg);
    if (gw_valid && !gw_second) assume (stamp_offset <= STAMP_AHEAD);
  end

  wire [SSN-1:0] stamp_base = squash ? ssn_verify_next + ONE :
      (gw_valid && !gw_second) ? next_stamp_reg + ONE : next_stamp_reg;
  wire [SSN-1:0] next_stamp_next = ssn_after(
      stamp_base, ssn_verify_next
  ) ? stamp_base : ssn_verify_next + ONE;

  // Stamp every granule of a store before any of its bytes reach the L1
  logic [SSN-1:0] l1_top_reg;
  wire l1_raises = l1_valid && ssn_after(l1_ssn, l1_top_reg);
  wire [SSN-1:0] l1_top = l1_raises ? l1_ssn : l1_top_reg;
  always_comb begin
    if (gw_valid) assume (ssn_after(gw_ssn, ssn_complete_reg));
    if (gw_valid) assume (ssn_after(gw_ssn, l1_top));
  end

  // Take bytes in the L1 ahead of completion from verified stores
  always_comb begin
    if (l1_valid) begin
      assume (ssn_after(l1_ssn, ssn_complete_reg));
      assume (!ssn_after(l1_ssn, ssn_verify_reg));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ssn_verify_reg <= '0;
      ssn_complete_reg <= '0;
      last_stamp_reg <= '0;
      next_stamp_reg <= ONE;
      first_granule_reg <= 1'b0;
      l1_top_reg <= '0;
      wrap_reset_reg <= 1'b0;
      mode_size_reg <= 2'd0;
      mode_hash_reg <= 1'b0;
    end else begin
      ssn_verify_reg   <= ssn_verify_next;
      ssn_complete_reg <= ssn_complete_next;
      if (gw_valid) last_stamp_reg <= gw_ssn;
      next_stamp_reg <= next_stamp_next;
      first_granule_reg <= gw_valid && !gw_second && !squash;
      l1_top_reg <= ssn_after(ssn_complete_next, l1_top) ? ssn_complete_next : l1_top;

      // Pulse the wrap reset after ssn_verify lands on a multiple of the window
      wrap_reset_reg <= verify_step && ssn_verify_next[SSN-3:0] == '0;

      // Change size or hash only with the mode reset pulse
      if (mode_reset) begin
        mode_size_reg <= mode_size_in;
        mode_hash_reg <= mode_hash_in;
      end
    end
  end

  logic [2*SSN-1:0] rd_ssn;
  logic [2*EVT-1:0] rd_evt;
  logic [  EVT-1:0] evt_count;
  logic             mode_reset_now;
  logic [      1:0] mode_size_now;
  logic             mode_hash_now;

  assign mode_reset_now = mode_reset && rst_n;
  assign mode_size_now  = mode_size_reg;
  assign mode_hash_now  = mode_hash_reg;

  // Leave the outputs outside the property open
  /* verilator lint_off PINCONNECTEMPTY */
  bsk_ssbf u_ssbf (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rd_valid     (rd_valid),
      .s_rd_gran      (rd_gran),
      .s_rd_mask      (rd_mask),
      .s_rd_ssn       (rd_ssn),
      .s_rd_evt       (rd_evt),
      .s_rd_store     (),
      .s_gw_valid     (gw_valid),
      .s_gw_gran      (gw_gran),
      .s_gw_mask      (gw_mask),
      .s_gw_ssn       (gw_ssn),
      .s_rw_valid     (rw_valid),
      .s_rw_line      (rw_line),
      .ssn_complete   (ssn_complete_reg),
      .ssn_verify     (ssn_verify_reg),
      .sb_l1_ssn_valid(l1_valid),
      .sb_l1_ssn      (l1_ssn),
      .wrap_reset     (wrap_reset_reg),
      .mode_reset     (mode_reset_now),
      .mode_size      (mode_size_now),
      .mode_hash      (mode_hash_now),
      .evt_count      (evt_count),
      .reset_pulse    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count events in the reference
  logic [EVT-1:0] ref_count_reg;
  logic [SSN-1:0] ref_count_base_reg;
  wire [EVT-1:0] ref_count = (ref_count_base_reg == ssn_complete_reg) ? ref_count_reg : '0;
  wire ref_count_top = ref_count == {EVT{1'b1}};

  // Work out the reference event stamp of this cycle
  logic [SSN-1:0] event_ssn;
  logic [EVT-1:0] event_evt;
  always_comb begin
    if (l1_valid) begin
      event_ssn = l1_ssn + ONE;
      event_evt = '0;
    end else if (ref_count_top) begin
      event_ssn = ssn_complete_reg + ONE;
      event_evt = '0;
    end else begin
      event_ssn = ssn_complete_reg;
      event_evt = ref_count + 1'b1;
    end
  end

  // Track the youngest store to the watched byte that no squash has dropped, and
  // the largest event on its line
  // A store above ssn_verify is pending, one bit per SSN ahead, and it counts
  // once ssn_verify reaches it. A squash drops the pending stores.
  logic store_seen_reg;
  logic [SSN-1:0] store_ssn_reg;
  logic committed_seen_reg;
  logic [SSN-1:0] committed_ssn_reg;
  logic [AHEAD:1] pending_reg;
  logic event_seen_reg;
  logic [SSN-1:0] event_ssn_reg;
  logic [EVT-1:0] event_evt_reg;

  wire store_now = gw_valid && gw_gran == watch_gran && gw_mask[watch_byte];
  wire event_now = rw_valid && rw_line == watch_line;
  wire event_raises = !event_seen_reg || stamp_below(
      event_ssn_reg, event_evt_reg, event_ssn, event_evt
  );

  // Forget stamps that have left the compare window
  wire [SSN-1:0] window_top = ssn_verify_reg + ONE;
  logic [AHEAD:1] pending_now;
  logic [AHEAD:1] pending_next;
  logic [SSN-1:0] pending_top;
  always_comb begin
    pending_now = pending_reg;
    for (int offset = 1; offset <= AHEAD; offset++) begin
      if (store_now && stamp_offset == SSN'(offset)) pending_now[offset] = 1'b1;
    end
    pending_next = squash ? '0 : verify_step ? pending_now >> 1 : pending_now;
    pending_top  = '0;
    for (int offset = 1; offset <= AHEAD; offset++) begin
      if (pending_next[offset]) pending_top = ssn_verify_next + SSN'(offset);
    end
  end

  wire commit_now = verify_step && pending_now[1];
  wire direct_now = store_now && stamp_offset == '0;
  wire committed_seen_next = commit_now || direct_now ||
      (committed_seen_reg && (window_top - committed_ssn_reg) < WINDOW);
  wire [SSN-1:0] committed_ssn_next = commit_now ? ssn_verify_reg + ONE :
      direct_now ? gw_ssn : committed_ssn_reg;
  wire store_seen_next = pending_next != '0 || committed_seen_next;
  wire [SSN-1:0] store_ssn_next = pending_next != '0 ? pending_top : committed_ssn_next;
  wire event_take = event_now && event_raises;
  wire event_seen_next = event_take || (event_seen_reg && (window_top - event_ssn_reg) < WINDOW);
  wire [SSN-1:0] event_ssn_next = event_take ? event_ssn : event_ssn_reg;
  wire [EVT-1:0] event_evt_next = event_take ? event_evt : event_evt_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count_reg <= '0;
      ref_count_base_reg <= '0;
      store_seen_reg <= 1'b0;
      store_ssn_reg <= '0;
      committed_seen_reg <= 1'b0;
      committed_ssn_reg <= '0;
      pending_reg <= '0;
      event_seen_reg <= 1'b0;
      event_ssn_reg <= '0;
      event_evt_reg <= '0;
    end else begin
      ref_count_base_reg <= ssn_complete_reg;
      if (rw_valid) ref_count_reg <= ref_count_top ? ref_count : ref_count + 1'b1;
      else ref_count_reg <= ref_count;
      store_seen_reg <= store_seen_next;
      store_ssn_reg  <= store_ssn_next;
      committed_seen_reg <= committed_seen_next;
      committed_ssn_reg <= committed_ssn_next;
      pending_reg <= pending_next;
      event_seen_reg <= event_seen_next;
      event_ssn_reg  <= event_ssn_next;
      event_evt_reg  <= event_evt_next;
    end
  end

  // Keep the last event stamp and whether it hit the watched line
  logic event_held_watch_reg;
  logic [SSN-1:0] event_held_ssn_reg;
  logic [EVT-1:0] event_held_evt_reg;
  always_ff @(posedge clk) begin
    event_held_watch_reg <= rst_n && event_now;
    event_held_ssn_reg   <= event_ssn;
    event_held_evt_reg   <= event_evt;
  end

  // Carry the bound of each lookup to its answer two cycles later
  logic [1:0] check_store_reg;
  logic [1:0] check_event_reg;
  logic [1:0] answer_store_reg;
  logic [1:0] answer_event_reg;
  logic [SSN-1:0] bound_store_ssn_reg;
  logic [SSN-1:0] bound_event_ssn_reg;
  logic [EVT-1:0] bound_event_evt_reg;
  logic [SSN-1:0] answer_store_ssn_reg;
  logic [SSN-1:0] answer_event_ssn_reg;
  logic [EVT-1:0] answer_event_evt_reg;

  // Both ports watch the same granule, so one bound per stage serves both
  // The store bound applies to a lookup that reads the watched byte, and the
  // event bound to every lookup of the granule.
  wire [1:0] watch_hit = {
    rd_valid[1] && rd_gran[GRAN+:GRAN] == watch_gran, rd_valid[0] && rd_gran[0+:GRAN] == watch_gran
  };
  wire [1:0] watch_byte_hit = watch_hit & {rd_mask[8+watch_byte], rd_mask[watch_byte]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_store_reg  <= 2'b00;
      check_event_reg  <= 2'b00;
      answer_store_reg <= 2'b00;
      answer_event_reg <= 2'b00;
    end else begin
      check_store_reg  <= watch_byte_hit & {2{store_seen_next}};
      check_event_reg  <= watch_hit & {2{event_seen_next}};
      answer_store_reg <= check_store_reg;
      answer_event_reg <= check_event_reg;
    end
    bound_store_ssn_reg  <= store_ssn_next;
    bound_event_ssn_reg  <= event_ssn_next;
    bound_event_evt_reg  <= event_evt_next;
    answer_store_ssn_reg <= bound_store_ssn_reg;
    answer_event_ssn_reg <= bound_event_ssn_reg;
    answer_event_evt_reg <= bound_event_evt_reg;
  end

  // Check the invariant on both lookup ports
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      if (rst_n && answer_store_reg[port]) begin
        assert (
            !stamp_below(rd_ssn[port*SSN+:SSN], rd_evt[port*EVT+:EVT], answer_store_ssn_reg, '0));
      end
      if (rst_n && answer_event_reg[port]) begin
        assert (!stamp_below(rd_ssn[port*SSN+:SSN], rd_evt[port*EVT+:EVT], answer_event_ssn_reg,
                             answer_event_evt_reg));
      end
    end
  end

  // Check the event count seen by loads
  always_comb begin
    if (rst_n && !first_cycle_reg) assert (evt_count == ref_count);
  end

  // Strengthen the induction
  // These look inside the filter so that k-induction closes. They are
  // asserted like the invariant itself, so a wrong one fails the proof.
  localparam int ROW_W = `BSK_SSBF_ROW_W;
  localparam int IDX_W = ROW_W + 3;

  function automatic logic [ROW_W-1:0] watch_row(input logic [LINE-1:0] line,
                                                 input logic [1:0] size, input logic hash);
    logic [ROW_W-1:0] folded;
    folded = '0;
    for (int bit_index = 0; bit_index < LINE; bit_index++) begin
      folded[bit_index%ROW_W] ^= line[bit_index];
    end
    return (hash ? folded : line[ROW_W-1:0]) & ({ROW_W{1'b1}} >> size);
  endfunction

  wire [IDX_W-1:0] watch_idx = {
    watch_row(watch_line, mode_size_reg, mode_hash_reg), watch_gran[2:0]
  };
  // Read the entry copies
  localparam int TAG_W = `BSK_SSBF_TAG_W;
  localparam int ROWS = 1 << ROW_W;
  localparam int ENTRIES = ROWS * `BSK_SSBF_GRANS;
  localparam int E_PRIOR = `BSK_SSBF_PRIOR_LSB;
  localparam int E_MASK = `BSK_SSBF_MASK_LSB;
  localparam int E_SSN = `BSK_SSBF_SSN_LSB;
  localparam int E_TAG = `BSK_SSBF_TAG_LSB;
  localparam int ENTRY_W = `BSK_SSBF_ENTRY_W;

  wire [ENTRY_W-1:0] store_copy[ENTRIES];
  wire [ENTRY_W-1:0] lookup_copy_0[ENTRIES];
  wire [ENTRY_W-1:0] lookup_copy_1[ENTRIES];
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_copy
    assign store_copy[entry]    = u_ssbf.u_store_copy.memory_reg[entry];
    assign lookup_copy_0[entry] = u_ssbf.g_lookup[0].u_copy.memory_reg[entry];
    assign lookup_copy_1[entry] = u_ssbf.g_lookup[1].u_copy.memory_reg[entry];
  end

  // Pick the stamp a lookup of the watched byte can select
  // When the lookup mask misses the entry's bytes the prior stamp is taken, so
  // the check uses it for a byte the youngest store did not write.
  wire [TAG_W-1:0] watch_tag = watch_gran[3+ROW_W+:TAG_W];
  wire [ROW_W-1:0] watch_row_index = watch_idx[IDX_W-1:3];
  wire [ENTRY_W-1:0] watch_word = store_copy[watch_idx];
  wire watch_valid = u_ssbf.entry_valid_reg[watch_idx];
  wire watch_line_match = watch_word[E_TAG+:TAG_W] == watch_tag;
  wire watch_written = watch_word[E_MASK+watch_byte];
  wire alias_valid = u_ssbf.alias_valid_reg[watch_row_index];
  wire [SSN-1:0] alias_ssn = u_ssbf.alias_ssn_reg[watch_row_index];
  wire hit_valid = watch_valid && (watch_line_match || alias_valid);
  wire [SSN-1:0] hit_ssn = !watch_line_match ? alias_ssn :
      watch_written ? watch_word[E_SSN+:SSN] : watch_word[E_PRIOR+:SSN];
  wire [SSN-1:0] hit_top_ssn = !watch_line_match ? alias_ssn : watch_word[E_SSN+:SSN];
  wire row_event_valid = u_ssbf.event_valid_reg[watch_row_index];
  wire [SSN-1:0] row_event_ssn = u_ssbf.event_ssn_reg[watch_row_index];
  wire [EVT-1:0] row_event_evt = u_ssbf.event_evt_reg[watch_row_index];
  wire [SSN-1:0] floor_ssn = u_ssbf.floor_ssn_reg;
  wire [EVT-1:0] floor_evt = u_ssbf.floor_evt_reg;
  wire [SSN-1:0] store_max = u_ssbf.store_max_reg;
  wire [SSN-1:0] evt_max_ssn = u_ssbf.evt_max_ssn_reg;
  wire [EVT-1:0] evt_max_evt = u_ssbf.evt_max_evt_reg;

  // Read the line event held for its row write
  wire pend_valid = u_ssbf.event_pend_valid;
  wire pend_all = u_ssbf.event_pend_all_reg;
  wire [SSN-1:0] pend_ssn = u_ssbf.event_pend_ssn_reg;
  wire [EVT-1:0] pend_evt = u_ssbf.event_pend_evt_reg;
  wire pend_watch = pend_valid && (pend_all || u_ssbf.event_row == watch_row_index);

  // Work out the floor raised to the row event, the held event and then the entry stamp
  wire event_over_floor = row_event_valid && stamp_below(
      floor_ssn, floor_evt, row_event_ssn, row_event_evt
  );
  wire [SSN-1:0] row_base_ssn = event_over_floor ? row_event_ssn : floor_ssn;
  wire [EVT-1:0] row_base_evt = event_over_floor ? row_event_evt : floor_evt;
  wire pend_over_base = pend_watch && stamp_below(row_base_ssn, row_base_evt, pend_ssn, pend_evt);
  wire [SSN-1:0] base_ssn = pend_over_base ? pend_ssn : row_base_ssn;
  wire [EVT-1:0] base_evt = pend_over_base ? pend_evt : row_base_evt;
  wire hit_over_base = hit_valid && stamp_below(base_ssn, base_evt, hit_ssn, '0);
  wire [SSN-1:0] effective_ssn = hit_over_base ? hit_ssn : base_ssn;
  wire [EVT-1:0] effective_evt = hit_over_base ? '0 : base_evt;

  // Raise the entry's own store stamp the same way, which a lookup takes when
  // its mask meets a byte of the youngest store but not the watched one
  wire top_over_base = hit_valid && stamp_below(base_ssn, base_evt, hit_top_ssn, '0);
  wire [SSN-1:0] top_effective_ssn = top_over_base ? hit_top_ssn : base_ssn;
  wire [EVT-1:0] top_effective_evt = top_over_base ? '0 : base_evt;

  // Recognize a store to the watched byte still in the write pipeline
  // A store taken in a reset cycle may carry the row of the old size and hash,
  // and it raises the floor in the next cycle instead.
  wire write_pending = u_ssbf.write_valid_reg && (u_ssbf.write_late_reg || (
      u_ssbf.write_idx_reg == watch_idx && u_ssbf.write_tag_reg == watch_tag &&
      u_ssbf.write_mask_reg[watch_byte]));
  wire [SSN-1:0] write_ssn = u_ssbf.write_ssn_reg;

  // Bound every stamp by the previous wrap window, less the backlog, and by the
  // largest SSN verify can stamp
  wire [SSN-1:0] stamp_top = ssn_verify_reg + STAMP_AHEAD;
  wire [SSN-1:0] window_base = {ssn_verify_reg[SSN-1:SSN-2], {(SSN - 2) {1'b0}}} -
      (wrap_reset_reg ? WINDOW : '0) - SQ_DEPTH - SSN'(2);
  function automatic logic in_window(input logic [SSN-1:0] value);
    return (value - window_base) <= (stamp_top - window_base);
  endfunction

  // Bound one store stamp by the window and the maxima
  function automatic logic store_stamp_ok(input logic [SSN-1:0] value);
    return in_window(value) && !ssn_after(value, stamp_top) &&
        (!ssn_after(value, store_max) || !stamp_below(evt_max_ssn, evt_max_evt, value, '0));
  endfunction

  // Find the youngest pending store
  logic [SSN-1:0] pending_offset;
  always_comb begin
    pending_offset = '0;
    for (int offset = 1; offset <= AHEAD; offset++) begin
      if (pending_reg[offset]) pending_offset = SSN'(offset);
    end
  end

  always_comb begin
    if (rst_n && !first_cycle_reg) begin
      assert (backlog <= SQ_DEPTH);
      if (wrap_reset_reg) assert (ssn_verify_reg[SSN-3:0] == '0);
      assert (u_ssbf.count_ssn_reg == ref_count_base_reg);
      assert (ref_count_reg == ((pend_valid && u_ssbf.count_reg != {EVT{1'b1}}) ?
                                u_ssbf.count_reg + 1'b1 : u_ssbf.count_reg));
      assert (in_window(floor_ssn));
      assert (in_window(store_max));
      assert (in_window(evt_max_ssn));
      assert (in_window(l1_top_reg));
      assert (!ssn_after(ssn_complete_reg, l1_top_reg) && !ssn_after(l1_top_reg, ssn_verify_reg));
      assert (!stamp_below(
          store_max, '0, floor_ssn, floor_evt
      ) || !stamp_below(
          evt_max_ssn, evt_max_evt, floor_ssn, floor_evt
      ));
      assert (!stamp_below(stamp_top, '0, floor_ssn, floor_evt));
      assert (!stamp_below(stamp_top, '0, store_max, '0));
      assert (!stamp_below(stamp_top, '0, evt_max_ssn, evt_max_evt));

      // Write pipeline
      if (u_ssbf.write_valid_reg) begin
        assert (in_window(write_ssn));
        assert (!ssn_after(write_ssn, stamp_top));
        assert (!ssn_after(write_ssn, store_max));
        if (store_seen_reg) assert (!ssn_after(store_ssn_reg, write_ssn));
        if (!(u_ssbf.last_valid_reg && u_ssbf.last_idx_reg == u_ssbf.write_idx_reg)) begin
          assert (u_ssbf.u_store_copy.rd_data_reg == store_copy[u_ssbf.write_idx_reg]);
        end
      end
      if (u_ssbf.last_valid_reg) begin
        assert (store_copy[u_ssbf.last_idx_reg] == u_ssbf.last_entry_reg);
        assert (lookup_copy_0[u_ssbf.last_idx_reg] == u_ssbf.last_entry_reg);
        assert (lookup_copy_1[u_ssbf.last_idx_reg] == u_ssbf.last_entry_reg);
      end

      // Lookup reads
      if (u_ssbf.lookup_valid_reg[0] && !(u_ssbf.last_valid_reg &&
                                           u_ssbf.last_idx_reg == u_ssbf.lookup_idx_reg[0+:IDX_W]))
      begin
        assert (u_ssbf.g_lookup[0].u_copy.rd_data_reg == lookup_copy_0[u_ssbf.lookup_idx_reg[0+:IDX_W]]);
      end
      if (u_ssbf.lookup_valid_reg[1] && !(u_ssbf.last_valid_reg &&
                                           u_ssbf.last_idx_reg == u_ssbf.lookup_idx_reg[IDX_W+:IDX_W]))
      begin
        assert (u_ssbf.g_lookup[1].u_copy.rd_data_reg ==
                lookup_copy_1[u_ssbf.lookup_idx_reg[IDX_W+:IDX_W]]);
      end

      // Held line event and late store
      if (event_held_watch_reg) assert (pend_valid && pend_watch);
      if (pend_valid) begin
        assert (pend_ssn == event_held_ssn_reg && pend_evt == event_held_evt_reg);
        assert (in_window(pend_ssn));
        assert (!stamp_below(stamp_top, '0, pend_ssn, pend_evt));
      end
      assert (pend_all == u_ssbf.reset_pulse_reg);
      if (u_ssbf.write_late_reg) assert (u_ssbf.write_valid_reg && u_ssbf.reset_pulse_reg);
      if (u_ssbf.reset_pulse_reg) begin
        assert (u_ssbf.entry_valid_reg == '0);
        assert (u_ssbf.alias_valid_reg == '0);
        assert (u_ssbf.event_valid_reg == '0);
      end

      // Entries, copies and row stamps
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_ssbf.entry_valid_reg[entry]) begin
          assert (lookup_copy_0[entry] == store_copy[entry]);
          assert (lookup_copy_1[entry] == store_copy[entry]);
          assert (store_stamp_ok(store_copy[entry][E_SSN+:SSN]));
          assert (in_window(store_copy[entry][E_PRIOR+:SSN]));
          assert (!ssn_after(store_copy[entry][E_PRIOR+:SSN], stamp_top));
        end
      end
      for (int row = 0; row < ROWS; row++) begin
        if (u_ssbf.alias_valid_reg[row]) begin
          assert (store_stamp_ok(u_ssbf.alias_ssn_reg[row]));
        end
        if (u_ssbf.event_valid_reg[row]) begin
          assert (in_window(u_ssbf.event_ssn_reg[row]));
          assert (!stamp_below(
              stamp_top, '0, u_ssbf.event_ssn_reg[row], u_ssbf.event_evt_reg[row]
          ));
          assert (!stamp_below(
              evt_max_ssn, evt_max_evt, u_ssbf.event_ssn_reg[row], u_ssbf.event_evt_reg[row]
          ));
        end
      end

      // Reference stamps
      assert ((next_stamp_reg - ssn_verify_reg) != '0);
      assert ((next_stamp_reg - ssn_verify_reg) <= STAMP_AHEAD + ONE);
      if (first_granule_reg) assert (last_stamp_reg == next_stamp_reg - ONE);
      for (int offset = 1; offset <= AHEAD; offset++) begin
        if (pending_reg[offset]) assert ((next_stamp_reg - ssn_verify_reg) > SSN'(offset));
      end
      if (committed_seen_reg) begin
        assert (!ssn_after(committed_ssn_reg, ssn_verify_reg));
        assert ((window_top - committed_ssn_reg) <= WINDOW);
      end
      assert (store_seen_reg == (pending_reg != '0 || committed_seen_reg));
      if (pending_reg != '0) assert (store_ssn_reg == ssn_verify_reg + pending_offset);
      if (pending_reg == '0 && committed_seen_reg) assert (store_ssn_reg == committed_ssn_reg);

      // Watched granule
      if (store_seen_reg) begin
        assert ((stamp_top - store_ssn_reg) <= WINDOW + STAMP_AHEAD - ONE);
        assert (ssn_after(next_stamp_reg, store_ssn_reg));
        assert (!stamp_below(
            effective_ssn, effective_evt, store_ssn_reg, '0
        ) || (write_pending && write_ssn == store_ssn_reg));
        assert (!stamp_below(
            top_effective_ssn, top_effective_evt, store_ssn_reg, '0
        ) || (write_pending && write_ssn == store_ssn_reg));
      end
      if (store_seen_reg) assert (!ssn_after(store_ssn_reg, store_max));
      if (event_seen_reg) begin
        assert (!stamp_below(evt_max_ssn, evt_max_evt, event_ssn_reg, event_evt_reg) ||
                (pend_valid && !stamp_below(pend_ssn, pend_evt, event_ssn_reg, event_evt_reg)));
        assert ((window_top - event_ssn_reg) <= WINDOW);
        assert (!stamp_below(stamp_top, '0, event_ssn_reg, event_evt_reg));
        assert (!stamp_below(base_ssn, base_evt, event_ssn_reg, event_evt_reg));
      end
    end
  end

  // Check lookups of the watched granule in the first stage
  wire [TAG_W-1:0] lookup_tag[2];
  wire [SSN-1:0] lookup_ssn[2];
  wire [EVT-1:0] lookup_evt[2];
  assign lookup_tag[0] = u_ssbf.lookup_tag_reg[0+:TAG_W];
  assign lookup_tag[1] = u_ssbf.lookup_tag_reg[TAG_W+:TAG_W];
  assign lookup_ssn[0] = u_ssbf.g_lookup[0].lookup_ssn;
  assign lookup_ssn[1] = u_ssbf.g_lookup[1].lookup_ssn;
  assign lookup_evt[0] = u_ssbf.g_lookup[0].lookup_evt;
  assign lookup_evt[1] = u_ssbf.g_lookup[1].lookup_evt;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      if (rst_n && (check_store_reg[port] || check_event_reg[port])) begin
        assert (u_ssbf.lookup_valid_reg[port]);
        assert ((u_ssbf.lookup_idx_reg[port*IDX_W+:IDX_W] == watch_idx &&
                 lookup_tag[port] == watch_tag) ||
                (u_ssbf.entry_valid_reg == '0 && u_ssbf.alias_valid_reg == '0 &&
                 u_ssbf.event_valid_reg == '0));
      end
      if (rst_n && check_store_reg[port]) begin
        assert (u_ssbf.lookup_mask_reg[port*8+watch_byte]);
        assert (store_seen_reg && store_ssn_reg == bound_store_ssn_reg);
        assert (!stamp_below(lookup_ssn[port], lookup_evt[port], bound_store_ssn_reg, '0));
      end
      if (rst_n && check_event_reg[port]) begin
        assert (event_seen_reg && event_ssn_reg == bound_event_ssn_reg &&
                event_evt_reg == bound_event_evt_reg);
        assert (!stamp_below(
            lookup_ssn[port], lookup_evt[port], bound_event_ssn_reg, bound_event_evt_reg
        ));
      end
    end
  end

  // Cover the main cases
  logic wrapped_reg;
  logic lowered_reg;
  wire lowering = u_ssbf.write_valid_reg && u_ssbf.write_idx_reg == watch_idx &&
      u_ssbf.same_line && ssn_after(
      u_ssbf.old_ssn, write_ssn
  );
  always_ff @(posedge clk) begin
    wrapped_reg <= rst_n && (wrapped_reg || wrap_reset_reg);
    lowered_reg <= rst_n && (lowered_reg || lowering);
  end

  always_comb begin
    if (rst_n) cover (answer_event_reg != 2'b00 && answer_event_evt_reg != '0);
    if (rst_n) cover (event_take && l1_valid && event_seen_reg);
    if (rst_n) cover (answer_store_reg != 2'b00 && wrapped_reg);
    if (rst_n) cover (answer_store_reg != 2'b00);
    if (rst_n) cover (check_store_reg != 2'b00 && watch_line_match && !watch_written);
    if (rst_n) cover (answer_store_reg != 2'b00 && lowered_reg);
  end

endmodule
