// SSN Bloom filter

`include "bsk_defines.vh"

module bsk_ssbf (
    input wire clk,
    input wire rst_n,

    // Lookups, answered two cycles later
    input  wire [              1:0] s_rd_valid,
    input  wire [2*`BSK_GRAN_W-1:0] s_rd_gran,
    output wire [ 2*`BSK_SSN_W-1:0] s_rd_ssn,
    output wire [ 2*`BSK_EVT_W-1:0] s_rd_evt,

    // Store stamp
    input wire                   s_gw_valid,
    input wire [`BSK_GRAN_W-1:0] s_gw_gran,
    input wire [ `BSK_SSN_W-1:0] s_gw_ssn,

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
  localparam integer IDX_W = ROW_W + 3;
  localparam integer LINE_W = `BSK_LINE_W;
  localparam integer GRAN_W = `BSK_GRAN_W;
  localparam [EVT-1:0] EVT_MAX = {EVT{1'b1}};

  // Stamp array
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [SSN-1:0] entry_ssn_reg[0:ENTRIES-1];
  reg [EVT-1:0] entry_evt_reg[0:ENTRIES-1];

  // Partial line tags and a row alias stamp
  // An entry keeps the tag of the line that stamped it. A store from another
  // line moves the entry's stamp into the row's alias stamp first, and a lookup
  // whose tag differs takes the alias stamp. A stamp leaves an entry only into
  // the alias stamp, so a lookup still covers every store to its granule and
  // every event on its line.
  localparam integer TAG_W = 6;
  reg [ENTRIES-1:0] entry_tagged_reg;
  reg [TAG_W-1:0] entry_tag_reg[0:ENTRIES-1];
  reg [ROWS-1:0] alias_valid_reg;
  reg [SSN-1:0] alias_ssn_reg[0:ROWS-1];
  reg [EVT-1:0] alias_evt_reg[0:ROWS-1];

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

  // Lookup pipeline
  reg [1:0] lookup_valid_reg;
  reg [2*IDX_W-1:0] lookup_idx_reg;
  reg [2*SSN-1:0] out_ssn_reg;
  reg [2*EVT-1:0] out_evt_reg;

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
  wire complete_moved = (count_ssn_reg != ssn_complete);
  wire [EVT-1:0] count_now = complete_moved ? {EVT{1'b0}} : count_reg;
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

  // Index the writes
  wire [ROW_W-1:0] event_row = row_of(s_rw_line, mode_size, mode_hash);
  wire [IDX_W-1:0] store_idx = {
    row_of(s_gw_gran[GRAN_W-1:3], mode_size, mode_hash), s_gw_gran[2:0]
  };

  // Track the largest stamps, this cycle's writes included
  wire event_raises_max = newer(event_ssn, event_evt, evt_max_ssn_reg, evt_max_evt_reg);
  wire [SSN-1:0] evt_max_ssn_next = (s_rw_valid && event_raises_max) ? event_ssn : evt_max_ssn_reg;
  wire [EVT-1:0] evt_max_evt_next = (s_rw_valid && event_raises_max) ? event_evt : evt_max_evt_reg;
  wire store_raises_max = newer(s_gw_ssn, {EVT{1'b0}}, store_max_reg, {EVT{1'b0}});
  wire [SSN-1:0] store_max_next = (s_gw_valid && store_raises_max) ? s_gw_ssn : store_max_reg;

  // Set the floor at the largest stamp the filter can hold
  // Take the largest store stamp written, not ssn_verify alone, because verify
  // stamps a store before it commits.
  wire conservative_reset = wrap_reset || mode_reset;
  wire [SSN-1:0] store_floor = newer(
      ssn_verify, {EVT{1'b0}}, store_max_next, {EVT{1'b0}}
  ) ? ssn_verify : store_max_next;
  wire events_above_stores = newer(evt_max_ssn_next, evt_max_evt_next, store_floor, {EVT{1'b0}});
  wire [SSN-1:0] new_floor_ssn = events_above_stores ? evt_max_ssn_next : store_floor;
  wire [EVT-1:0] new_floor_evt = events_above_stores ? evt_max_evt_next : {EVT{1'b0}};

  // Compare the event row once, eight entries wide
  reg [GRANS-1:0] raise_entry;
  integer gran;
  always @* begin
    for (gran = 0; gran < GRANS; gran = gran + 1) begin
      raise_entry[gran] = !entry_valid_reg[{event_row, gran[2:0]}] || newer(
        event_ssn,
        event_evt,
        entry_ssn_reg[{event_row, gran[2:0]}],
        entry_evt_reg[{event_row, gran[2:0]}]
      );
    end
  end

  // Write the stamp array
  wire [TAG_W-1:0] store_tag = s_gw_gran[3+ROW_W+:TAG_W];
  wire [ROW_W-1:0] store_row = store_idx[IDX_W-1:3];
  wire store_hit_valid = entry_valid_reg[store_idx];
  wire store_same_tag = store_hit_valid && entry_tagged_reg[store_idx] &&
      entry_tag_reg[store_idx] == store_tag;
  wire store_row_event = s_rw_valid && event_row == store_row;
  reg [SSN-1:0] spill_ssn;
  reg [EVT-1:0] spill_evt;
  always @* begin
    spill_ssn = alias_valid_reg[store_row] ? alias_ssn_reg[store_row] : floor_ssn_reg;
    spill_evt = alias_valid_reg[store_row] ? alias_evt_reg[store_row] : floor_evt_reg;
    if (store_hit_valid && newer(
            entry_ssn_reg[store_idx], entry_evt_reg[store_idx], spill_ssn, spill_evt
        )) begin
      spill_ssn = entry_ssn_reg[store_idx];
      spill_evt = entry_evt_reg[store_idx];
    end
    if (store_row_event && newer(event_ssn, event_evt, spill_ssn, spill_evt)) begin
      spill_ssn = event_ssn;
      spill_evt = event_evt;
    end
  end
  wire row_alias_raise = !alias_valid_reg[event_row] || newer(
      event_ssn, event_evt, alias_ssn_reg[event_row], alias_evt_reg[event_row]
  );
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg  <= {ENTRIES{1'b0}};
      entry_tagged_reg <= {ENTRIES{1'b0}};
      alias_valid_reg  <= {ROWS{1'b0}};
    end else if (conservative_reset) begin
      entry_valid_reg  <= {ENTRIES{1'b0}};
      entry_tagged_reg <= {ENTRIES{1'b0}};
      alias_valid_reg  <= {ROWS{1'b0}};
    end else begin
      if (s_rw_valid) begin
        for (slot = 0; slot < GRANS; slot = slot + 1) begin
          if (raise_entry[slot]) begin
            entry_ssn_reg[{event_row, slot[2:0]}] <= event_ssn;
            entry_evt_reg[{event_row, slot[2:0]}] <= event_evt;
          end
          if (!entry_valid_reg[{event_row, slot[2:0]}])
            entry_tagged_reg[{event_row, slot[2:0]}] <= 1'b0;
          entry_valid_reg[{event_row, slot[2:0]}] <= 1'b1;
        end
        if (row_alias_raise) begin
          alias_ssn_reg[event_row]   <= event_ssn;
          alias_evt_reg[event_row]   <= event_evt;
          alias_valid_reg[event_row] <= 1'b1;
        end
      end

      if (s_gw_valid) begin
        entry_ssn_reg[store_idx] <= s_gw_ssn;
        entry_evt_reg[store_idx] <= {EVT{1'b0}};
        entry_valid_reg[store_idx] <= 1'b1;
        entry_tag_reg[store_idx] <= store_tag;
        entry_tagged_reg[store_idx] <= 1'b1;
        if (!store_same_tag) begin
          alias_ssn_reg[store_row]   <= spill_ssn;
          alias_evt_reg[store_row]   <= spill_evt;
          alias_valid_reg[store_row] <= 1'b1;
        end
      end
    end
  end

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
      if (s_rw_valid) count_reg <= count_full ? EVT_MAX : count_now + 1'b1;
      else count_reg <= count_now;

      // Restart the maxima at the floor so that they never age past the compare window
      if (conservative_reset) begin
        floor_ssn_reg   <= new_floor_ssn;
        floor_evt_reg   <= new_floor_evt;
        evt_max_ssn_reg <= new_floor_ssn;
        evt_max_evt_reg <= new_floor_evt;
        store_max_reg   <= new_floor_ssn;
      end else begin
        evt_max_ssn_reg <= evt_max_ssn_next;
        evt_max_evt_reg <= evt_max_evt_next;
        store_max_reg   <= store_max_next;
      end
    end
  end

  // Register the lookup index
  // Writes of this cycle land at its end, so the array read of the next stage sees them.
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
      wire [ IDX_W-1:0] idx_in = {row_of(gran_in[GRAN_W-1:3], mode_size, mode_hash), gran_in[2:0]};

      always @(posedge clk) begin
        if (s_rd_valid[port]) lookup_idx_reg[port*IDX_W+:IDX_W] <= idx_in;
      end

      // Take the larger of the entry and the floor
      wire [IDX_W-1:0] idx = lookup_idx_reg[port*IDX_W+:IDX_W];
      reg  [TAG_W-1:0] tag_reg;
      always @(posedge clk) if (s_rd_valid[port]) tag_reg <= gran_in[3+ROW_W+:TAG_W];
      wire [ROW_W-1:0] row = idx[IDX_W-1:3];
      wire tag_ok = !entry_tagged_reg[idx] || entry_tag_reg[idx] == tag_reg;
      wire hit_valid = tag_ok ? entry_valid_reg[idx] : alias_valid_reg[row];
      wire [SSN-1:0] hit_ssn = tag_ok ? entry_ssn_reg[idx] : alias_ssn_reg[row];
      wire [EVT-1:0] hit_evt = tag_ok ? entry_evt_reg[idx] : alias_evt_reg[row];
      wire take_entry = hit_valid && newer(hit_ssn, hit_evt, floor_ssn_reg, floor_evt_reg);

      always @(posedge clk) begin
        if (lookup_valid_reg[port]) begin
          out_ssn_reg[port*SSN+:SSN] <= take_entry ? hit_ssn : floor_ssn_reg;
          out_evt_reg[port*EVT+:EVT] <= take_entry ? hit_evt : floor_evt_reg;
        end
      end
    end
  endgenerate

  assign s_rd_ssn    = out_ssn_reg;
  assign s_rd_evt    = out_evt_reg;
  assign evt_count   = count_now;
  assign reset_pulse = reset_pulse_reg;

endmodule
