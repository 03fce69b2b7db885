// Store buffer

`include "bsk_defines.vh"

module bsk_sb (
    input wire clk,
    input wire rst_n,

    // Tracker
    input wire [`BSK_SSN_W-1:0] elig_ssn,
    input wire [`BSK_SSN_W-1:0] ssn_complete,

    // SQ fill read
    output wire                   m_sbf_rd_en,
    output wire [ `BSK_SSN_W-1:0] m_sbf_rd_ssn,
    input  wire [  `BSK_OP_W-1:0] m_sbf_op,
    input  wire [`BSK_SIZE_W-1:0] m_sbf_size,
    input  wire [  `BSK_PA_W-1:0] m_sbf_paddr,
    // A second part always starts on an 8-byte boundary
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `BSK_PA_W-1:0] m_sbf_paddr2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   m_sbf_split,
    input  wire                   m_sbf_uncached,
    input  wire [  `BSK_XLEN-1:0] m_sbf_data,

    // Drain lanes
    output wire [                  1:0] m_dr_req_valid,
    output wire [    2*`BSK_LINE_W-1:0] m_dr_req_line,
    output wire [ 2*`BSK_DR_SLOT_W-1:0] m_dr_req_slot,
    input  wire [                  1:0] m_dr_grant_valid,
    // The L1 keeps the granted way itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  2*`BSK_L1_WAY_W-1:0] m_dr_grant_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  1:0] m_dr_grant_error,
    output wire [                  1:0] m_dr_wr_valid,
    output wire [ 2*`BSK_DR_SLOT_W-1:0] m_dr_wr_slot,
    output wire [ 2*`BSK_L1_BANK_W-1:0] m_dr_wr_bank,
    output wire [      2*`BSK_XLEN-1:0] m_dr_wr_data,
    output wire [2*`BSK_WORD_BYTES-1:0] m_dr_wr_mask,
    input  wire [                  1:0] m_dr_wr_ready,
    output wire [  2*`BSK_DR_SLOTS-1:0] m_dr_release,

    // Uncached store
    output wire                       m_uc_valid,
    input  wire                       m_uc_ready,
    output wire [      `BSK_PA_W-1:0] m_uc_addr,
    output wire [    `BSK_SIZE_W-1:0] m_uc_size,
    output wire [      `BSK_XLEN-1:0] m_uc_data,
    output wire [`BSK_WORD_BYTES-1:0] m_uc_mask,
    input  wire                       m_uc_done_valid,
    input  wire                       m_uc_done_error,

    // Completion
    output wire                  cmp_valid,
    output wire [`BSK_SSN_W-1:0] cmp_ssn,
    output wire                  l1_ssn_valid,
    output wire [`BSK_SSN_W-1:0] l1_ssn,
    output wire                  full,
    output wire                  bus_error
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LINE = `BSK_LINE_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer N = `BSK_SB_N;
  localparam integer IW = `BSK_SB_W;
  localparam integer BW = `BSK_L1_BANK_W;
  localparam integer WORD = `BSK_WORD_BYTES;
  localparam integer WORDS = `BSK_L1_BANKS;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer BYTE_W = `BSK_BYTE_W;
  localparam integer LINE_BYTES = `BSK_LINE_BYTES;
  localparam integer LINE_BITS = LINE_BYTES * BYTE_W;
  localparam [IW:0] FULL_COUNT = N[IW:0];
  localparam integer SLOTS = `BSK_DR_SLOTS;
  localparam integer SLW = `BSK_DR_SLOT_W;
  localparam [SLW:0] SLOT_COUNT = SLOTS[SLW:0];
  localparam [3:0] WORDS_AHEAD = 4'd2;

  localparam [1:0] UC_IDLE = 2'd0;
  localparam [1:0] UC_SEND = 2'd1;
  localparam [1:0] UC_WAIT = 2'd2;

  // Widen a count of up to two entries
  // The pointers are only IW bits wide, so a step of two wraps to zero in a
  // two-entry buffer, which is its place modulo N.
  function automatic [IW:0] entry_count;
    input [1:0] value;
    begin
      entry_count = {(IW + 1) {1'b0}};
      entry_count[1:0] = value;
    end
  endfunction

  // List the words that hold a byte of a line mask
  function automatic [WORDS-1:0] mask_words;
    input [LINE_BYTES-1:0] mask;
    integer word;
    begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mask_words[word] = |mask[word*WORD+:WORD];
      end
    end
  endfunction

  // Keep the lowest word of a list, or word 0 of an empty list
  function automatic [WORDS-1:0] lowest_word;
    input [WORDS-1:0] words;
    reg seen;
    integer word;
    begin
      seen = 1'b0;
      for (word = 0; word < WORDS; word = word + 1) begin
        lowest_word[word] = words[word] && !seen;
        seen = seen || words[word];
      end
      lowest_word[0] = lowest_word[0] || !seen;
    end
  endfunction

  // Compare SSNs modulo their width
  function automatic younger;
    input [SSN-1:0] a;
    input [SSN-1:0] b;
    reg [SSN-1:0] diff;
    begin
      diff = a - b;
      younger = diff != {SSN{1'b0}} && !diff[SSN-1];
    end
  endfunction

  // Entries
  reg [LINE-1:0] line_reg[0:N-1];
  reg [LINE_BITS-1:0] data_reg[0:N-1];
  reg [LINE_BYTES-1:0] mask_reg[0:N-1];
  reg [WORDS-1:0] words_reg[0:N-1];
  reg [SSN-1:0] cmp_ssn_reg[0:N-1];
  reg [SSN-1:0] top_ssn_reg[0:N-1];
  reg [N-1:0] uncached_reg;
  reg [`BSK_ADDR_LINE_LSB-1:0] uc_offset_reg[0:N-1];
  reg [`BSK_SIZE_W-1:0] uc_size_reg[0:N-1];
  reg [N-1:0] done_reg;
  reg [N-1:0] written_reg;
  reg [N-1:0] dropped_reg;
  reg [N-1:0] entry_lane_reg;
  reg [SLW-1:0] entry_slot_reg[0:N-1];

  // Queue pointers
  reg [IW-1:0] head_reg;
  reg [IW-1:0] tail_reg;
  reg [IW-1:0] start_reg;
  reg [IW:0] count_reg;
  reg [IW:0] started_reg;
  reg [IW-1:0] release_reg;
  reg [IW:0] unreleased_reg;

  // Fill pipeline
  reg [SSN-1:0] next_ssn_reg;
  reg fill_valid_reg;
  reg [SSN-1:0] fill_ssn_reg;

  // Lanes and uncached port
  reg [1:0] req_busy_reg;
  reg [IW-1:0] req_entry_reg[0:1];
  reg [SLW-1:0] req_slot_reg[0:1];
  reg [SLW:0] lane_tail_reg[0:1];
  reg [SLW:0] lane_head_reg[0:1];
  reg [SLW:0] lane_write_reg[0:1];
  reg [3:0] words_left_reg[0:1];
  reg [1:0] write_fresh_reg;
  reg [IW-1:0] slot_entry_reg[0:2*SLOTS-1];
  reg [WORDS-1:0] slot_words_reg[0:2*SLOTS-1];
  reg last_lane_reg;
  reg [1:0] uc_state_reg;
  reg [IW-1:0] uc_entry_reg;
  reg l1_written_reg;
  reg [SSN-1:0] l1_ssn_reg;
  reg bus_error_reg;

  // Retire finished entries from the head, two at most
  wire [IW-1:0] head_next = head_reg + 1'b1;
  wire pop_first = count_reg != 0 && done_reg[head_reg];
  wire pop_second = pop_first && count_reg > 1 && done_reg[head_next];
  wire [IW:0] pop_count = entry_count({1'b0, pop_first} + {1'b0, pop_second});
  wire [SSN-1:0] pop_ssn = pop_second ? cmp_ssn_reg[head_next] : cmp_ssn_reg[head_reg];

  // Count the entries that stay after this cycle's retirement
  // A store can then take an entry in the cycle the head leaves, so a full
  // buffer loses no read when it drains.
  wire [IW:0] kept_count = count_reg - pop_count;

  // Issue one SQ read per cycle while the next store is eligible
  wire rd_en = !younger(next_ssn_reg, elig_ssn) && kept_count != FULL_COUNT;

  // Place the store read last cycle
  wire fill_atomic = m_sbf_op == `BSK_OP_SC || m_sbf_op == `BSK_OP_AMO;
  wire [LINE-1:0] fill_line = m_sbf_paddr[PA-1:`BSK_ADDR_LINE_LSB];
  wire [LINE-1:0] fill_line2 = m_sbf_paddr2[PA-1:`BSK_ADDR_LINE_LSB];
  wire fill_cross = m_sbf_split && fill_line2 != fill_line;
  wire [IW-1:0] youngest = tail_reg - 1'b1;

  // Entries not yet started sit at the young end of the queue
  wire start_exists = started_reg < count_reg;

  // Expand the size into byte lanes
  wire [WORD-1:0] size_mask = ~({WORD{1'b1}} << (1 << m_sbf_size));

  // Spread the store over two words, the second holding the split part
  wire [2*WORD-1:0] lanes_mask = {{WORD{1'b0}}, size_mask} << m_sbf_paddr[`BSK_ADDR_BYTE];
  wire [2*XLEN-1:0] lanes_data = {{XLEN{1'b0}}, m_sbf_data} << {m_sbf_paddr[`BSK_ADDR_BYTE], 3'd0};
  wire [LINE_BYTES-1:0] first_we = {{(LINE_BYTES - WORD) {1'b0}}, lanes_mask[WORD-1:0]} <<
      {m_sbf_paddr[`BSK_ADDR_BANK], 3'd0};
  wire [LINE_BYTES-1:0] second_we = m_sbf_split ?
      {{(LINE_BYTES - WORD) {1'b0}}, lanes_mask[2*WORD-1:WORD]} <<
      {m_sbf_paddr2[`BSK_ADDR_BANK], 3'd0} : {LINE_BYTES{1'b0}};
  reg [LINE_BITS-1:0] fill_data;
  always @(*) begin : spread_bytes
    integer byte_index;
    integer lane_byte;
    for (byte_index = 0; byte_index < LINE_BYTES; byte_index = byte_index + 1) begin
      lane_byte = byte_index & (WORD - 1);
      fill_data[byte_index*BYTE_W+:BYTE_W] = first_we[byte_index] ?
          lanes_data[lane_byte*BYTE_W+:BYTE_W] : lanes_data[XLEN+lane_byte*BYTE_W+:BYTE_W];
    end
  end

  // Merge only behind the immediate predecessor in an entry not yet draining
  wire merge = start_exists && !uncached_reg[youngest] &&
      !m_sbf_uncached && !fill_cross && line_reg[youngest] == fill_line &&
      top_ssn_reg[youngest] == fill_ssn_reg - 1'b1;
  wire [IW:0] need = entry_count(m_sbf_uncached ? 2'd1 : fill_cross ? 2'd2 : merge ? 2'd0 : 2'd1);
  wire [IW:0] free_count = N[IW:0] - kept_count;
  wire room = need <= free_count;

  // Skip every SSN that ssn_complete has reached, by its SSN alone, and wait at
  // an SC or AMO until the atomics unit completes it. The tracker frees the slot
  // of a completed SSN at once, so with DSC off a younger store, possibly
  // squashed since, can hold the slot by the time the fill gets there.
  wire fill_done = !younger(fill_ssn_reg, ssn_complete);
  wire fill_accept = fill_valid_reg && (fill_done || (!fill_atomic && room));
  wire fill_reject = fill_valid_reg && !fill_accept;
  wire fill_store = fill_accept && !fill_done;
  wire [IW:0] alloc_count = fill_store ? need : {(IW + 1) {1'b0}};
  wire [IW-1:0] first_entry = merge ? youngest : tail_reg;
  wire [IW-1:0] second_entry = fill_cross ? tail_reg + 1'b1 : first_entry;

  // Read a rejected store again, dropping the read behind it
  always @(posedge clk) begin
    if (!rst_n) begin
      next_ssn_reg   <= {{(SSN - 1) {1'b0}}, 1'b1};
      fill_valid_reg <= 1'b0;
    end else begin
      if (fill_reject) next_ssn_reg <= fill_ssn_reg;
      else if (rd_en) next_ssn_reg <= next_ssn_reg + 1'b1;
      fill_valid_reg <= rd_en && !fill_reject;
    end
  end

  always @(posedge clk) begin
    fill_ssn_reg <= next_ssn_reg;
  end

  assign m_sbf_rd_en  = rd_en;
  assign m_sbf_rd_ssn = next_ssn_reg;

  // Write the store into its entries
  reg [LINE_BYTES-1:0] entry_we[0:N-1];
  reg [N-1:0] entry_new;
  reg [N-1:0] entry_new2;
  always @(*) begin : entry_enables
    integer entry;
    for (entry = 0; entry < N; entry = entry + 1) begin
      entry_new[entry]  = fill_store && !merge && entry[IW-1:0] == tail_reg;
      entry_new2[entry] = fill_store && fill_cross && entry[IW-1:0] == second_entry;
      entry_we[entry]   = {LINE_BYTES{1'b0}};
      if (fill_store && entry[IW-1:0] == first_entry) entry_we[entry] = entry_we[entry] | first_we;
      if (fill_store && entry[IW-1:0] == second_entry)
        entry_we[entry] = entry_we[entry] | second_we;
    end
  end

  always @(posedge clk) begin : entry_write
    integer entry;
    integer byte_index;
    for (entry = 0; entry < N; entry = entry + 1) begin
      for (byte_index = 0; byte_index < LINE_BYTES; byte_index = byte_index + 1) begin
        if (entry_we[entry][byte_index]) begin
          data_reg[entry][byte_index*BYTE_W+:BYTE_W] <= fill_data[byte_index*BYTE_W+:BYTE_W];
        end
      end
      if (entry_new[entry] || entry_new2[entry]) mask_reg[entry] <= entry_we[entry];
      else mask_reg[entry] <= mask_reg[entry] | entry_we[entry];
      if (entry_new[entry] || entry_new2[entry]) words_reg[entry] <= mask_words(entry_we[entry]);
      else words_reg[entry] <= words_reg[entry] | mask_words(entry_we[entry]);

      if (entry_new[entry]) begin
        line_reg[entry] <= fill_line;
        uc_offset_reg[entry] <= m_sbf_paddr[`BSK_ADDR_LINE_OFF];
        uc_size_reg[entry] <= m_sbf_size;
        cmp_ssn_reg[entry] <= fill_cross ? fill_ssn_reg - 1'b1 : fill_ssn_reg;
      end else if (entry_new2[entry]) begin
        line_reg[entry] <= fill_line2;
        cmp_ssn_reg[entry] <= fill_ssn_reg;
      end else if (entry_we[entry] != {LINE_BYTES{1'b0}}) begin
        cmp_ssn_reg[entry] <= fill_ssn_reg;
      end
      if (entry_we[entry] != {LINE_BYTES{1'b0}}) top_ssn_reg[entry] <= fill_ssn_reg;
    end
  end

  // Lane handshakes
  wire [1:0] grant_ok = m_dr_grant_valid & ~m_dr_grant_error & req_busy_reg;
  wire [1:0] grant_bad = m_dr_grant_valid & m_dr_grant_error & req_busy_reg;
  reg [WORDS-1:0] grant_words[0:1];
  reg [3:0] grant_count[0:1];
  reg [SLW-1:0] write_slot[0:1];
  reg [IW-1:0] write_entry[0:1];
  reg [1:0] write_fresh;
  reg [1:0] wr_taken;
  reg [1:0] last_write;
  reg [WORDS-1:0] taken_bit[0:1];
  reg [WORDS-1:0] words_left[0:1];

  // Find the words of each requested entry and of the entry each lane writes
  always @(*) begin : word_list
    integer lane;
    integer word;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      grant_words[lane] = words_reg[req_entry_reg[lane]];
      grant_count[lane] = 4'd0;
      for (word = 0; word < WORDS; word = word + 1) begin
        grant_count[lane] = grant_count[lane] + {3'd0, grant_words[lane][word]};
      end
      write_slot[lane]  = lane_write_reg[lane][SLW-1:0];
      write_entry[lane] = slot_entry_reg[{lane[0], write_slot[lane]}];
      write_fresh[lane] = write_fresh_reg[lane];
    end
  end

  // Pick the next entry to drain
  wire start_uncached = uncached_reg[start_reg];
  wire [LINE-1:0] start_line = line_reg[start_reg];

  // Find the lanes whose started entries still hold or ask for the line
  reg [1:0] line_held;
  always @(*) begin : held_lines
    integer entry;
    reg [IW-1:0] offset;
    line_held = 2'b00;
    for (entry = 0; entry < N; entry = entry + 1) begin
      offset = entry[IW-1:0] - release_reg;
      if ({1'b0, offset} < unreleased_reg && line_reg[entry] == start_line) begin
        line_held[entry_lane_reg[entry]] = 1'b1;
      end
    end
  end

  // Let a lane take a new entry once its lookup is answered, a slot is free
  // and its granted entries have at most two words left
  // Only registers and the grant feed this, so the bank grant of the cycle
  // stays off the path into the control pipe.
  reg [1:0] lane_can_take;
  reg [3:0] lane_words[0:1];
  always @(*) begin : lane_choice
    integer lane;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      lane_words[lane] = words_left_reg[lane] + (grant_ok[lane] ? grant_count[lane] : 4'd0);
      lane_can_take[lane] = (!req_busy_reg[lane] || grant_ok[lane]) &&
          (lane_tail_reg[lane] - lane_head_reg[lane]) != SLOT_COUNT &&
          lane_words[lane] <= WORDS_AHEAD;
    end
  end

  // Queue an entry behind the lane that holds its line, and otherwise
  // alternate the lanes so that the two oldest entries can write together
  wire [1:0] lane_allowed = line_held != 2'b00 ? line_held & ~{line_held[0], line_held[1]} : 2'b11;
  wire [1:0] lane_open = lane_can_take & lane_allowed;
  wire cached_start = start_exists && !start_uncached && uc_state_reg == UC_IDLE &&
      lane_open != 2'b00;
  wire start_lane = lane_open[!last_lane_reg] ? !last_lane_reg : last_lane_reg;
  wire [1:0] lane_start = {cached_start && start_lane, cached_start && !start_lane};
  wire uc_start = start_exists && start_uncached && started_reg == {(IW + 1) {1'b0}} &&
      uc_state_reg == UC_IDLE;

  // Drive each lane
  reg [2*LINE-1:0] req_line;
  reg [2*SLW-1:0] req_slot;
  reg [1:0] wr_valid;
  reg [2*SLW-1:0] wr_slot;
  reg [2*BW-1:0] wr_bank;
  reg [2*XLEN-1:0] wr_data;
  reg [2*WORD-1:0] wr_mask;
  reg [BW-1:0] low_bank;
  reg [IW-1:0] lane_age[0:1];
  always @(*) begin : lane_drive
    integer lane;
    integer word;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      lane_age[lane] = write_entry[lane] - head_reg;

      // Write the first word of an entry in its grant cycle
      words_left[lane] = write_fresh[lane] ? grant_words[lane] :
          slot_words_reg[{lane[0], write_slot[lane]}];

      // Take the lowest word of both lists before the choice, and select the
      // word with the one-hot result, to keep the encoder off the write outputs
      taken_bit[lane] = write_fresh[lane] ? lowest_word(grant_words[lane]) :
          lowest_word(slot_words_reg[{lane[0], write_slot[lane]}]);
      low_bank = {BW{1'b0}};
      wr_data[lane*XLEN+:XLEN] = {XLEN{1'b0}};
      wr_mask[lane*WORD+:WORD] = {WORD{1'b0}};
      for (word = 0; word < WORDS; word = word + 1) begin
        if (taken_bit[lane][word]) begin
          low_bank = low_bank | word[BW-1:0];
          wr_data[lane*XLEN+:XLEN] = wr_data[lane*XLEN+:XLEN] |
              data_reg[write_entry[lane]][word*XLEN+:XLEN];
          wr_mask[lane*WORD+:WORD] = wr_mask[lane*WORD+:WORD] |
              mask_reg[write_entry[lane]][word*WORD+:WORD];
        end
      end

      req_line[lane*LINE+:LINE] = lane_start[lane] ? start_line : line_reg[req_entry_reg[lane]];
      req_slot[lane*SLW+:SLW] = lane_start[lane] ? lane_tail_reg[lane][SLW-1:0] :
          req_slot_reg[lane];
      wr_valid[lane] = (lane_write_reg[lane] != lane_tail_reg[lane] && !write_fresh[lane]) ||
          (write_fresh[lane] && m_dr_grant_valid[lane] && !m_dr_grant_error[lane]);
      wr_slot[lane*SLW+:SLW] = write_slot[lane];
      wr_bank[lane*BW+:BW] = low_bank;
    end
  end

  // Find the words taken in this cycle
  always @(*) begin : lane_taken
    integer lane;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      wr_taken[lane]   = wr_valid[lane] && m_dr_wr_ready[lane];
      last_write[lane] = wr_taken[lane] && (words_left[lane] == taken_bit[lane]);
    end
  end

  // Release lines in entry order, two at most, each once all its words are
  // in the L1
  reg [N-1:0] written_now;
  always @(*) begin : written_entries
    integer lane;
    written_now = written_reg;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (last_write[lane]) written_now[write_entry[lane]] = 1'b1;
    end
  end

  wire [IW-1:0] release_second = release_reg + 1'b1;
  wire pass_first = unreleased_reg != {(IW + 1) {1'b0}} && written_now[release_reg];
  wire pass_second = pass_first && unreleased_reg > 1 && written_now[release_second];
  wire [IW:0] pass_count = entry_count({1'b0, pass_first} + {1'b0, pass_second});
  reg [2*SLOTS-1:0] release_now;
  reg [1:0] lane_releases[0:1];
  always @(*) begin : release_slots
    integer lane;
    release_now = {2 * SLOTS{1'b0}};
    for (lane = 0; lane < 2; lane = lane + 1) begin
      lane_releases[lane] = 2'd0;
    end
    if (pass_first && !dropped_reg[release_reg]) begin
      release_now[{entry_lane_reg[release_reg], entry_slot_reg[release_reg]}] = 1'b1;
      lane_releases[entry_lane_reg[release_reg]] = lane_releases[entry_lane_reg[release_reg]] +
          1'b1;
    end
    if (pass_second && !dropped_reg[release_second]) begin
      release_now[{entry_lane_reg[release_second], entry_slot_reg[release_second]}] = 1'b1;
      lane_releases[entry_lane_reg[release_second]] =
          lane_releases[entry_lane_reg[release_second]] + 1'b1;
    end
  end

  // Drop each request in its answer cycle, so that a request beside an
  // answer is always a new one
  assign m_dr_req_valid = (req_busy_reg & ~m_dr_grant_valid) | lane_start;
  assign m_dr_req_line  = req_line;
  assign m_dr_req_slot  = req_slot;
  assign m_dr_wr_valid  = wr_valid;
  assign m_dr_wr_slot   = wr_slot;
  assign m_dr_wr_bank   = wr_bank;
  assign m_dr_wr_data   = wr_data;
  assign m_dr_wr_mask   = wr_mask;
  assign m_dr_release   = release_now;

  // Find the lanes that write the slot of their open request next cycle
  reg [1:0] fresh_next;
  reg busy_next;
  reg [SLW:0] tail_next;
  reg [SLW:0] write_next;
  always @(*) begin : fresh_slots
    integer lane;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      busy_next = lane_start[lane] || (req_busy_reg[lane] && !m_dr_grant_valid[lane]);
      tail_next = lane_start[lane] ? lane_tail_reg[lane] + 1'b1 :
          grant_bad[lane] ? lane_tail_reg[lane] - 1'b1 : lane_tail_reg[lane];
      write_next = last_write[lane] ? lane_write_reg[lane] + 1'b1 : lane_write_reg[lane];
      fresh_next[lane] = busy_next && write_next == tail_next - 1'b1;
    end
  end

  // Step the lanes
  // A failed grant hands its slot back at once. It is the youngest slot of the
  // lane, because a lane takes no new entry before its lookup is answered.
  always @(posedge clk) begin : lane_step
    integer lane;
    if (!rst_n) begin
      req_busy_reg    <= 2'b00;
      write_fresh_reg <= 2'b00;
      last_lane_reg   <= 1'b1;
      for (lane = 0; lane < 2; lane = lane + 1) begin
        lane_tail_reg[lane]  <= {(SLW + 1) {1'b0}};
        lane_head_reg[lane]  <= {(SLW + 1) {1'b0}};
        lane_write_reg[lane] <= {(SLW + 1) {1'b0}};
        words_left_reg[lane] <= 4'd0;
      end
    end else begin
      if (cached_start) last_lane_reg <= start_lane;
      write_fresh_reg <= fresh_next;
      for (lane = 0; lane < 2; lane = lane + 1) begin
        if (lane_start[lane]) req_busy_reg[lane] <= 1'b1;
        else if (m_dr_grant_valid[lane]) req_busy_reg[lane] <= 1'b0;
        if (lane_start[lane]) lane_tail_reg[lane] <= lane_tail_reg[lane] + 1'b1;
        else if (grant_bad[lane]) lane_tail_reg[lane] <= lane_tail_reg[lane] - 1'b1;
        lane_head_reg[lane] <= lane_head_reg[lane] + {{(SLW - 1) {1'b0}}, lane_releases[lane]};
        if (last_write[lane]) lane_write_reg[lane] <= lane_write_reg[lane] + 1'b1;
        words_left_reg[lane] <= lane_words[lane] - {3'd0, wr_taken[lane]};
      end
    end
  end

  // Load the word list at the grant, when no store can merge any more
  // Clear the lists in reset. An idle lane's bank select is formed from them,
  // and an unknown select makes the netlist's bank enables X from an X start.
  always @(posedge clk) begin : lane_words_list
    integer lane;
    integer slot;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (lane_start[lane]) begin
        req_entry_reg[lane] <= start_reg;
        req_slot_reg[lane] <= lane_tail_reg[lane][SLW-1:0];
        slot_entry_reg[{lane[0], lane_tail_reg[lane][SLW-1:0]}] <= start_reg;
      end
      if (grant_ok[lane]) slot_words_reg[{lane[0], req_slot_reg[lane]}] <= grant_words[lane];
      if (wr_taken[lane]) begin
        slot_words_reg[{lane[0], write_slot[lane]}] <= words_left[lane] & ~taken_bit[lane];
      end
    end
    if (!rst_n) begin
      for (slot = 0; slot < 2 * SLOTS; slot = slot + 1) begin
        slot_words_reg[slot] <= {WORDS{1'b0}};
        slot_entry_reg[slot] <= {IW{1'b0}};
      end
    end
  end

  // Send an uncached entry on its own
  wire [IW-1:0] uc_entry = uc_start ? start_reg : uc_entry_reg;
  wire [BW-1:0] uc_bank = uc_offset_reg[uc_entry_reg][`BSK_ADDR_BANK];
  always @(posedge clk) begin
    if (!rst_n) begin
      uc_state_reg <= UC_IDLE;
    end else begin
      case (uc_state_reg)
        UC_IDLE: if (uc_start) uc_state_reg <= UC_SEND;
        UC_SEND: if (m_uc_ready) uc_state_reg <= UC_WAIT;
        UC_WAIT: if (m_uc_done_valid) uc_state_reg <= UC_IDLE;
        default: uc_state_reg <= UC_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    uc_entry_reg <= uc_entry;
  end

  assign m_uc_valid = uc_state_reg == UC_SEND;
  assign m_uc_addr  = {line_reg[uc_entry_reg], uc_offset_reg[uc_entry_reg]};
  assign m_uc_size  = uc_size_reg[uc_entry_reg];
  assign m_uc_data  = data_reg[uc_entry_reg][uc_bank*XLEN+:XLEN];
  assign m_uc_mask  = mask_reg[uc_entry_reg][uc_bank*WORD+:WORD];

  // Mark entries finished
  wire uc_finish = uc_state_reg == UC_WAIT && m_uc_done_valid;
  reg [N-1:0] finish;
  always @(*) begin : finish_entries
    finish = {N{1'b0}};
    if (pass_first) finish[release_reg] = 1'b1;
    if (pass_second) finish[release_second] = 1'b1;
    if (uc_finish) finish[uc_entry_reg] = 1'b1;
  end

  assign cmp_valid = pop_first && pop_ssn != ssn_complete;
  assign cmp_ssn   = pop_ssn;

  always @(posedge clk) begin : pointer_update
    integer entry;
    integer lane;
    if (!rst_n) begin
      head_reg <= {IW{1'b0}};
      tail_reg <= {IW{1'b0}};
      start_reg <= {IW{1'b0}};
      count_reg <= {(IW + 1) {1'b0}};
      started_reg <= {(IW + 1) {1'b0}};
      release_reg <= {IW{1'b0}};
      unreleased_reg <= {(IW + 1) {1'b0}};
      done_reg <= {N{1'b0}};
      written_reg <= {N{1'b0}};
      dropped_reg <= {N{1'b0}};
    end else begin
      head_reg  <= head_reg + pop_count[IW-1:0];
      tail_reg  <= tail_reg + alloc_count[IW-1:0];
      count_reg <= count_reg - pop_count + alloc_count;
      if (cached_start || uc_start) start_reg <= start_reg + 1'b1;
      started_reg <= started_reg + {{IW{1'b0}}, cached_start || uc_start} - pop_count;

      // Pass an uncached entry at its start, when every older entry is done
      release_reg <= release_reg + pass_count[IW-1:0] + {{(IW - 1) {1'b0}}, uc_start};
      unreleased_reg <= unreleased_reg + {{IW{1'b0}}, cached_start} - pass_count;
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (entry_new[entry] || entry_new2[entry]) begin
          done_reg[entry] <= 1'b0;
          written_reg[entry] <= 1'b0;
          dropped_reg[entry] <= 1'b0;
        end else begin
          if (finish[entry]) done_reg[entry] <= 1'b1;
          if (written_now[entry]) written_reg[entry] <= 1'b1;
        end
      end

      // Drop an entry whose ownership request failed
      for (lane = 0; lane < 2; lane = lane + 1) begin
        if (grant_bad[lane]) begin
          written_reg[req_entry_reg[lane]] <= 1'b1;
          dropped_reg[req_entry_reg[lane]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : entry_lanes
    integer lane;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (lane_start[lane]) begin
        entry_lane_reg[start_reg] <= lane[0];
        entry_slot_reg[start_reg] <= lane_tail_reg[lane][SLW-1:0];
      end
    end
  end

  always @(posedge clk) begin : uncached_flags
    integer entry;
    if (!rst_n) begin
      uncached_reg <= {N{1'b0}};
    end else begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (fill_store && !merge && entry[IW-1:0] == tail_reg) begin
          uncached_reg[entry] <= m_sbf_uncached;
        end else if (fill_store && fill_cross && entry[IW-1:0] == second_entry) begin
          uncached_reg[entry] <= 1'b0;
        end
      end
    end
  end

  // Track the youngest store with bytes in the L1 ahead of completion
  // A written word counts at once, because loads of this core read it in the
  // next cycle, before the entry releases.
  wire [SSN-1:0] lane_top0 = top_ssn_reg[write_entry[0]];
  wire [SSN-1:0] lane_top1 = top_ssn_reg[write_entry[1]];
  wire l1_update = wr_taken[0] || wr_taken[1];
  wire lane1_younger = lane_age[1] > lane_age[0];
  wire [SSN-1:0] l1_candidate = !wr_taken[0] || (wr_taken[1] && lane1_younger) ? lane_top1 :
      lane_top0;

  wire l1_ahead = l1_written_reg && younger(l1_ssn_reg, ssn_complete);
  always @(posedge clk) begin
    if (!rst_n) begin
      l1_written_reg <= 1'b0;
    end else if (l1_update && (!l1_ahead || younger(l1_candidate, l1_ssn_reg))) begin
      l1_written_reg <= 1'b1;
      l1_ssn_reg <= l1_candidate;
    end else begin
      l1_written_reg <= l1_ahead;
    end
  end

  assign l1_ssn_valid = l1_ahead;
  assign l1_ssn = l1_ssn_reg;

  // Report dropped stores
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_error_reg <= 1'b0;
    end else begin
      bus_error_reg <= grant_bad != 2'b00 || (uc_finish && m_uc_done_error);
    end
  end

  assign bus_error = bus_error_reg;
  assign full = count_reg == FULL_COUNT;

endmodule
