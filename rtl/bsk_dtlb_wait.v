// DTLB wait table

`include "bsk_defines.vh"

module bsk_dtlb_wait (
    input wire clk,
    input wire rst_n,

    // Requesters of the S1 lookups
    input wire [                2:0] s1_valid,
    input wire [   3*`BSK_SSN_W-1:0] s1_ssn,
    input wire [2*`BSK_LQ_IDX_W-1:0] s1_lq_idx,
    input wire [                2:0] s1_part2,
    input wire [                2:0] s1_first,
    input wire [  `BSK_LQ_IDX_W-1:0] lq_commit_idx,

    // Final answers: load results written into the LQ, store addresses written into the SQ
    input wire [                1:0] exe_valid,
    input wire [2*`BSK_LQ_IDX_W-1:0] exe_lq_idx,
    input wire                       sta_wr_valid,
    input wire [     `BSK_SSN_W-1:0] sta_wr_ssn,

    // S2 lookups
    input  wire [                              2:0] s2_valid,
    input  wire [3*(`BSK_PA_W-`BSK_PAGE_OFF_W)-1:0] s2_page,
    input  wire [                              2:0] s2_entry_hit,
    input  wire [                              2:0] s2_miss,
    output reg  [                              2:0] s2_fault_hit,
    output reg  [                              2:0] s2_fault_access,

    // Walker
    input  wire                                 walk_idle,
    output reg                                  walk_start,
    output reg  [`BSK_PA_W-`BSK_PAGE_OFF_W-1:0] walk_page,
    input  wire [`BSK_PA_W-`BSK_PAGE_OFF_W-1:0] reply_page,
    input  wire [                          1:0] reply_size,
    input  wire                                 reply_fault,
    input  wire                                 reply_access,
    input  wire                                 reply_install,
    input  wire [              `BSK_DTLB_N-1:0] victim,
    output reg  [              `BSK_DTLB_N-1:0] pinned,
    input  wire                                 wake_now,
    output wire                                 wake_starved,

    // Flush, context change and rollback
    input wire                     discard,
    input wire                     rb_valid,
    input wire [`BSK_LQ_PTR_W-1:0] rb_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr,
    input wire [   `BSK_SSN_W-1:0] rb_ssn,
    input wire [   `BSK_SSN_W-1:0] rb_old_ssn
);

  localparam integer PORTS = 3;
  localparam integer LOAD_PORTS = 2;
  localparam integer SLOTS = `BSK_DTLB_WAIT_N;
  localparam integer N = `BSK_DTLB_N;
  localparam integer EW = `BSK_DTLB_W;
  localparam integer SSN = `BSK_SSN_W;
  localparam integer KEY = `BSK_SSN_W + 1;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer TAG = `BSK_PA_W - `BSK_PAGE_OFF_W;
  localparam integer LEVEL = `BSK_VPN_LEVEL_W;

  localparam [1:0] FREE = 2'd0;
  localparam [1:0] WAIT = 2'd1;
  localparam [1:0] FAULT = 2'd2;
  localparam [1:0] DONE = 2'd3;

  localparam [1:0] PAGE_4K = 2'd0;
  localparam [1:0] PAGE_1G = 2'd2;

  // Program order of two keys, first strictly older than second
  function automatic key_older;
    input [KEY-1:0] first;
    input [KEY-1:0] second;
    reg [KEY-1:0] distance;
    begin
      distance  = second - first;
      key_older = (distance != {KEY{1'b0}}) && !distance[KEY-1];
    end
  endfunction

  // Program order of two parts, with loads of one key ordered by LQ position
  function automatic part_older;
    input [KEY-1:0] first_key;
    input [LQI-1:0] first_position;
    input [KEY-1:0] second_key;
    input [LQI-1:0] second_position;
    begin
      part_older = key_older(first_key, second_key) ||
          (first_key == second_key && first_key[0] && first_position < second_position);
    end
  endfunction

  // Page inside a DTLB entry of the given size
  function automatic page_covered;
    input [TAG-1:0] page;
    input [TAG-1:0] base;
    input [1:0] size;
    begin
      page_covered = page[TAG-1:2*LEVEL] == base[TAG-1:2*LEVEL] &&
          (size == PAGE_1G || page[2*LEVEL-1:LEVEL] == base[2*LEVEL-1:LEVEL]) &&
          (size != PAGE_4K || page[LEVEL-1:0] == base[LEVEL-1:0]);
    end
  endfunction

  function automatic lq_in_range;
    input [LQI-1:0] index;
    input [LQI-1:0] from;
    input [LQP-1:0] span;
    reg [LQI-1:0] distance;
    begin
      distance    = index - from;
      lq_in_range = {1'b0, distance} < span;
    end
  endfunction

  // SSN inside (rb_ssn, rb_old_ssn]
  function automatic ssn_in_range;
    input [SSN-1:0] ssn;
    input [SSN-1:0] from;
    input [SSN-1:0] span;
    reg [SSN-1:0] distance;
    begin
      distance     = ssn - from - {{(SSN - 1) {1'b0}}, 1'b1};
      ssn_in_range = distance < span;
    end
  endfunction

  // Slots
  reg  [      1:0] state_reg                              [0:SLOTS-1];
  reg  [  TAG-1:0] page_reg                               [0:SLOTS-1];
  reg  [  SSN-1:0] ssn_reg                                [0:SLOTS-1];
  reg  [  LQI-1:0] lq_idx_reg                             [0:SLOTS-1];
  reg  [SLOTS-1:0] load_reg;
  reg  [SLOTS-1:0] part2_reg;
  reg  [SLOTS-1:0] access_reg;
  reg  [   EW-1:0] entry_reg                              [0:SLOTS-1];

  // S2 requesters
  reg  [  SSN-1:0] s2_ssn_reg                             [0:PORTS-1];
  reg  [  LQI-1:0] s2_lq_idx_reg                          [0:PORTS-1];
  reg  [PORTS-1:0] s2_part2_reg;
  reg  [PORTS-1:0] s2_first_reg;
  reg  [PORTS-1:0] s2_squashed_reg;

  // Find the requesters that a rollback squashes
  wire [  LQP-1:0] rb_lq_span = rb_old_lq_ptr - rb_lq_ptr;
  wire [  SSN-1:0] rb_ssn_span = rb_old_ssn - rb_ssn;
  reg  [PORTS-1:0] s1_squash;
  reg  [PORTS-1:0] s2_squash;
  reg  [SLOTS-1:0] slot_squash;
  always @(*) begin : squash_match
    integer port;
    integer slot;
    for (port = 0; port < PORTS; port = port + 1) begin
      if (port < LOAD_PORTS) begin
        s1_squash[port] = rb_valid &&
            lq_in_range(s1_lq_idx[port*LQI+:LQI], rb_lq_ptr[LQI-1:0], rb_lq_span);
        s2_squash[port] = rb_valid &&
            lq_in_range(s2_lq_idx_reg[port], rb_lq_ptr[LQI-1:0], rb_lq_span);
      end else begin
        s1_squash[port] = rb_valid && ssn_in_range(s1_ssn[port*SSN+:SSN], rb_ssn, rb_ssn_span);
        s2_squash[port] = rb_valid && ssn_in_range(s2_ssn_reg[port], rb_ssn, rb_ssn_span);
      end
    end
    // Match only busy slots, because the fields of a free slot are never reset
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (load_reg[slot]) begin
        slot_squash[slot] = rb_valid && state_reg[slot] != FREE &&
            lq_in_range(lq_idx_reg[slot], rb_lq_ptr[LQI-1:0], rb_lq_span);
      end else begin
        slot_squash[slot] = rb_valid && state_reg[slot] != FREE &&
            ssn_in_range(ssn_reg[slot], rb_ssn, rb_ssn_span);
      end
    end
  end

  // Find the slots of accesses that have their final answer
  // A load is not issued again after a result, and a store is issued once, so such a slot
  // will never be read again. Freeing it here keeps slots from waiting on verification.
  reg [SLOTS-1:0] slot_answered;
  always @(*) begin : answer_match
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (load_reg[slot]) begin
        slot_answered[slot] = (exe_valid[0] && lq_idx_reg[slot] == exe_lq_idx[0+:LQI]) ||
            (exe_valid[1] && lq_idx_reg[slot] == exe_lq_idx[LQI+:LQI]);
      end else begin
        slot_answered[slot] = sta_wr_valid && ssn_reg[slot] == sta_wr_ssn;
      end
    end
  end

  // Register the S1 requesters
  always @(posedge clk) begin : requester_data
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      s2_ssn_reg[port] <= s1_ssn[port*SSN+:SSN];
      if (port < LOAD_PORTS) s2_lq_idx_reg[port] <= s1_lq_idx[port*LQI+:LQI];
      else s2_lq_idx_reg[port] <= {LQI{1'b0}};
    end
    s2_part2_reg <= s1_part2;
    s2_first_reg <= s1_first;
  end

  always @(posedge clk) begin
    if (!rst_n) s2_squashed_reg <= {PORTS{1'b0}};
    else s2_squashed_reg <= s1_valid & s1_squash;
  end

  // Order the slots by program order
  // Loads with one ssn_older are ordered by their LQ position behind lq_commit,
  // which makes the order total, so the oldest part can always displace another.
  reg [KEY-1:0] slot_key[0:SLOTS-1];
  reg [LQI-1:0] slot_position[0:SLOTS-1];
  reg [SLOTS-1:0] slot_busy;
  reg [SLOTS-1:0] slot_wait;
  reg [SLOTS-1:0] oldest_wait;
  reg [SLOTS-1:0] youngest;
  always @(*) begin : slot_order
    integer slot;
    integer other;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_key[slot] = {ssn_reg[slot], load_reg[slot]};
      slot_position[slot] = lq_idx_reg[slot] - lq_commit_idx;
      slot_busy[slot] = state_reg[slot] != FREE;
      slot_wait[slot] = state_reg[slot] == WAIT;
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      oldest_wait[slot] = slot_wait[slot];
      youngest[slot] = slot_busy[slot];
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (other < slot) begin
          if (slot_wait[other] && !part_older(
                  slot_key[slot], slot_position[slot], slot_key[other], slot_position[other]
              )) begin
            oldest_wait[slot] = 1'b0;
          end
          if (slot_busy[other] && part_older(
                  slot_key[slot], slot_position[slot], slot_key[other], slot_position[other]
              )) begin
            youngest[slot] = 1'b0;
          end
        end else if (other > slot) begin
          if (slot_wait[other] && part_older(
                  slot_key[other], slot_position[other], slot_key[slot], slot_position[slot]
              )) begin
            oldest_wait[slot] = 1'b0;
          end
          if (slot_busy[other] && !part_older(
                  slot_key[other], slot_position[other], slot_key[slot], slot_position[slot]
              )) begin
            youngest[slot] = 1'b0;
          end
        end
      end
    end
  end

  // Start the walk of the oldest waiting slot
  always @(*) begin : walk_pick
    integer slot;
    walk_start = walk_idle && !discard && (|slot_wait);
    walk_page  = {TAG{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (oldest_wait[slot]) walk_page = walk_page | page_reg[slot];
    end
  end

  // Compare every lookup with every slot
  reg [SLOTS-1:0] page_match[0:PORTS-1];
  reg [SLOTS-1:0] owner_match[0:PORTS-1];
  reg [SLOTS-1:0] sibling_match[0:PORTS-1];
  reg [KEY-1:0] port_key[0:PORTS-1];
  reg [LQI-1:0] port_position[0:PORTS-1];
  reg same_access;
  always @(*) begin : lookup_compare
    integer port;
    integer slot;
    for (port = 0; port < PORTS; port = port + 1) begin
      port_key[port] = {s2_ssn_reg[port], port < LOAD_PORTS};
      port_position[port] = s2_lq_idx_reg[port] - lq_commit_idx;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        page_match[port][slot] = page_reg[slot] == s2_page[port*TAG+:TAG];
        same_access = s2_valid[port] && slot_busy[slot] && slot_key[slot] == port_key[port] &&
            lq_idx_reg[slot] == s2_lq_idx_reg[port];
        owner_match[port][slot] = same_access && part2_reg[slot] == s2_part2_reg[port];
        sibling_match[port][slot] = same_access && s2_part2_reg[port] && !part2_reg[slot] &&
            state_reg[slot] == DONE;
      end
      s2_fault_hit[port] = 1'b0;
      s2_fault_access[port] = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (state_reg[slot] == FAULT && page_match[port][slot]) begin
          s2_fault_hit[port] = 1'b1;
          s2_fault_access[port] = s2_fault_access[port] | access_reg[slot];
        end
      end
    end
  end

  // Find the key of the youngest slot
  reg [  KEY-1:0] youngest_key;
  reg [  LQI-1:0] youngest_position;
  reg [SLOTS-1:0] slot_fault;
  always @(*) begin : youngest_select
    integer slot;
    youngest_key = {KEY{1'b0}};
    youngest_position = {LQI{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_fault[slot] = state_reg[slot] == FAULT;
      if (youngest[slot]) begin
        youngest_key = youngest_key | slot_key[slot];
        youngest_position = youngest_position | slot_position[slot];
      end
    end
  end

  // Give each miss a slot: its own, a free one, or the youngest
  // A lookup of the owner that faults on its own FAULT slot leaves the slot in
  // place, because the load can still leave the pipe with another result. The
  // first part of a split keeps its DONE slot until the second part has a
  // translation too, so that the two parts never evict each other's entry.
  reg [PORTS-1:0] take;
  reg [SLOTS-1:0] owned;
  reg [SLOTS-1:0] claimed;
  reg [SLOTS-1:0] slot_free;
  reg [SLOTS-1:0] port_pick[0:PORTS-1];
  reg [SLOTS-1:0] free_left;
  reg displaced;
  reg keep_fault;
  reg keep_first;
  always @(*) begin : slot_assign
    integer port;
    owned = {SLOTS{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) owned = owned | owner_match[port];
    claimed   = {SLOTS{1'b0}};
    slot_free = {SLOTS{1'b0}};
    displaced = 1'b0;
    free_left = {SLOTS{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      take[port] = s2_miss[port] && !s2_squashed_reg[port] && !s2_squash[port];
      port_pick[port] = {SLOTS{1'b0}};
      if (s2_valid[port] && !s2_miss[port] && s2_part2_reg[port]) begin
        slot_free = slot_free | sibling_match[port];
      end
      keep_fault = (|(owner_match[port] & page_match[port] & slot_fault)) && !s2_entry_hit[port];
      keep_first = s2_first_reg[port] && s2_entry_hit[port];
      if (|owner_match[port]) begin
        if (take[port]) begin
          port_pick[port] = owner_match[port];
        end else if (s2_valid[port] && !s2_miss[port] && !keep_fault && !keep_first) begin
          slot_free = slot_free | owner_match[port];
        end
      end else if (take[port]) begin
        free_left = ~slot_busy & ~claimed;
        port_pick[port] = free_left & (~free_left + 1'b1);
        if (free_left == {SLOTS{1'b0}} && !displaced && !(|(youngest & owned)) && part_older(
                port_key[port], port_position[port], youngest_key, youngest_position
            )) begin
          port_pick[port] = youngest;
          displaced = 1'b1;
        end
      end
      claimed = claimed | port_pick[port];
    end
  end

  // Apply a walk reply to the slots, including those written in this cycle
  reg [PORTS-1:0] port_reply_fault;
  reg [PORTS-1:0] port_reply_done;
  reg [SLOTS-1:0] slot_reply_fault;
  reg [SLOTS-1:0] slot_reply_done;
  always @(*) begin : reply_match
    integer port;
    integer slot;
    for (port = 0; port < PORTS; port = port + 1) begin
      port_reply_fault[port] = reply_fault && s2_page[port*TAG+:TAG] == reply_page;
      port_reply_done[port] = reply_install &&
          page_covered(s2_page[port*TAG+:TAG], reply_page, reply_size);
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_reply_fault[slot] = reply_fault && slot_wait[slot] && page_reg[slot] == reply_page;
      slot_reply_done[slot] = reply_install && (slot_wait[slot] || slot_fault[slot]) &&
          page_covered(page_reg[slot], reply_page, reply_size);
    end
  end

  // Wake the parts that missed without a slot
  // Such a part has no walk to wake it. It is woken by the next reply, or by an
  // extra pulse once the walker has nothing left to do.
  reg starved_reg;
  reg [PORTS-1:0] no_slot;
  always @(*) begin : starve_detect
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      no_slot[port] = take[port] && (discard || port_pick[port] == {SLOTS{1'b0}});
    end
  end

  assign wake_starved = starved_reg && !wake_now && walk_idle && !(|slot_wait);

  always @(posedge clk) begin
    if (!rst_n) begin
      starved_reg <= 1'b0;
    end else begin
      starved_reg <= (starved_reg && !wake_now && !wake_starved) || (|no_slot) ||
          (discard && (|slot_wait));
    end
  end

  // Encode the victim entry for the pins
  reg [EW-1:0] victim_index;
  always @(*) begin : victim_encode
    integer entry;
    victim_index = {EW{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (victim[entry]) victim_index = victim_index | entry[EW-1:0];
    end
  end

  // Update the slot states
  always @(posedge clk) begin : state_update
    integer port;
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!rst_n || discard) begin
        state_reg[slot] <= FREE;
      end else if (claimed[slot]) begin
        state_reg[slot] <= WAIT;
        for (port = 0; port < PORTS; port = port + 1) begin
          if (port_pick[port][slot] && port_reply_fault[port]) state_reg[slot] <= FAULT;
          if (port_pick[port][slot] && port_reply_done[port]) state_reg[slot] <= DONE;
        end
      end else if (slot_squash[slot] || slot_free[slot] || slot_answered[slot]) begin
        state_reg[slot] <= FREE;
      end else if (slot_reply_fault[slot]) begin
        state_reg[slot] <= FAULT;
      end else if (slot_reply_done[slot]) begin
        state_reg[slot] <= DONE;
      end
    end
  end

  always @(posedge clk) begin : slot_data
    integer port;
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (port_pick[port][slot]) begin
          page_reg[slot]   <= s2_page[port*TAG+:TAG];
          ssn_reg[slot]    <= s2_ssn_reg[port];
          lq_idx_reg[slot] <= s2_lq_idx_reg[port];
          load_reg[slot]   <= port < LOAD_PORTS;
          part2_reg[slot]  <= s2_part2_reg[port];
        end
      end
      if (reply_fault && (slot_wait[slot] || claimed[slot])) access_reg[slot] <= reply_access;
      if (reply_install && (slot_wait[slot] || slot_fault[slot] || claimed[slot])) begin
        entry_reg[slot] <= victim_index;
      end
    end
  end

  // Pin the entries of answered translations
  always @(*) begin : pin_decode
    integer slot;
    integer entry;
    pinned = {N{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (state_reg[slot] == DONE && entry_reg[slot] == entry[EW-1:0]) pinned[entry] = 1'b1;
      end
    end
  end

endmodule
