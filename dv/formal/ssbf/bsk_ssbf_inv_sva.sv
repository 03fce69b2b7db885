// SSBF invariant checker

`include "bsk_defines.vh"

module bsk_ssbf_inv_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              1:0] s_rd_valid,
    input logic [2*`BSK_GRAN_W-1:0] s_rd_gran,
    input logic [             15:0] s_rd_mask,
    input logic [ 2*`BSK_SSN_W-1:0] s_rd_ssn,
    input logic [ 2*`BSK_EVT_W-1:0] s_rd_evt,
    input logic                     s_gw_valid,
    input logic [  `BSK_GRAN_W-1:0] s_gw_gran,
    input logic [              7:0] s_gw_mask,
    input logic [   `BSK_SSN_W-1:0] s_gw_ssn,
    input logic                     s_rw_valid,
    input logic [  `BSK_LINE_W-1:0] s_rw_line,
    input logic [   `BSK_SSN_W-1:0] ssn_complete,
    input logic [   `BSK_SSN_W-1:0] ssn_verify,
    input logic                     sb_l1_ssn_valid,
    input logic [   `BSK_SSN_W-1:0] sb_l1_ssn,
    input logic [   `BSK_EVT_W-1:0] evt_count
);

  localparam int SSN = `BSK_SSN_W;
  localparam int EVT = `BSK_EVT_W;
  localparam int GRAN = `BSK_GRAN_W;
  localparam int LINE = `BSK_LINE_W;
  localparam logic [SSN-1:0] ONE = SSN'(1);
  localparam logic [SSN-1:0] WINDOW = SSN'(1) << (SSN - 2);

  // Follow stores stamped up to this many SSNs ahead of ssn_verify
  localparam int AHEAD = 8;

  function automatic logic ssn_after(input logic [SSN-1:0] a, input logic [SSN-1:0] b);
    logic [SSN-1:0] distance;
    distance = a - b;
    return distance != '0 && distance < (SSN'(1) << (SSN - 1));
  endfunction

  function automatic logic stamp_below(input logic [SSN-1:0] a_ssn, input logic [EVT-1:0] a_evt,
                                       input logic [SSN-1:0] b_ssn, input logic [EVT-1:0] b_evt);
    return ssn_after(b_ssn, a_ssn) || (a_ssn == b_ssn && a_evt < b_evt);
  endfunction

  // Pick the lowest byte of the first store stamp after reset
  function automatic logic [2:0] lowest_byte(input logic [7:0] mask);
    logic [2:0] index;
    index = 3'd0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) index = 3'(bit_index);
    end
    return index;
  endfunction

  // Watch that granule and byte
  logic watching_reg;
  logic [GRAN-1:0] watch_gran_reg;
  logic [2:0] watch_byte_reg;
  wire watching = watching_reg || (s_gw_valid && s_gw_mask != 8'h00);
  wire [GRAN-1:0] watch_gran = watching_reg ? watch_gran_reg : s_gw_gran;
  wire [2:0] watch_byte = watching_reg ? watch_byte_reg : lowest_byte(s_gw_mask);
  wire [LINE-1:0] watch_line = watch_gran[GRAN-1:3];

  // Work out the reference event count and event stamp
  logic [EVT-1:0] count_reg;
  logic [SSN-1:0] count_base_reg;
  wire [EVT-1:0] count = (count_base_reg == ssn_complete) ? count_reg : '0;
  wire count_top = count == {EVT{1'b1}};

  logic [SSN-1:0] event_ssn;
  logic [EVT-1:0] event_evt;
  always_comb begin
    if (sb_l1_ssn_valid) begin
      event_ssn = sb_l1_ssn + ONE;
      event_evt = '0;
    end else if (count_top) begin
      event_ssn = ssn_complete + ONE;
      event_evt = '0;
    end else begin
      event_ssn = ssn_complete;
      event_evt = count + 1'b1;
    end
  end

  // Track the youngest store to the watched byte that no squash has dropped, and
  // the largest event on its line
  // Verify stamps a store before it commits. A store above ssn_verify is pending,
  // one bit per SSN ahead, and counts once ssn_verify reaches it. A new store
  // stamp not above the last one, other than a split store's second granule in
  // the next cycle, shows that a squash restarted verify, and it drops the
  // pending stores from its SSN on.
  logic [AHEAD:1] pending_reg;
  logic [SSN-1:0] pending_base_reg;
  logic [SSN-1:0] last_stamp_reg;
  logic stamped_reg;
  logic event_seen_reg;
  logic [SSN-1:0] event_ssn_reg;
  logic [EVT-1:0] event_evt_reg;

  wire [SSN-1:0] window_top = ssn_verify + ONE;
  wire store_now = watching && s_gw_valid && s_gw_gran == watch_gran && s_gw_mask[watch_byte];
  wire event_now = watching && s_rw_valid && s_rw_line == watch_line;
  wire event_take = event_now && (!event_seen_reg || stamp_below(
      event_ssn_reg, event_evt_reg, event_ssn, event_evt
  ));
  wire second_granule = stamped_reg && s_gw_ssn == last_stamp_reg;
  wire restart = s_gw_valid && !second_granule && ssn_after(
      last_stamp_reg, ssn_verify
  ) && !ssn_after(
      s_gw_ssn, last_stamp_reg
  );
  wire [SSN-1:0] verify_moved = ssn_verify - pending_base_reg;
  wire [SSN-1:0] stamp_offset = s_gw_ssn - ssn_verify;

  // Commit passed stores, then take the stamp
  logic [AHEAD:1] pending_next;
  logic committed_now;
  logic [SSN-1:0] committed_ssn;
  logic pending_now;
  logic [SSN-1:0] pending_ssn;
  always_comb begin
    committed_now = 1'b0;
    committed_ssn = '0;
    pending_next  = '0;
    for (int offset = 1; offset <= AHEAD; offset++) begin
      if (pending_reg[offset]) begin
        if (SSN'(offset) <= verify_moved) begin
          committed_now = 1'b1;
          committed_ssn = pending_base_reg + SSN'(offset);
        end else begin
          pending_next[offset-int'(verify_moved)] = 1'b1;
        end
      end
    end
    if (verify_moved > SSN'(AHEAD)) pending_next = '0;
    for (int offset = 1; offset <= AHEAD; offset++) begin
      if (restart && stamp_offset <= SSN'(offset)) pending_next[offset] = 1'b0;
      if (store_now && stamp_offset == SSN'(offset)) pending_next[offset] = 1'b1;
    end
    if (store_now && !ssn_after(s_gw_ssn, ssn_verify)) begin
      if (!committed_now || ssn_after(s_gw_ssn, committed_ssn)) committed_ssn = s_gw_ssn;
      committed_now = 1'b1;
    end
    pending_now = pending_next != '0;
    pending_ssn = '0;
    for (int offset = 1; offset <= AHEAD; offset++) begin
      if (pending_next[offset]) pending_ssn = ssn_verify + SSN'(offset);
    end
  end

  // Keep the committed store in the window
  logic committed_seen_reg;
  logic [SSN-1:0] committed_ssn_reg;
  wire committed_take = committed_now && (!committed_seen_reg || !ssn_after(
      committed_ssn_reg, committed_ssn
  ));
  wire committed_seen_next = committed_take ||
      (committed_seen_reg && (window_top - committed_ssn_reg) < WINDOW);
  wire [SSN-1:0] committed_ssn_next = committed_take ? committed_ssn : committed_ssn_reg;
  wire store_seen_next = pending_now || committed_seen_next;
  wire [SSN-1:0] store_ssn_next = pending_now ? pending_ssn : committed_ssn_next;
  wire event_seen_next = event_take || (event_seen_reg && (window_top - event_ssn_reg) < WINDOW);
  wire [SSN-1:0] event_ssn_next = event_take ? event_ssn : event_ssn_reg;
  wire [EVT-1:0] event_evt_next = event_take ? event_evt : event_evt_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_reg <= 1'b0;
      count_reg <= '0;
      count_base_reg <= '0;
      committed_seen_reg <= 1'b0;
      pending_reg <= '0;
      pending_base_reg <= ssn_verify;
      stamped_reg <= 1'b0;
      last_stamp_reg <= ssn_verify;
      event_seen_reg <= 1'b0;
    end else begin
      watching_reg   <= watching;
      watch_gran_reg <= watch_gran;
      watch_byte_reg <= watch_byte;
      count_base_reg <= ssn_complete;
      if (s_rw_valid) count_reg <= count_top ? count : count + 1'b1;
      else count_reg <= count;
      committed_seen_reg <= committed_seen_next;
      committed_ssn_reg <= committed_ssn_next;
      pending_reg <= pending_next;
      pending_base_reg <= ssn_verify;
      stamped_reg <= s_gw_valid;
      if (s_gw_valid) last_stamp_reg <= s_gw_ssn;
      event_seen_reg <= event_seen_next;
      event_ssn_reg  <= event_ssn_next;
      event_evt_reg  <= event_evt_next;
    end
  end

  // Answer each lookup no older than the reference of its cycle
  // The store bound applies only when the lookup reads the watched byte, and the
  // event bound to every lookup of the granule.
  for (genvar port = 0; port < 2; port++) begin : g_port
    wire watch_read = watching && s_rd_valid[port] && s_rd_gran[port*GRAN+:GRAN] == watch_gran;
    wire watch_byte_read = watch_read && s_rd_mask[port*8+watch_byte];

    a_store_bound :
    assert property (@(posedge clk) disable iff (!rst_n) watch_byte_read && store_seen_next |-> ##2
        !stamp_below(
        s_rd_ssn[port*SSN+:SSN], s_rd_evt[port*EVT+:EVT], $past(store_ssn_next, 2), '0
    ));

    a_event_bound :
    assert property (@(posedge clk) disable iff (!rst_n) watch_read && event_seen_next |-> ##2
        !stamp_below(
        s_rd_ssn[port*SSN+:SSN],
        s_rd_evt[port*EVT+:EVT],
        $past(
            event_ssn_next, 2
        ),
        $past(
            event_evt_next, 2)
    ));
  end

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> evt_count == count);

endmodule

bind bsk_ssbf bsk_ssbf_inv_sva u_ssbf_inv_sva (.*);
