// Store buffer unit test

`include "bsk_defines.vh"

module tb_bsk_sb;

  localparam int SSN = `BSK_SSN_W;
  localparam int PA = `BSK_PA_W;
  localparam int LINE = `BSK_LINE_W;
  localparam int MAX_STORES = 8192;
  localparam int WINDOW = 48;
  localparam int NEAR_LINES = 7;
  localparam int FAR_LINES = 2;
  localparam int UC_BYTES = 64;
  localparam int POOL = (NEAR_LINES + FAR_LINES) * 64 + UC_BYTES;
  localparam logic [PA-1:0] NEAR_BASE = 48'h0000_8000_0000;
  localparam logic [PA-1:0] FAR_BASE = 48'h0000_8020_0000;
  localparam logic [PA-1:0] UC_BASE = 48'h0000_0000_1000;
  localparam logic [SSN-1:0] SSN_MASK = '1;
  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int SLW = `BSK_DR_SLOT_W;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // Store table, indexed by sequence number from 1
  logic [`BSK_OP_W-1:0] st_op[MAX_STORES];
  logic [`BSK_SIZE_W-1:0] st_size[MAX_STORES];
  logic [PA-1:0] st_paddr[MAX_STORES];
  logic [PA-1:0] st_paddr2[MAX_STORES];
  logic st_split[MAX_STORES];
  logic st_uncached[MAX_STORES];
  logic [63:0] st_data[MAX_STORES];
  logic st_dropped[MAX_STORES];
  logic st_reused[MAX_STORES];
  int num_stores;

  // DUT ports
  logic [SSN-1:0] elig_ssn;
  logic [SSN-1:0] ssn_complete;
  logic sbf_rd_en;
  logic [SSN-1:0] sbf_rd_ssn;
  logic [`BSK_OP_W-1:0] sbf_op;
  logic [`BSK_SIZE_W-1:0] sbf_size;
  logic [PA-1:0] sbf_paddr;
  logic [PA-1:0] sbf_paddr2;
  logic sbf_split;
  logic sbf_uncached;
  logic [63:0] sbf_data;
  logic [1:0] dr_req_valid;
  logic [2*LINE-1:0] dr_req_line;
  logic [2*SLW-1:0] dr_req_slot;
  logic [1:0] dr_grant_valid;
  logic [5:0] dr_grant_way;
  logic [1:0] dr_grant_error;
  logic [1:0] dr_wr_valid;
  logic [2*SLW-1:0] dr_wr_slot;
  logic [5:0] dr_wr_bank;
  logic [127:0] dr_wr_data;
  logic [15:0] dr_wr_mask;
  logic [1:0] dr_wr_ready;
  logic [2*SLOTS-1:0] dr_release;
  logic uc_valid;
  logic uc_ready;
  logic [PA-1:0] uc_addr;
  logic [1:0] uc_size;
  logic [63:0] uc_data;
  logic [7:0] uc_mask;
  logic uc_done_valid;
  logic uc_done_error;
  logic cmp_valid;
  logic [SSN-1:0] cmp_ssn;
  logic l1_ssn_valid;
  logic [SSN-1:0] l1_ssn;
  logic full;
  logic bus_error;

  bsk_sb dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .elig_ssn        (elig_ssn),
      .ssn_complete    (ssn_complete),
      .m_sbf_rd_en     (sbf_rd_en),
      .m_sbf_rd_ssn    (sbf_rd_ssn),
      .m_sbf_op        (sbf_op),
      .m_sbf_size      (sbf_size),
      .m_sbf_paddr     (sbf_paddr),
      .m_sbf_paddr2    (sbf_paddr2),
      .m_sbf_split     (sbf_split),
      .m_sbf_uncached  (sbf_uncached),
      .m_sbf_data      (sbf_data),
      .m_dr_req_valid  (dr_req_valid),
      .m_dr_req_line   (dr_req_line),
      .m_dr_req_slot   (dr_req_slot),
      .m_dr_grant_valid(dr_grant_valid),
      .m_dr_grant_way  (dr_grant_way),
      .m_dr_grant_error(dr_grant_error),
      .m_dr_wr_valid   (dr_wr_valid),
      .m_dr_wr_slot    (dr_wr_slot),
      .m_dr_wr_bank    (dr_wr_bank),
      .m_dr_wr_data    (dr_wr_data),
      .m_dr_wr_mask    (dr_wr_mask),
      .m_dr_wr_ready   (dr_wr_ready),
      .m_dr_release    (dr_release),
      .m_uc_valid      (uc_valid),
      .m_uc_ready      (uc_ready),
      .m_uc_addr       (uc_addr),
      .m_uc_size       (uc_size),
      .m_uc_data       (uc_data),
      .m_uc_mask       (uc_mask),
      .m_uc_done_valid (uc_done_valid),
      .m_uc_done_error (uc_done_error),
      .cmp_valid       (cmp_valid),
      .cmp_ssn         (cmp_ssn),
      .l1_ssn_valid    (l1_ssn_valid),
      .l1_ssn          (l1_ssn),
      .full            (full),
      .bus_error       (bus_error)
  );

  // Test controls
  int elig_seq;
  int completed_seq;
  bit auto_elig;
  int elig_pct;
  bit grant_enable;
  int grant_max_delay;
  int ready_pct;
  bit error_next;
  bit uc_error_next;
  int cycle;
  int requests;
  int bus_errors;
  int atomic_delay;
  int elig_at_reset;
  int elig_cap;
  bit atomic_ahead;
  logic [1:0] hold_lanes;

  // Memory pool seen by the L1 and the device, and the reference image
  logic [7:0] mem[POOL];
  logic [7:0] ref_mem[POOL];

  function automatic int pool_index(logic [PA-1:0] addr);
    if (addr >= NEAR_BASE && addr < NEAR_BASE + NEAR_LINES * 64) return int'(addr - NEAR_BASE);
    if (addr >= FAR_BASE && addr < FAR_BASE + FAR_LINES * 64)
      return NEAR_LINES * 64 + int'(addr - FAR_BASE);
    if (addr >= UC_BASE && addr < UC_BASE + UC_BYTES)
      return (NEAR_LINES + FAR_LINES) * 64 + int'(addr - UC_BASE);
    return -1;
  endfunction

  // Address of each byte of a store, split parts included
  function automatic logic [PA-1:0] byte_addr(int seq, int k);
    int first_len;
    first_len = 8 - int'(st_paddr[seq][2:0]);
    if (st_split[seq] && k >= first_len) return st_paddr2[seq] + PA'(k - first_len);
    return st_paddr[seq] + PA'(k);
  endfunction

  function automatic int store_bytes(int seq);
    return 1 << st_size[seq];
  endfunction

  function automatic bit is_atomic(int seq);
    return st_op[seq] == `BSK_OP_SC || st_op[seq] == `BSK_OP_AMO;
  endfunction

  task automatic apply_ref(int seq);
    int index;
    if (is_atomic(seq) || st_dropped[seq]) return;
    for (int k = 0; k < store_bytes(seq); k++) begin
      index = pool_index(byte_addr(seq, k));
      ref_mem[index] = st_data[seq][k*8+:8];
    end
  endtask

  // Add stores to the table
  function automatic void add_store(logic [`BSK_OP_W-1:0] op, logic [1:0] size, logic [PA-1:0] addr,
                                    logic [PA-1:0] second, logic uncached);
    int seq;
    num_stores++;
    seq = num_stores;
    if (seq >= MAX_STORES) $fatal(1, "store table overflow");
    st_op[seq] = op;
    st_size[seq] = size;
    st_paddr[seq] = addr;
    st_split[seq] = (int'(addr[2:0]) + (1 << size)) > 8;
    st_paddr2[seq] = st_split[seq] ? second : addr;
    st_uncached[seq] = uncached;
    st_data[seq] = {$urandom, $urandom};
    st_dropped[seq] = 1'b0;
    st_reused[seq] = 1'b0;
  endfunction

  function automatic void add_random_store();
    logic [1:0] size;
    logic [PA-1:0] addr;
    logic [PA-1:0] next_word;
    size = 2'($urandom_range(3));
    if ($urandom_range(15) == 0) begin
      addr = UC_BASE + PA'($urandom_range(7) * 8);
      addr[2:0] = 3'($urandom_range(7)) & ~3'((1 << size) - 1);
      add_store(`BSK_OP_STORE, size, addr, addr, 1'b1);
      return;
    end
    addr = NEAR_BASE + PA'($urandom_range(NEAR_LINES * 64 - 9));
    next_word = {addr[PA-1:3], 3'd0} + 8;
    // Send a quarter of the line-crossing parts to another page
    if (next_word[5:0] == 6'd0 && $urandom_range(3) == 0) begin
      next_word = FAR_BASE + PA'($urandom_range(FAR_LINES - 1) * 64);
    end
    add_store(`BSK_OP_STORE, size, addr, next_word, 1'b0);
  endfunction

  // Sequence number of an SSN inside the open window
  function automatic int seq_of(logic [SSN-1:0] ssn);
    return completed_seq + int'((ssn - ssn_complete) & SSN_MASK);
  endfunction

  // SQ read port model
  int read_seq;
  always @(posedge clk) begin
    if (rst_n && sbf_rd_en) begin
      read_seq <= seq_of(sbf_rd_ssn);
      if (seq_of(sbf_rd_ssn) > elig_seq) begin
        $fatal(1, "SB read SSN %0d beyond eligibility %0d", seq_of(sbf_rd_ssn), elig_seq);
      end
      if (seq_of(sbf_rd_ssn) == completed_seq && !is_atomic(completed_seq) &&
          !st_reused[completed_seq]) begin
        $fatal(1, "SB read completed SSN %0d", completed_seq);
      end
    end
  end

  always_comb begin
    sbf_op = st_op[read_seq];
    sbf_size = st_size[read_seq];
    sbf_paddr = st_paddr[read_seq];
    sbf_paddr2 = st_paddr2[read_seq];
    sbf_split = st_split[read_seq];
    sbf_uncached = st_uncached[read_seq];
    sbf_data = st_data[read_seq];
  end

  // Tracker model for eligibility and completion
  bit completed_now;
  always @(posedge clk) begin
    completed_now <= 1'b0;
    if (!rst_n) begin
      ssn_complete  <= '0;
      completed_seq <= 0;
      elig_seq      <= elig_at_reset;
    end else begin
      if (cmp_valid) begin
        int seq;
        seq = seq_of(cmp_ssn);
        if (seq <= completed_seq || seq > elig_seq) begin
          $fatal(1, "completion to %0d outside (%0d, %0d]", seq, completed_seq, elig_seq);
        end
        for (int s = completed_seq + 1; s <= seq; s++) apply_ref(s);
        completed_seq <= seq;
        ssn_complete  <= cmp_ssn;
        completed_now <= 1'b1;
      end else if ((completed_seq < elig_seq || (atomic_ahead && completed_seq == elig_seq)) &&
                   is_atomic(completed_seq + 1)) begin
        // Stand in for the atomics unit, which completes SC and AMO itself.
        // With DSC off it completes them while eligibility still lies below.
        if (atomic_delay == 0) begin
          completed_seq <= completed_seq + 1;
          ssn_complete  <= ssn_complete + 1'b1;
          atomic_delay  <= 6;
        end else begin
          atomic_delay <= atomic_delay - 1;
        end
      end
      if (auto_elig && elig_seq < num_stores && elig_seq < elig_cap &&
          elig_seq - completed_seq < WINDOW && $urandom_range(
              99
          ) < elig_pct) begin
        elig_seq <= elig_seq + 1;
      end
    end
  end

  assign elig_ssn = SSN'(elig_seq);

  // L1 drain lane model
  // Each lane has one lookup at a time and four lock slots. The model checks
  // the slot protocol and keeps the order of the grants for the release check.
  typedef enum logic [1:0] {
    L1_IDLE,
    L1_WAIT
  } lane_state_e;
  lane_state_e lane_state[2];
  logic [LINE-1:0] lane_line[2];
  logic [SLW-1:0] lane_slot[2];
  int lane_delay[2];
  int lane_order[2];
  bit slot_locked[2][SLOTS];
  logic [LINE-1:0] slot_line[2][SLOTS];
  int slot_writes[2][SLOTS];
  int slot_order[2][SLOTS];
  int request_count;
  int released_order;
  bit dropped_order[int];
  logic [1:0] ready_roll;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      dr_grant_valid[l] = lane_state[l] == L1_WAIT && lane_delay[l] == 0 && grant_enable;
      dr_grant_error[l] = dr_grant_valid[l] && error_next;
    end
    dr_grant_way = '0;
    // A word can be taken from the grant cycle on, unless its lane is held
    dr_wr_ready[0] = ready_roll[0] && !hold_lanes[0];
    dr_wr_ready[1] = ready_roll[1] && !hold_lanes[1] &&
        !(dr_wr_valid[0] && dr_wr_ready[0] && dr_wr_bank[2:0] == dr_wr_bank[5:3]);
  end

  // Check and follow the lanes
  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      ready_roll[l] <= $urandom_range(99) < ready_pct;
    end
    if (!rst_n) begin
      for (int l = 0; l < 2; l++) begin
        lane_state[l] <= L1_IDLE;
        for (int s = 0; s < SLOTS; s++) slot_locked[l][s] = 1'b0;
      end
      released_order = request_count;
    end else begin
      int release_orders[$];
      release_orders.delete();

      // Take words for slots that are locked, or granted in this cycle
      for (int l = 0; l < 2; l++) begin
        logic [SLW-1:0] slot;
        bit granted;
        slot = dr_wr_slot[l*SLW+:SLW];
        granted = dr_grant_valid[l] && !dr_grant_error[l] && lane_slot[l] == slot;
        if (dr_wr_valid[l] && !slot_locked[l][slot] && !granted) begin
          $fatal(1, "lane %0d writes slot %0d unlocked", l, slot);
        end
        if (dr_wr_valid[l] && dr_wr_ready[l]) begin
          logic [LINE-1:0] line;
          line = granted ? lane_line[l] : slot_line[l][slot];
          for (int j = 0; j < 8; j++) begin
            if (dr_wr_mask[l*8+j]) begin
              mem[pool_index({line, dr_wr_bank[l*3+:3], 3'(j)})] = dr_wr_data[l*64+j*8+:8];
            end
          end
          if (granted) slot_writes[l][slot] = 0;
          slot_writes[l][slot]++;
        end
      end

      // Grant or fail the lookups
      for (int l = 0; l < 2; l++) begin
        if (lane_state[l] == L1_WAIT) begin
          // The request drops in its answer cycle
          if (!dr_grant_valid[l] && (!dr_req_valid[l] || dr_req_line[l*LINE+:LINE] != lane_line[l] ||
                                     dr_req_slot[l*SLW+:SLW] != lane_slot[l])) begin
            $fatal(1, "lane %0d dropped or changed its request", l);
          end
          if (lane_delay[l] != 0) lane_delay[l] <= lane_delay[l] - 1;
          if (dr_grant_valid[l]) begin
            lane_state[l] <= L1_IDLE;
            if (!error_next) begin
              // One lane may lock a line in two slots, the other lane never
              for (int s = 0; s < SLOTS; s++) begin
                if (slot_locked[1-l][s] && slot_line[1-l][s] == lane_line[l]) begin
                  $fatal(1, "both lanes lock line %h", lane_line[l]);
                end
              end
              if (slot_locked[l][lane_slot[l]]) $fatal(1, "lane %0d grant into a locked slot", l);
              slot_locked[l][lane_slot[l]] = 1'b1;
              slot_line[l][lane_slot[l]] = lane_line[l];
              slot_order[l][lane_slot[l]] = lane_order[l];
              if (!(dr_wr_valid[l] && dr_wr_ready[l] && dr_wr_slot[l*SLW+:SLW] == lane_slot[l])) begin
                slot_writes[l][lane_slot[l]] = 0;
              end
            end else begin
              error_next = 1'b0;
              dropped_order[lane_order[l]] = 1'b1;
            end
          end
        end
      end

      // Release slots in entry order, which is request order
      for (int l = 0; l < 2; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (dr_release[l*SLOTS+s]) begin
            if (!slot_locked[l][s]) $fatal(1, "lane %0d releases slot %0d unlocked", l, s);
            if (slot_writes[l][s] == 0) $fatal(1, "lane %0d slot %0d released without a write", l, s);
            if (dr_wr_valid[l] && !dr_wr_ready[l] && dr_wr_slot[l*SLW+:SLW] == SLW'(s)) begin
              $fatal(1, "lane %0d releases slot %0d with a word not taken", l, s);
            end
            release_orders.push_back(slot_order[l][s]);
            slot_locked[l][s] = 1'b0;
          end
        end
      end
      release_orders.sort();
      foreach (release_orders[i]) begin
        while (dropped_order.exists(released_order)) released_order++;
        if (release_orders[i] != released_order) begin
          $fatal(1, "entry %0d released before entry %0d", release_orders[i], released_order);
        end
        released_order++;
      end

      // Take new lookups, one per lane
      for (int l = 0; l < 2; l++) begin
        bit answered;
        answered = lane_state[l] == L1_WAIT && dr_grant_valid[l];
        if ((lane_state[l] == L1_IDLE || answered) && dr_req_valid[l]) begin
          lane_state[l] <= L1_WAIT;
          lane_line[l]  <= dr_req_line[l*LINE+:LINE];
          lane_slot[l]  <= dr_req_slot[l*SLW+:SLW];
          lane_delay[l] <= $urandom_range(grant_max_delay);
          lane_order[l] <= request_count;
          request_count++;
          requests++;
        end
      end
    end
  end

  // Uncached device model
  typedef enum logic [1:0] {
    UC_IDLE,
    UC_BUSY
  } uc_state_e;
  uc_state_e uc_state;
  int uc_delay;
  logic [PA-1:0] uc_addr_q;
  logic [63:0] uc_data_q;
  logic [7:0] uc_mask_q;
  logic uc_error_q;

  assign uc_ready = uc_state == UC_IDLE && ready_roll[0];
  assign uc_done_valid = uc_state == UC_BUSY && uc_delay == 0;
  assign uc_done_error = uc_done_valid && uc_error_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      uc_state <= UC_IDLE;
    end else begin
      if (uc_valid && uc_ready) begin
        int seq;
        seq = completed_seq + 1;
        if (!st_uncached[seq] || uc_addr != st_paddr[seq] || uc_size != st_size[seq]) begin
          $fatal(1, "uncached store out of order: got %h, expected SSN %0d at %h", uc_addr, seq,
                 st_paddr[seq]);
        end
        if (uc_mask != 8'(((1 << (1 << uc_size)) - 1) << uc_addr[2:0])) begin
          $fatal(1, "uncached mask %h does not fit %h size %0d", uc_mask, uc_addr, uc_size);
        end
        uc_state   <= UC_BUSY;
        uc_delay   <= $urandom_range(6);
        uc_addr_q  <= uc_addr;
        uc_data_q  <= uc_data;
        uc_mask_q  <= uc_mask;
        uc_error_q <= uc_error_next;
        uc_error_next = 1'b0;
      end else if (uc_state == UC_BUSY) begin
        if (uc_delay != 0) begin
          uc_delay <= uc_delay - 1;
        end else begin
          if (!uc_error_q) begin
            for (int j = 0; j < 8; j++) begin
              if (uc_mask_q[j]) begin
                mem[pool_index({uc_addr_q[PA-1:3], 3'(j)})] = uc_data_q[j*8+:8];
              end
            end
          end
          uc_state <= UC_IDLE;
        end
      end
    end
  end

  // Check memory against the reference after every clock edge
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (bus_error) bus_errors++;

      // Bytes younger than ssn_complete in the L1 need l1_ssn
      for (int i = 0; i < (NEAR_LINES + FAR_LINES) * 64; i++) begin
        if (mem[i] != ref_mem[i] && !l1_ssn_valid) begin
          $fatal(1, "byte %0d differs from the completed image but l1_ssn_valid is low", i);
        end
      end
      if (l1_ssn_valid && seq_of(l1_ssn) > elig_seq) begin
        $fatal(1, "l1_ssn %0d is beyond every eligible store", seq_of(l1_ssn));
      end

      // Every completed store is in memory, unless a younger one overwrote it
      if (completed_now) check_completed();
    end
  end

  task automatic check_completed();
    logic [7:0] allowed[POOL][$];
    int index;
    for (int s = completed_seq + 1; s <= elig_seq; s++) begin
      if (!is_atomic(s)) begin
        for (int k = 0; k < store_bytes(s); k++) begin
          index = pool_index(byte_addr(s, k));
          allowed[index].push_back(st_data[s][k*8+:8]);
        end
      end
    end
    for (int i = 0; i < POOL; i++) begin
      if (mem[i] != ref_mem[i]) begin
        bit found = 1'b0;
        foreach (allowed[i][j]) if (allowed[i][j] == mem[i]) found = 1'b1;
        if (!found) begin
          $fatal(1, "byte %0d is %h after completion to %0d, expected %h", i, mem[i],
                 completed_seq, ref_mem[i]);
        end
      end
    end
  endtask

  // Watchdog
  int watchdog;
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > 400000) $fatal(1, "watchdog expired");
  end

  task automatic wait_drained(int limit);
    int waited = 0;
    while (completed_seq != num_stores || dr_req_valid != 0 || uc_valid) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "stores not drained: completed %0d of %0d", completed_seq, num_stores);
      end
    end
    repeat (4) @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic restart_tables();
    num_stores = 0;
    foreach (ref_mem[i]) ref_mem[i] = mem[i];
  endtask

  // Throughput measurement on doubleword stores along consecutive lines
  task automatic stream_phase(int count);
    int start_cycle;
    int start_seq;
    logic [PA-1:0] addr;
    start_seq = num_stores;
    for (int i = 0; i < count; i++) begin
      addr = NEAR_BASE + PA'((i * 8) % (NEAR_LINES * 64));
      add_store(`BSK_OP_STORE, 2'd3, addr, addr, 1'b0);
    end
    grant_max_delay = 0;
    ready_pct = 100;
    elig_pct = 100;
    start_cycle = cycle;
    wait_drained(20000);
    $display("stream: %0d doubleword stores in %0d cycles (%0.2f per cycle)", count,
             cycle - start_cycle, real'(count) / real'(cycle - start_cycle));
    if (completed_seq != start_seq + count) $fatal(1, "stream lost stores");
  endtask

  // Complete an AMO while eligibility stays below it, as with DSC off, then
  // hand its SQ slot to a younger store that a rollback squashes. The fill
  // reaches the slot only after that, and must leave its bytes out.
  task automatic atomic_ahead_phase();
    int amo_seq;
    int waited;
    logic [PA-1:0] squashed_addr;
    int squashed_index;
    $display("phase atomic ahead");
    for (int i = 0; i < 4; i++) begin
      add_store(`BSK_OP_STORE, 2'd3, NEAR_BASE + PA'(256 + i * 8), '0, 1'b0);
    end
    add_store(`BSK_OP_AMO, 2'd3, NEAR_BASE + 48'd192, '0, 1'b0);
    amo_seq = num_stores;
    elig_cap = amo_seq - 1;
    atomic_ahead = 1'b1;
    waited = 0;
    while (completed_seq != amo_seq) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "atomic ahead: AMO %0d not completed", amo_seq);
    end
    repeat (10) @(posedge clk);
    #1;

    // Reuse the AMO slot for a store that never commits
    squashed_addr = NEAR_BASE + 48'd328;
    st_op[amo_seq] = `BSK_OP_STORE;
    st_size[amo_seq] = 2'd1;
    st_paddr[amo_seq] = squashed_addr;
    st_paddr2[amo_seq] = squashed_addr;
    st_split[amo_seq] = 1'b0;
    st_uncached[amo_seq] = 1'b0;
    squashed_index = pool_index(squashed_addr);
    st_data[amo_seq] = {48'd0, ~ref_mem[squashed_index+1], ~ref_mem[squashed_index]};
    st_dropped[amo_seq] = 1'b1;
    st_reused[amo_seq] = 1'b1;
    $display("atomic ahead: AMO %0d completed, its slot now holds a squashed store to %h",
             amo_seq, squashed_addr);

    // Release the fill past the slot
    for (int i = 0; i < 4; i++) begin
      add_store(`BSK_OP_STORE, 2'd3, NEAR_BASE + PA'(288 + i * 8), '0, 1'b0);
    end
    atomic_ahead = 1'b0;
    elig_cap = MAX_STORES;
    wait_drained(5000);
    for (int k = 0; k < 2; k++) begin
      if (mem[squashed_index+k] != ref_mem[squashed_index+k]) begin
        $fatal(1, "atomic ahead: byte %h holds %h of the squashed store, expected %h",
               squashed_addr + PA'(k), mem[squashed_index+k], ref_mem[squashed_index+k]);
      end
    end
  endtask

  // Write a younger store to a byte while an older entry of the other lane
  // waits for its bank, so that the first store to the byte completes after
  // the second one is in the L1. The order checker watches that byte.
  task automatic overwrite_phase();
    logic [PA-1:0] watched;
    logic [PA-1:0] held;
    int first_seq;
    int second_seq;
    int waited;
    $display("phase overwrite");
    do_reset();
    restart_tables();
    grant_max_delay = 0;
    ready_pct = 100;
    elig_pct = 100;
    watched = NEAR_BASE + 48'd192;
    held = NEAR_BASE + 48'd256;

    // Let the order checker pick the watched byte
    add_store(`BSK_OP_STORE, 2'd3, watched, '0, 1'b0);
    wait_drained(2000);

    // Queue the held line, the watched byte, another line and the byte again
    // The lanes alternate from lane 0 after reset, so the held line takes lane 1.
    hold_lanes = 2'b10;
    add_store(`BSK_OP_STORE, 2'd3, held, '0, 1'b0);
    add_store(`BSK_OP_STORE, 2'd3, watched, '0, 1'b0);
    first_seq = num_stores;
    add_store(`BSK_OP_STORE, 2'd3, NEAR_BASE + 48'd320, '0, 1'b0);
    add_store(`BSK_OP_STORE, 2'd3, watched, '0, 1'b0);
    second_seq = num_stores;
    st_data[second_seq][7:0] = ~st_data[first_seq][7:0];

    // Wait for the younger store in the L1 while the older one is incomplete
    waited = 0;
    while (mem[pool_index(watched)] != st_data[second_seq][7:0] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    #1;
    if (`BSK_SB_N > 2) begin
      if (waited == 200 || completed_seq >= first_seq) begin
        $fatal(1, "overwrite: store %0d not written ahead of the completion of store %0d",
               second_seq, first_seq);
      end
      $display("overwrite: store %0d in the L1 with completion at %0d", second_seq,
               completed_seq);
    end else begin
      $display("overwrite: not reached with %0d entries", `BSK_SB_N);
    end
    hold_lanes = 2'b00;
    wait_drained(2000);
  endtask

  // Split stores whose second part lies on another page, one next to the
  // watched byte and one that writes it
  task automatic page_split_phase();
    logic [PA-1:0] watched;
    $display("phase page split");
    do_reset();
    restart_tables();
    watched = NEAR_BASE + 48'd64;
    add_store(`BSK_OP_STORE, 2'd0, watched, '0, 1'b0);
    wait_drained(2000);
    add_store(`BSK_OP_STORE, 2'd3, watched - 48'd4, FAR_BASE, 1'b0);
    st_data[num_stores][39:32] = ~st_data[num_stores-1][7:0];
    wait_drained(2000);
    add_store(`BSK_OP_STORE, 2'd3, FAR_BASE + 48'd124, watched, 1'b0);
    wait_drained(2000);
    if (mem[pool_index(watched)] != st_data[num_stores][39:32]) begin
      $fatal(1, "page split: watched byte %h, expected %h", mem[pool_index(watched)],
             st_data[num_stores][39:32]);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    hold_lanes = 2'b00;
    auto_elig = 1'b1;
    elig_pct = 50;
    grant_enable = 1'b1;
    grant_max_delay = 4;
    ready_pct = 70;
    error_next = 1'b0;
    uc_error_next = 1'b0;
    atomic_delay = 6;
    elig_at_reset = 0;
    elig_cap = MAX_STORES;
    atomic_ahead = 1'b0;
    $display("SSN width %0d", SSN);
    for (int i = 0; i < POOL; i++) begin
      mem[i] = 8'h00;
      ref_mem[i] = 8'h00;
    end
    num_stores = 0;
    do_reset();

    // Random mix
    $display("phase random: 1500 stores");
    for (int i = 0; i < 1500; i++) add_random_store();
    wait_drained(200000);
    $display("phase random: done at cycle %0d, %0d lane requests", cycle, requests);

    // Coalescing behind a busy drain
    $display("phase coalesce");
    grant_enable = 1'b0;
    requests = 0;
    for (int i = 0; i < 8; i++) begin
      add_store(`BSK_OP_STORE, 2'd3, NEAR_BASE + PA'(64 + i * 8), '0, 1'b0);
    end
    repeat (60) @(posedge clk);
    #1;
    grant_enable = 1'b1;
    wait_drained(2000);
    // Check the count only above two entries
    // A two-entry buffer is full once the held entry and the next one are
    // taken, so it reads no further store to coalesce until the grant.
    if (`BSK_SB_N > 2) begin
      if (requests != 2) $fatal(1, "coalesce: %0d lane requests, expected 2", requests);
    end else begin
      $display("coalesce: %0d lane requests, not checked with %0d entries", requests, `BSK_SB_N);
    end

    // Fill the buffer
    $display("phase full");
    grant_enable = 1'b0;
    for (int i = 0; i < 12; i++) begin
      add_store(`BSK_OP_STORE, 2'd2,
                (i % 9 < NEAR_LINES) ? NEAR_BASE + PA'((i % 9) * 64) :
                FAR_BASE + PA'((i % 9 - NEAR_LINES) * 64),
                '0, 1'b0);
    end
    repeat (60) @(posedge clk);
    #1;
    if (!full) $fatal(1, "full: buffer not full with eight lines waiting");
    if (completed_seq != num_stores - 12) $fatal(1, "full: stores completed without a grant");
    grant_enable = 1'b1;
    wait_drained(2000);

    // Bus errors on a drain grant and on an uncached store
    $display("phase error");
    bus_errors = 0;
    error_next = 1'b1;
    add_store(`BSK_OP_STORE, 2'd3, NEAR_BASE + 48'd128, '0, 1'b0);
    st_dropped[num_stores] = 1'b1;
    wait_drained(2000);
    uc_error_next = 1'b1;
    add_store(`BSK_OP_STORE, 2'd3, UC_BASE + 48'd8, '0, 1'b1);
    st_dropped[num_stores] = 1'b1;
    wait_drained(2000);
    if (bus_errors != 2) $fatal(1, "error: %0d bus_error pulses, expected 2", bus_errors);

    // An AMO in the store stream
    $display("phase atomic");
    for (int i = 0; i < 20; i++) begin
      if (i == 7 || i == 8 || i == 15) begin
        add_store(i == 8 ? `BSK_OP_SC : `BSK_OP_AMO, 2'd3, NEAR_BASE + 48'd192, '0, 1'b0);
      end else begin
        add_random_store();
      end
    end
    wait_drained(5000);

    // An AMO completed ahead of eligibility, its slot then taken by a squashed store
    atomic_ahead_phase();

    // Throughput
    $display("phase stream");
    stream_phase(1024);

    // Reset in mid-traffic, then traffic from the first cycle after it
    $display("phase reset");
    grant_max_delay = 4;
    ready_pct = 70;
    elig_pct = 60;
    for (int i = 0; i < 300; i++) add_random_store();
    repeat (150) @(posedge clk);
    #1 rst_n = 1'b0;
    @(posedge clk);
    repeat (2) begin
      @(posedge clk);
      #1;
      if (dr_req_valid != 0 || dr_wr_valid != 0 || dr_release != 0 || uc_valid || cmp_valid ||
          sbf_rd_en || full || l1_ssn_valid) begin
        $fatal(1, "reset: outputs active during reset");
      end
    end
    restart_tables();
    for (int i = 0; i < 400; i++) add_random_store();
    elig_pct = 100;
    elig_at_reset = 4;
    @(posedge clk);
    #1 rst_n = 1'b1;
    if (!sbf_rd_en || sbf_rd_ssn != SSN'(1))
      $fatal(1, "reset: no read of SSN 1 in the first cycle");
    elig_at_reset = 0;
    wait_drained(100000);

    overwrite_phase();
    page_split_phase();

    $display("all phases done at cycle %0d", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
