// SSN Bloom filter

`include "bsk_defines.vh"

module bsk_ssbf (
    input wire clk,
    input wire rst_n,

    // Lookups, answered two cycles later
    input  wire [                   1:0] s_rd_valid,
    input  wire [     2*`BSK_GRAN_W-1:0] s_rd_gran,
    input  wire [2*`BSK_SSBF_MASK_W-1:0] s_rd_mask,
    output wire [      2*`BSK_SSN_W-1:0] s_rd_ssn,
    output wire [      2*`BSK_EVT_W-1:0] s_rd_evt,
    output wire [                   1:0] s_rd_store,

    // Store stamp
    input wire                        s_gw_valid,
    input wire [     `BSK_GRAN_W-1:0] s_gw_gran,
    input wire [`BSK_SSBF_MASK_W-1:0] s_gw_mask,
    input wire [      `BSK_SSN_W-1:0] s_gw_ssn,

    // Line event
    input wire                   s_rw_valid,
    input wire [`BSK_LINE_W-1:0] s_rw_line,

    // Counters
    input wire [`BSK_SSN_W-1:0] ssn_complete,
    input wire [`BSK_SSN_W-1:0] ssn_verify,
    input wire                  sb_l1_ssn_valid,
    input wire [`BSK_SSN_W-1:0] sb_l1_ssn,

    // Conservative reset and mode
    input  wire                  wrap_reset,
    input  wire                  mode_reset,
    input  wire [           1:0] mode_size,
    input  wire                  mode_hash,
    output wire [`BSK_EVT_W-1:0] evt_count,
    output wire                  reset_pulse
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer EVT = `BSK_EVT_W;
  localparam integer ROW_W = `BSK_SSBF_ROW_W;
  localparam integer ROWS = `BSK_SSBF_ROWS;
  localparam integer GRANS = `BSK_SSBF_GRANS;
  localparam integer ENTRIES = ROWS * GRANS;
  localparam integer SEL_W = `BSK_SSBF_SEL_W;
  localparam integer IDX_W = ROW_W + SEL_W;
  localparam integer LINE_W = `BSK_LINE_W;
  localparam integer GRAN_W = `BSK_GRAN_W;
  localparam [EVT-1:0] EVT_MAX = {EVT{1'b1}};

  // Entry word
  localparam integer MASK_W = `BSK_SSBF_MASK_W;
  localparam integer TAG_W = `BSK_SSBF_TAG_W;
  localparam integer E_PRIOR = `BSK_SSBF_PRIOR_LSB;
  localparam integer E_MASK = `BSK_SSBF_MASK_LSB;
  localparam integer E_SSN = `BSK_SSBF_SSN_LSB;
  localparam integer E_TAG = `BSK_SSBF_TAG_LSB;
  localparam integer ENTRY_W = `BSK_SSBF_ENTRY_W;

  // Valid bits, row alias stamps and row event stamps
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [ROWS-1:0] alias_valid_reg;
  reg [SSN-1:0] alias_ssn_reg[0:ROWS-1];
  reg [ROWS-1:0] event_valid_reg;
  reg [SSN-1:0] event_ssn_reg[0:ROWS-1];
  reg [EVT-1:0] event_evt_reg[0:ROWS-1];

  // Floor and the largest stamps made since the last reset
  reg [SSN-1:0] floor_ssn_reg;
  reg [EVT-1:0] floor_evt_reg;
  reg [SSN-1:0] evt_max_ssn_reg;
  reg [EVT-1:0] evt_max_evt_reg;
  reg [SSN-1:0] store_max_reg;

  // Event count and the completion point it belongs to
  reg [EVT-1:0] count_reg;
  reg [SSN-1:0] count_ssn_reg;
  reg reset_pulse_reg;

  // Line event held for its row write
  reg event_seen_reg;
  reg running_reg;
  reg event_pend_all_reg;
  reg [ROW_W-1:0] event_pend_row_reg;
  reg [SSN-1:0] event_pend_ssn_reg;
  reg [EVT-1:0] event_pend_evt_reg;
  wire event_pend_valid = event_seen_reg && running_reg;

  // Store write pipeline
  reg write_valid_reg;
  reg write_late_reg;
  reg [IDX_W-1:0] write_idx_reg;
  reg [TAG_W-1:0] write_tag_reg;
  reg [MASK_W-1:0] write_mask_reg;
  reg [SSN-1:0] write_ssn_reg;
  reg last_valid_reg;
  reg [IDX_W-1:0] last_idx_reg;
  reg [ENTRY_W-1:0] last_entry_reg;

  // Lookup pipeline
  reg [1:0] lookup_valid_reg;
  reg [2*IDX_W-1:0] lookup_idx_reg;
  reg [2*TAG_W-1:0] lookup_tag_reg;
  reg [2*MASK_W-1:0] lookup_mask_reg;
  reg [2*SSN-1:0] out_ssn_reg;
  reg [2*EVT-1:0] out_evt_reg;
  reg [1:0] out_store_reg;

  // Stamp a is newer than stamp b, SSN modulo 2^SSN first, then the count
  function automatic newer;
    input [SSN-1:0] a_ssn;
    input [EVT-1:0] a_evt;
    input [SSN-1:0] b_ssn;
    input [EVT-1:0] b_evt;
    reg [SSN-1:0] diff;
    begin
      diff = a_ssn - b_ssn;
      if (diff == {SSN{1'b0}}) newer = a_evt > b_evt;
      else newer = !diff[SSN-1];
    end
  endfunction

  // Row of a line for the active size and hash
  function automatic [ROW_W-1:0] row_of;
    input [LINE_W-1:0] line;
    input [1:0] size;
    input hash;
    reg [LINE_W+ROW_W-1:0] padded;
    reg [ROW_W-1:0] fold;
    integer chunk;
    begin
      padded = {{ROW_W{1'b0}}, line};
      fold   = {ROW_W{1'b0}};
      for (chunk = 0; chunk < LINE_W; chunk = chunk + ROW_W) begin
        fold = fold ^ padded[chunk+:ROW_W];
      end
      row_of = (hash ? fold : line[ROW_W-1:0]) & ({ROW_W{1'b1}} >> size);
    end
  endfunction

  // Clear the event count whenever ssn_complete moves
  // count_reg leaves out the line event of the previous cycle, which is added back
  // from event_pend_valid, so that s_rw_valid from the L1 meets only a flop.
  wire complete_moved = (count_ssn_reg != ssn_complete);
  wire [EVT-1:0] count_held = (count_reg == EVT_MAX) ? EVT_MAX : count_reg + 1'b1;
  wire [EVT-1:0] count_kept = event_pend_valid ? count_held : count_reg;
  wire [EVT-1:0] count_now = complete_moved ? {EVT{1'b0}} : count_kept;
  wire count_full = (count_now == EVT_MAX);

  // Pick the event stamp
  reg [SSN-1:0] event_ssn;
  reg [EVT-1:0] event_evt;
  always @* begin
    if (sb_l1_ssn_valid) begin
      event_ssn = sb_l1_ssn + 1'b1;
      event_evt = {EVT{1'b0}};
    end else if (count_full) begin
      event_ssn = ssn_complete + 1'b1;
      event_evt = {EVT{1'b0}};
    end else begin
      event_ssn = ssn_complete;
      event_evt = count_now + 1'b1;
    end
  end

  wire [IDX_W-1:0] store_idx = {
    row_of(s_gw_gran[GRAN_W-1:SEL_W], mode_size, mode_hash), s_gw_gran[SEL_W-1:0]
  };
  wire conservative_reset = wrap_reset || mode_reset;

  // Register the line event
  // The row write lands a cycle after the event to keep the L1 event path short,
  // and the lookups compare their row with the held event meanwhile. An event in
  // a conservative reset cycle is raised into the floor instead, and meanwhile
  // hits every lookup.
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg        <= 1'b0;
      event_pend_all_reg <= 1'b0;
    end else begin
      running_reg        <= 1'b1;
      event_pend_all_reg <= conservative_reset;
    end
  end

  // Hold the line event
  // s_rw_valid comes late from the L1, so its flop has no reset gate in front, and
  // running_reg masks it in the first cycle after reset.
  always @(posedge clk) begin
    event_seen_reg     <= s_rw_valid;
    event_pend_row_reg <= row_of(s_rw_line, mode_size, mode_hash);
    event_pend_ssn_reg <= event_ssn;
    event_pend_evt_reg <= event_evt;
  end

  wire [ROW_W-1:0] event_row = event_pend_row_reg;
  wire event_row_write = event_pend_valid && !event_pend_all_reg;
  wire event_floor_write = event_pend_valid && event_pend_all_reg;

  // Track the largest stamps, the held event included
  wire event_raises_max = newer(
      event_pend_ssn_reg, event_pend_evt_reg, evt_max_ssn_reg, evt_max_evt_reg
  );
  wire event_max_write = event_pend_valid && event_raises_max;
  wire [SSN-1:0] evt_max_ssn_next = event_max_write ? event_pend_ssn_reg : evt_max_ssn_reg;
  wire [EVT-1:0] evt_max_evt_next = event_max_write ? event_pend_evt_reg : evt_max_evt_reg;
  wire store_raises_max = newer(s_gw_ssn, {EVT{1'b0}}, store_max_reg, {EVT{1'b0}});
  wire [SSN-1:0] store_max_next = (s_gw_valid && store_raises_max) ? s_gw_ssn : store_max_reg;

  // Set the floor at the largest stamp the filter can hold
  // Take the largest store stamp written, not ssn_verify alone, because verify
  // stamps a store before it commits. A store or event taken in the reset cycle
  // is raised into the floor in the next cycle instead, because its row was
  // picked under a size and hash that the reset may retire.
  wire [SSN-1:0] store_floor = newer(
      ssn_verify, {EVT{1'b0}}, store_max_reg, {EVT{1'b0}}
  ) ? ssn_verify : store_max_reg;
  wire events_above_stores = newer(evt_max_ssn_next, evt_max_evt_next, store_floor, {EVT{1'b0}});
  wire [SSN-1:0] new_floor_ssn = events_above_stores ? evt_max_ssn_next : store_floor;
  wire [EVT-1:0] new_floor_evt = events_above_stores ? evt_max_evt_next : {EVT{1'b0}};

  // Entry copies, one per lookup port and one for the store write
  wire [ENTRY_W-1:0] write_entry;
  wire [ENTRY_W-1:0] store_read;
  wire [2*ENTRY_W-1:0] lookup_read;

  bsk_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_store_copy (
      .clk    (clk),
      .rd_en  (s_gw_valid),
      .rd_addr(store_idx),
      .rd_data(store_read),
      .wr_en  (write_valid_reg),
      .wr_addr(write_idx_reg),
      .wr_data(write_entry)
  );

  // Register the store for its write cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      write_late_reg  <= 1'b0;
      last_valid_reg  <= 1'b0;
    end else begin
      write_valid_reg <= s_gw_valid;
      write_late_reg  <= s_gw_valid && conservative_reset;
      last_valid_reg  <= write_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_gw_valid) begin
      write_idx_reg  <= store_idx;
      write_tag_reg  <= s_gw_gran[SEL_W+ROW_W+:TAG_W];
      write_mask_reg <= s_gw_mask;
      write_ssn_reg  <= s_gw_ssn;
    end
    if (write_valid_reg) begin
      last_idx_reg   <= write_idx_reg;
      last_entry_reg <= write_entry;
    end
  end

  // Take the old entry, bypassing the write of the previous cycle
  // The copy returns old data for a location written in the cycle it is read.
  wire [ROW_W-1:0] write_row = write_idx_reg[IDX_W-1:SEL_W];
  wire old_valid = entry_valid_reg[write_idx_reg];
  wire [ENTRY_W-1:0] old_entry = (last_valid_reg && last_idx_reg == write_idx_reg) ?
      last_entry_reg : store_read;
  wire [SSN-1:0] old_ssn = old_entry[E_SSN+:SSN];
  wire [MASK_W-1:0] old_mask = old_entry[E_MASK+:MASK_W];
  wire same_line = old_valid && old_entry[E_TAG+:TAG_W] == write_tag_reg;

  // Merge the old stamp into the alias stamp when the line changes
  wire [SSN-1:0] spill_base = alias_valid_reg[write_row] ? alias_ssn_reg[write_row] : floor_ssn_reg;
  wire [SSN-1:0] spill_ssn = (old_valid && newer(
      old_ssn, {EVT{1'b0}}, spill_base, {EVT{1'b0}}
  )) ? old_ssn : spill_base;

  // Form the new entry
  // The prior stamp moves up to the old store only when that store wrote a byte
  // outside the new mask, so repeated stores to the same bytes keep it low.
  wire [SSN-1:0] write_prior = !same_line ? spill_ssn :
      ((old_mask & ~write_mask_reg) != {MASK_W{1'b0}}) ? old_ssn : old_entry[E_PRIOR+:SSN];
  assign write_entry = {write_tag_reg, write_ssn_reg, write_mask_reg, write_prior};

  // Write valid bits, alias stamps and event stamps
  always @(posedge clk) begin
    if (!rst_n || conservative_reset) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
      alias_valid_reg <= {ROWS{1'b0}};
      event_valid_reg <= {ROWS{1'b0}};
    end else begin
      if (write_valid_reg) begin
        entry_valid_reg[write_idx_reg] <= 1'b1;
        if (!same_line) alias_valid_reg[write_row] <= 1'b1;
      end
      if (event_row_write) event_valid_reg[event_row] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (write_valid_reg && !same_line) alias_ssn_reg[write_row] <= spill_ssn;
  end

  // Raise the event stamp of the row, never lower it
  wire event_raise = !event_valid_reg[event_row] || newer(
      event_pend_ssn_reg, event_pend_evt_reg, event_ssn_reg[event_row], event_evt_reg[event_row]
  );
  always @(posedge clk) begin
    if (event_row_write && event_raise) begin
      event_ssn_reg[event_row] <= event_pend_ssn_reg;
      event_evt_reg[event_row] <= event_pend_evt_reg;
    end
  end

  // Pick the late store or event that raises the floor
  wire pend_raises_floor = event_floor_write && newer(
      event_pend_ssn_reg, event_pend_evt_reg, floor_ssn_reg, floor_evt_reg
  );
  wire write_raises_floor = write_late_reg && newer(
      write_ssn_reg, {EVT{1'b0}}, floor_ssn_reg, floor_evt_reg
  );
  wire write_over_pend = !event_floor_write || newer(
      write_ssn_reg, {EVT{1'b0}}, event_pend_ssn_reg, event_pend_evt_reg
  );
  wire floor_take_write = write_raises_floor && write_over_pend;

  // Update the floor, maxima and event count
  always @(posedge clk) begin
    if (!rst_n) begin
      floor_ssn_reg   <= {SSN{1'b0}};
      floor_evt_reg   <= {EVT{1'b0}};
      evt_max_ssn_reg <= {SSN{1'b0}};
      evt_max_evt_reg <= {EVT{1'b0}};
      store_max_reg   <= {SSN{1'b0}};
      count_reg       <= {EVT{1'b0}};
      count_ssn_reg   <= {SSN{1'b0}};
      reset_pulse_reg <= 1'b0;
    end else begin
      reset_pulse_reg <= conservative_reset;
      count_ssn_reg   <= ssn_complete;
      count_reg       <= count_now;

      // Restart the maxima at the floor so that they never age past the compare window
      if (conservative_reset) begin
        floor_ssn_reg   <= new_floor_ssn;
        floor_evt_reg   <= new_floor_evt;
        evt_max_ssn_reg <= new_floor_ssn;
        evt_max_evt_reg <= new_floor_evt;
        store_max_reg   <= s_gw_valid ? s_gw_ssn : new_floor_ssn;
      end else begin
        if (floor_take_write) begin
          floor_ssn_reg <= write_ssn_reg;
          floor_evt_reg <= {EVT{1'b0}};
        end else if (pend_raises_floor) begin
          floor_ssn_reg <= event_pend_ssn_reg;
          floor_evt_reg <= event_pend_evt_reg;
        end
        evt_max_ssn_reg <= evt_max_ssn_next;
        evt_max_evt_reg <= evt_max_evt_next;
        store_max_reg   <= store_max_next;
      end
    end
  end

  // Register the lookup valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 2'b00;
    end else begin
      lookup_valid_reg <= s_rd_valid;
    end
  end

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_lookup
      wire [GRAN_W-1:0] gran_in = s_rd_gran[port*GRAN_W+:GRAN_W];
      wire [IDX_W-1:0] idx_in = {
        row_of(gran_in[GRAN_W-1:SEL_W], mode_size, mode_hash), gran_in[SEL_W-1:0]
      };

      bsk_ram_1r1w #(
          .DEPTH(ENTRIES),
          .WIDTH(ENTRY_W)
      ) u_copy (
          .clk    (clk),
          .rd_en  (s_rd_valid[port]),
          .rd_addr(idx_in),
          .rd_data(lookup_read[port*ENTRY_W+:ENTRY_W]),
          .wr_en  (write_valid_reg),
          .wr_addr(write_idx_reg),
          .wr_data(write_entry)
      );

      always @(posedge clk) begin
        if (s_rd_valid[port]) begin
          lookup_idx_reg[port*IDX_W+:IDX_W] <= idx_in;
          lookup_tag_reg[port*TAG_W+:TAG_W] <= gran_in[SEL_W+ROW_W+:TAG_W];
          lookup_mask_reg[port*MASK_W+:MASK_W] <= s_rd_mask[port*MASK_W+:MASK_W];
        end
      end

      // Take the entry as the stores issued up to the lookup cycle left it
      // A store issued in the lookup cycle is in its write cycle now, and one
      // issued a cycle earlier was written while the copy was read.
      wire [IDX_W-1:0] idx = lookup_idx_reg[port*IDX_W+:IDX_W];
      wire [TAG_W-1:0] tag = lookup_tag_reg[port*TAG_W+:TAG_W];
      wire [MASK_W-1:0] mask = lookup_mask_reg[port*MASK_W+:MASK_W];
      wire [ROW_W-1:0] row = idx[IDX_W-1:SEL_W];
      wire last_hit = last_valid_reg && last_idx_reg == idx;
      wire [ENTRY_W-1:0] entry = last_hit ? last_entry_reg : lookup_read[port*ENTRY_W+:ENTRY_W];

      // Take a store in its write cycle only where it covers the lookup
      // The merged entry is too late for this cycle. A store that shares no byte
      // with the lookup, or has another tag, leaves the lookup's bytes as they
      // were, so the entry and alias stamp from before the write answer it.
      wire write_hit = write_valid_reg && write_idx_reg == idx && write_tag_reg == tag &&
          (write_mask_reg & mask) != {MASK_W{1'b0}};

      // Choose the stamp of the entry for the line and bytes of the lookup
      wire line_match = entry[E_TAG+:TAG_W] == tag;
      wire bytes_match = (entry[E_MASK+:MASK_W] & mask) != {MASK_W{1'b0}};
      wire alias_valid = alias_valid_reg[row];
      wire store_valid = write_hit || (entry_valid_reg[idx] && (line_match || alias_valid));
      wire [SSN-1:0] store_ssn = write_hit ? write_ssn_reg : !line_match ? alias_ssn_reg[row] :
          bytes_match ? entry[E_SSN+:SSN] : entry[E_PRIOR+:SSN];
      wire store_named = write_hit || line_match;

      // Take the largest of the store, row event, held event and floor stamps
      // The compares run side by side to keep one compare on the path.
      wire event_valid = event_valid_reg[row];
      wire [SSN-1:0] row_event_ssn = event_ssn_reg[row];
      wire [EVT-1:0] row_event_evt = event_evt_reg[row];
      wire pend_hit = event_pend_valid && (event_pend_all_reg || event_row == row);
      wire store_over_event = !event_valid || newer(
          store_ssn, {EVT{1'b0}}, row_event_ssn, row_event_evt
      );
      wire store_over_pend = !pend_hit || newer(
          store_ssn, {EVT{1'b0}}, event_pend_ssn_reg, event_pend_evt_reg
      );
      wire store_over_floor = newer(store_ssn, {EVT{1'b0}}, floor_ssn_reg, floor_evt_reg);
      wire event_over_pend = !pend_hit || newer(
          row_event_ssn, row_event_evt, event_pend_ssn_reg, event_pend_evt_reg
      );
      wire event_over_floor = event_valid && newer(
          row_event_ssn, row_event_evt, floor_ssn_reg, floor_evt_reg
      );
      wire pend_over_floor = pend_hit && newer(
          event_pend_ssn_reg, event_pend_evt_reg, floor_ssn_reg, floor_evt_reg
      );
      wire take_store = store_valid && store_over_floor && store_over_event && store_over_pend;
      wire take_event = event_over_floor && event_over_pend;
      wire [SSN-1:0] lookup_ssn = take_store ? store_ssn :
          take_event ? row_event_ssn : pend_over_floor ? event_pend_ssn_reg : floor_ssn_reg;
      wire [EVT-1:0] lookup_evt = take_store ? {EVT{1'b0}} :
          take_event ? row_event_evt : pend_over_floor ? event_pend_evt_reg : floor_evt_reg;

      always @(posedge clk) begin
        if (lookup_valid_reg[port]) begin
          out_ssn_reg[port*SSN+:SSN] <= lookup_ssn;
          out_evt_reg[port*EVT+:EVT] <= lookup_evt;
          out_store_reg[port]        <= take_store && store_named;
        end
      end
    end
  endgenerate

  assign s_rd_ssn    = out_ssn_reg;
  assign s_rd_evt    = out_evt_reg;
  assign s_rd_store  = out_store_reg;
  assign evt_count   = count_now;
  assign reset_pulse = reset_pulse_reg;

endmodule
