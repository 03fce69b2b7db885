// Forwarding predictor testbench

`include "bsk_defines.vh"

module tb_bsk_fwd_pred;

  // The model keeps its own state in order within one clocked block.
  /* verilator lint_off BLKSEQ */

  localparam int SSN = `BSK_SSN_W;
  localparam int SLOTS = `BSK_DISP_SLOTS;
  localparam int OPW = `BSK_OP_W;
  localparam int PCW = `BSK_PC_W;
  localparam int PCH = `BSK_PCH_W;
  localparam int SQN = `BSK_SQ_N;
  localparam int SQI = `BSK_SQ_IDX_W;
  localparam int STAMP_N = 2 * SQN;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int LQN = `BSK_LQ_N;
  localparam int LD_W = `BSK_LDPRED_W;
  localparam int ST_W = `BSK_STPRED_W;
  localparam int SET_W = `BSK_SSID_W;
  localparam int LD_N = 1 << LD_W;
  localparam int ST_N = 1 << ST_W;
  localparam int SET_N = 1 << SET_W;
  localparam int DECAY_N = 1 << `BSK_PRED_DECAY_W;
  localparam int CYCLES = 40000;
  localparam int PROGRESS_CYCLES = 10000;

  // Load PCs far apart in the fold share set ids only through merges
  localparam int LOAD_PCS = 24;
  localparam int STORE_PCS = 12;

  logic clk;
  logic rst_n;
  int cycle;

  logic disp_fire;
  logic [SLOTS-1:0] disp_valid;
  logic [SLOTS*LQP-1:0] disp_lq_ptr;
  logic [SLOTS-1:0] disp_lq_alloc;
  logic [SLOTS-1:0] disp_sq_alloc;
  logic [SLOTS*OPW-1:0] disp_op;
  logic [SLOTS*PCW-1:0] disp_pc;
  logic [SLOTS*SSN-1:0] disp_ssn;
  logic [SLOTS*SSN-1:0] disp_ssn_older;
  logic [SSN-1:0] ssn_complete;
  logic mode_pred_off;
  logic mode_pred_flush;
  logic rb_valid;
  logic [SSN-1:0] rb_ssn;
  logic [SSN-1:0] rb_old_ssn;
  logic [SSN-1:0] ssn_verify;
  logic [1:0] ld_commit_n;
  logic ssbf_reset;
  wire [SLOTS-1:0] pred_valid;
  wire [SLOTS-1:0] pred_hit;
  wire [SLOTS*SSN-1:0] pred_ssn;
  logic [2*LQI-1:0] mark_lq_idx;
  wire [1:0] mark;
  logic train_valid;
  logic [PCH-1:0] train_pc;
  logic [SSN-1:0] train_ssn_older;
  logic [SSN-1:0] train_ssn;

  bsk_fwd_pred u_pred (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_fire        (disp_fire),
      .disp_valid       (disp_valid),
      .disp_lq_ptr      (disp_lq_ptr),
      .disp_lq_alloc    (disp_lq_alloc),
      .disp_sq_alloc    (disp_sq_alloc),
      .disp_op          (disp_op),
      .disp_pc          (disp_pc),
      .disp_ssn         (disp_ssn),
      .disp_ssn_older   (disp_ssn_older),
      .ssn_complete     (ssn_complete),
      .mode_pred_off    (mode_pred_off),
      .mode_pred_flush  (mode_pred_flush),
      .rb_valid         (rb_valid),
      .rb_ssn           (rb_ssn),
      .rb_old_ssn       (rb_old_ssn),
      .ssn_verify       (ssn_verify),
      .ld_commit_n      (ld_commit_n),
      .ssbf_reset       (ssbf_reset),
      .m_pred_valid     (pred_valid),
      .m_pred_hit       (pred_hit),
      .m_pred_ssn       (pred_ssn),
      .s_mark_lq_idx    (mark_lq_idx),
      .m_mark           (mark),
      .s_train_valid    (train_valid),
      .s_train_pc       (train_pc),
      .s_train_ssn_older(train_ssn_older),
      .s_train_ssn      (train_ssn)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference tables
  logic load_known[LD_N];
  logic [SET_W-1:0] load_set[LD_N];
  int load_conf[LD_N];
  logic store_known[ST_N];
  logic [SET_W-1:0] store_set[ST_N];
  logic young_known[SET_N];
  logic [SSN-1:0] young_ssn[SET_N];
  logic older_known[SET_N];
  logic [SSN-1:0] older_ssn[SET_N];
  logic slot_known[STAMP_N];
  logic [SSN-1:0] slot_ssn[STAMP_N];
  logic [ST_W-1:0] slot_pc[STAMP_N];
  logic slot_atomic[STAMP_N];
  logic marks[LQN];
  int decay_count;
  logic decay_tick;

  // Group dispatched in the previous cycle, as its table reads saw it
  logic [SLOTS-1:0] group_load;
  logic [SLOTS-1:0] group_lq;
  logic [LQI-1:0] group_lq_idx[SLOTS];
  logic [SLOTS-1:0] group_entry;
  logic [SET_W-1:0] group_load_set[SLOTS];
  int group_conf[SLOTS];
  logic [SSN-1:0] group_older[SLOTS];
  logic [SLOTS-1:0] group_store;
  logic [SLOTS-1:0] group_store_known;
  logic [SET_W-1:0] group_store_set[SLOTS];
  logic [SSN-1:0] group_store_ssn[SLOTS];

  // Prediction expected in the current cycle
  logic expect_known;
  logic [SLOTS-1:0] expect_valid;
  logic [SLOTS-1:0] expect_hit;
  logic [SSN-1:0] expect_ssn[SLOTS];

  // Training in its lookup and merge cycles
  logic lookup_pending;
  logic lookup_younger;
  logic [PCH-1:0] lookup_pc;
  logic [SSN-1:0] lookup_ssn;
  logic merge_pending;
  logic [PCH-1:0] merge_pc;
  logic [ST_W-1:0] merge_store;

  // Rollback waiting for its invalidation cycle
  logic rb_pending;
  logic [SSN-1:0] rb_pending_base;
  logic [SSN-1:0] rb_pending_old;
  int hold_cycles;

  logic [SSN-1:0] next_ssn;
  logic [LQP-1:0] next_lq;
  int stat_hits;
  int stat_loads;
  int stat_marks;
  int stat_merges;
  int stat_trainings;
  int stat_decays;
  int stat_invalidations;
  int stat_fallbacks;

  function automatic logic ssn_older(logic [SSN-1:0] a, logic [SSN-1:0] b);
    logic [SSN-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SSN-1];
  endfunction

  function automatic logic in_window(logic [SSN-1:0] candidate, logic [SSN-1:0] older);
    return ssn_older(ssn_complete, candidate) && !ssn_older(older, candidate);
  endfunction

  function automatic int fold(logic [PCH-1:0] pch, int width);
    int result;
    result = 0;
    for (int bit_index = 0; bit_index < PCH; bit_index++) begin
      if (pch[bit_index]) result ^= 1 << (bit_index % width);
    end
    return result;
  endfunction

  function automatic logic [PCH-1:0] load_pc(int which);
    return PCH'(16'h0080 + which * 37);
  endfunction

  function automatic logic [PCH-1:0] store_pc(int which);
    return PCH'(16'h2040 + which * 53);
  endfunction

  // Rollback squash test on the SQ slot of an instance
  function automatic logic squashed(logic [SSN-1:0] instance_ssn);
    logic [SQI-1:0] distance;
    logic [SSN-1:0] span;
    distance = instance_ssn[SQI-1:0] - rb_pending_base[SQI-1:0] - 1'b1;
    span = rb_pending_old - rb_pending_base;
    return int'(distance) < int'(span);
  endfunction

  task automatic clear_tables();
    for (int idx = 0; idx < LD_N; idx++) begin
      load_known[idx] = 0;
      load_conf[idx]  = 0;
    end
    for (int idx = 0; idx < ST_N; idx++) store_known[idx] = 0;
    for (int idx = 0; idx < SET_N; idx++) begin
      young_known[idx] = 0;
      older_known[idx] = 0;
    end
    for (int idx = 0; idx < STAMP_N; idx++) slot_known[idx] = 0;
    for (int idx = 0; idx < LQN; idx++) marks[idx] = 0;
    decay_count = 0;
    decay_tick  = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_fire <= 1'b0;
      disp_valid <= '0;
      disp_lq_alloc <= '0;
      disp_sq_alloc <= '0;
      train_valid <= 1'b0;
      mode_pred_flush <= 1'b0;
      mode_pred_off <= 1'b0;
      rb_valid <= 1'b0;
      ld_commit_n <= '0;
      mark_lq_idx <= '0;
      ssn_complete <= '0;
      ssn_verify <= '0;
      ssbf_reset <= 1'b0;
      next_ssn = '0;
      next_lq = '0;
      lookup_pending = 0;
      merge_pending = 0;
      rb_pending = 0;
      hold_cycles = 0;
      expect_known = 0;
      group_load = '0;
      group_lq = '0;
      group_store = '0;
      clear_tables();
    end else begin
      int written_entry;
      cycle++;
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display("cycle %0d: %0d loads, %0d hits, %0d marks, %0d trainings, %0d merges", cycle,
                 stat_loads, stat_hits, stat_marks, stat_trainings, stat_merges);
      end

      // Check the wait marks read in this cycle
      for (int port = 0; port < 2; port++) begin
        logic [LQI-1:0] idx;
        idx = mark_lq_idx[port*LQI+:LQI];
        if (mark[port] !== marks[idx]) begin
          $fatal(1, "cycle %0d: mark of LQ entry %0d reads %0d, expected %0d", cycle, idx,
                 mark[port], marks[idx]);
        end
      end

      // Check the prediction of the group dispatched two cycles ago
      if (expect_known) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (pred_valid[slot] != expect_valid[slot] || pred_hit[slot] != expect_hit[slot] ||
              (expect_hit[slot] && pred_ssn[slot*SSN+:SSN] != expect_ssn[slot])) begin
            $fatal(1,
                   "cycle %0d: slot %0d predicts valid %0d hit %0d SSN %0d, expected %0d %0d %0d",
                   cycle, slot, pred_valid[slot], pred_hit[slot], pred_ssn[slot*SSN+:SSN],
                   expect_valid[slot], expect_hit[slot], expect_ssn[slot]);
          end
          stat_hits += int'(pred_hit[slot]);
          stat_loads += int'(pred_valid[slot]);
        end
      end

      // Invalidate the instances of the stores a rollback squashed
      if (rb_pending) begin
        for (int set = 0; set < SET_N; set++) begin
          if (young_known[set] && squashed(young_ssn[set])) begin
            young_known[set] = 0;
            stat_invalidations++;
          end
          if (older_known[set] && squashed(older_ssn[set])) begin
            older_known[set] = 0;
            stat_invalidations++;
          end
        end
      end
      rb_pending = rb_valid;
      rb_pending_base = ssn_older(rb_ssn, ssn_verify) ? ssn_verify : rb_ssn;
      rb_pending_old = rb_old_ssn;

      // Predict the previous group from its set and its own older stores
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [SET_W-1:0] set;
        logic hit;
        logic [SSN-1:0] candidate;
        set = group_load_set[slot];
        hit = 0;
        candidate = '0;
        for (int earlier = slot - 1; earlier >= 0; earlier--) begin
          if (!hit && group_store[earlier] && group_store_known[earlier] &&
              group_store_set[earlier] == set && in_window(
                  group_store_ssn[earlier], group_older[slot]
              )) begin
            hit = 1;
            candidate = group_store_ssn[earlier];
          end
        end
        if (!hit && young_known[set] && in_window(young_ssn[set], group_older[slot])) begin
          hit = 1;
          candidate = young_ssn[set];
        end
        if (!hit && older_known[set] && in_window(older_ssn[set], group_older[slot])) begin
          hit = 1;
          candidate = older_ssn[set];
        end
        if (!hit && !young_known[set] && !older_known[set] && group_conf[slot] >=
            `BSK_PRED_WAIT_MIN && ssn_older(
                ssn_complete, group_older[slot]
            )) begin
          logic known_in_group;
          known_in_group = 0;
          for (int earlier = 0; earlier < slot; earlier++) begin
            if (group_store[earlier] && group_store_known[earlier] &&
                group_store_set[earlier] == set)
              known_in_group = 1;
          end
          if (!known_in_group) begin
            hit = 1;
            candidate = group_older[slot];
            stat_fallbacks++;
          end
        end
        hit = hit && group_load[slot] && group_entry[slot] && !mode_pred_off;
        expect_valid[slot] = group_load[slot];
        expect_hit[slot] = hit;
        expect_ssn[slot] = candidate;
        if (group_lq[slot] && !mode_pred_flush) begin
          marks[group_lq_idx[slot]] = hit && group_conf[slot] >= `BSK_PRED_WAIT_MIN;
          stat_marks += int'(marks[group_lq_idx[slot]]);
        end
      end
      expect_known = 1;

      // The previous group's stores enter the last-store table in slot order
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (group_store[slot] && group_store_known[slot] && !mode_pred_flush) begin
          older_known[group_store_set[slot]] = young_known[group_store_set[slot]];
          older_ssn[group_store_set[slot]]   = young_ssn[group_store_set[slot]];
          young_known[group_store_set[slot]] = 1;
          young_ssn[group_store_set[slot]]   = group_store_ssn[slot];
        end
      end

      // This cycle's group reads both PC tables before this cycle's training write
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [OPW-1:0] op;
        logic [PCH-1:0] pch;
        int load_idx;
        int store_idx;
        op = disp_op[slot*OPW+:OPW];
        pch = disp_pc[slot*PCW+1+:PCH];
        load_idx = fold(pch, LD_W);
        store_idx = fold(pch, ST_W);
        group_load[slot] = disp_lq_alloc[slot] && (op == `BSK_OP_LOAD || op == `BSK_OP_LR);
        group_lq[slot] = disp_lq_alloc[slot];
        group_lq_idx[slot] = disp_lq_ptr[slot*LQP+:LQI];
        group_entry[slot] = load_known[load_idx] && !mode_pred_flush;
        group_load_set[slot] = load_set[load_idx];
        group_conf[slot] = load_conf[load_idx];
        group_older[slot] = disp_ssn_older[slot*SSN+:SSN];
        group_store[slot] = disp_sq_alloc[slot] && op == `BSK_OP_STORE;
        group_store_known[slot] = store_known[store_idx] && !mode_pred_flush;
        group_store_set[slot] = store_set[store_idx];
        group_store_ssn[slot] = disp_ssn[slot*SSN+:SSN];
      end

      // Merge the training request that was looked up last cycle
      written_entry = -1;
      if (merge_pending && !mode_pred_flush) begin
        int load_idx;
        logic [SET_W-1:0] set;
        load_idx = fold(merge_pc, LD_W);
        if (load_known[load_idx] && store_known[merge_store]) begin
          set = (store_set[merge_store] < load_set[load_idx]) ? store_set[merge_store] :
              load_set[load_idx];
          if (store_set[merge_store] != load_set[load_idx]) stat_merges++;
        end else if (load_known[load_idx]) begin
          set = load_set[load_idx];
        end else if (store_known[merge_store]) begin
          set = store_set[merge_store];
        end else begin
          set = SET_W'(fold(merge_pc, SET_W));
        end
        load_conf[load_idx] = 3;
        load_known[load_idx] = 1;
        load_set[load_idx] = set;
        store_known[merge_store] = 1;
        store_set[merge_store] = set;
        written_entry = load_idx;
        stat_trainings++;
      end

      // Lower every confidence once per decay period
      if (decay_tick) begin
        stat_decays++;
        for (int idx = 0; idx < LD_N; idx++) begin
          if (idx != written_entry && load_conf[idx] > 0) load_conf[idx]--;
        end
      end
      decay_count += int'(ld_commit_n);
      decay_tick = decay_count >= DECAY_N;
      decay_count = decay_count % DECAY_N;

      // Look the request of last cycle up in the SSN table
      merge_pending = 0;
      if (lookup_pending && !lookup_younger && !mode_pred_flush) begin
        int slot;
        slot = int'(lookup_ssn) % STAMP_N;
        if (slot_known[slot] && (slot_ssn[slot] / STAMP_N) % 16 == (lookup_ssn / STAMP_N) % 16 &&
            !slot_atomic[slot]) begin
          merge_pending = 1;
          merge_pc = lookup_pc;
          merge_store = slot_pc[slot];
        end
      end
      lookup_pending = train_valid;
      lookup_younger = ssn_older(train_ssn_older, train_ssn);
      lookup_pc = train_pc;
      lookup_ssn = train_ssn;

      // An SSBF reset clears the last-store table
      if (ssbf_reset) begin
        for (int set = 0; set < SET_N; set++) begin
          young_known[set] = 0;
          older_known[set] = 0;
        end
      end

      // A flush clears every table before this cycle's SSN table writes
      if (mode_pred_flush) begin
        clear_tables();
        merge_pending = 0;
      end

      // Every SQ operation of this cycle enters the SSN table
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (disp_sq_alloc[slot]) begin
          int entry;
          entry = int'(disp_ssn[slot*SSN+:SSN]) % STAMP_N;
          slot_known[entry] = 1;
          slot_ssn[entry] = disp_ssn[slot*SSN+:SSN];
          slot_pc[entry] = ST_W'(fold(disp_pc[slot*PCW+1+:PCH], ST_W));
          slot_atomic[entry] = disp_op[slot*OPW+:OPW] == `BSK_OP_SC ||
              disp_op[slot*OPW+:OPW] == `BSK_OP_AMO;
        end
      end

      // Roll back now and then, holding dispatch for two cycles as the tracker does
      rb_valid <= 1'b0;
      if (hold_cycles > 0) hold_cycles--;
      if (hold_cycles == 0 && $urandom_range(999) < 8) begin
        logic [SSN-1:0] distance;
        distance = SSN'($urandom_range(30));
        if (!ssn_older(ssn_complete, next_ssn - distance)) distance = '0;
        rb_valid <= 1'b1;
        rb_old_ssn <= next_ssn;
        rb_ssn <= next_ssn - distance;
        next_ssn = next_ssn - distance;
        if (ssn_older(next_ssn, ssn_verify)) next_ssn = ssn_verify;
        next_lq = next_lq - LQP'($urandom_range(8));
        hold_cycles = 2;
      end

      // Next group: up to two loads and one SQ operation in random order
      disp_lq_alloc <= '0;
      disp_sq_alloc <= '0;
      disp_valid <= '0;
      disp_fire <= 1'b0;
      if (hold_cycles == 0) begin
        int loads;
        int stores;
        loads  = 0;
        stores = 0;
        disp_fire <= 1'b1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          int kind;
          kind = $urandom_range(9);
          disp_lq_ptr[slot*LQP+:LQP] <= next_lq;
          if (kind < 6 && loads < 2) begin
            disp_op[slot*OPW+:OPW] <= (kind == 0) ? `BSK_OP_LR : `BSK_OP_LOAD;
            disp_pc[slot*PCW+:PCW] <= PCW'(load_pc($urandom_range(LOAD_PCS - 1))) << 1;
            disp_ssn_older[slot*SSN+:SSN] <= next_ssn;
            disp_lq_alloc[slot] <= 1'b1;
            next_lq = next_lq + 1'b1;
            loads++;
          end else if (stores < 2 && SSN'(next_ssn - ssn_complete) < SSN'(120)) begin
            logic [OPW-1:0] op;
            op = (kind == 9) ? `BSK_OP_AMO : (kind == 8) ? `BSK_OP_SC : `BSK_OP_STORE;
            next_ssn = next_ssn + 1'b1;
            disp_op[slot*OPW+:OPW] <= op;
            disp_pc[slot*PCW+:PCW] <= PCW'(store_pc($urandom_range(STORE_PCS - 1))) << 1;
            disp_ssn[slot*SSN+:SSN] <= next_ssn;
            disp_ssn_older[slot*SSN+:SSN] <= next_ssn - 1'b1;
            disp_sq_alloc[slot] <= 1'b1;
            if (op != `BSK_OP_STORE) begin
              disp_lq_alloc[slot] <= 1'b1;
              next_lq = next_lq + 1'b1;
            end
            stores++;
          end else begin
            disp_op[slot*OPW+:OPW] <= `BSK_OP_FENCE;
            disp_lq_alloc[slot] <= 1'b1;
            next_lq = next_lq + 1'b1;
          end
          disp_valid[slot] <= 1'b1;
        end
      end

      // Verification and completion trail dispatch by random distances
      if (ssn_older(ssn_verify, next_ssn - SSN'(2)) && $urandom_range(99) < 55) begin
        ssn_verify <= ssn_verify + 1'b1;
      end
      if (ssn_older(ssn_complete, ssn_verify) && $urandom_range(99) < 50) begin
        ssn_complete <= ssn_complete + 1'b1;
      end

      // Training names a recent SQ operation, sometimes one already overwritten
      train_valid <= ($urandom_range(99) < 15);
      train_pc <= load_pc($urandom_range(LOAD_PCS - 1));
      begin
        logic [SSN-1:0] stamp;
        stamp = next_ssn - SSN'($urandom_range(140));
        train_ssn <= stamp;
        train_ssn_older <= stamp + SSN'($urandom_range(40)) - SSN'(5);
      end
      ssbf_reset <= ($urandom_range(1999) == 0);

      ld_commit_n <= 2'($urandom_range(2));
      mark_lq_idx <= {LQI'($urandom_range(LQN - 1)), LQI'(next_lq - LQP'($urandom_range(6)))};
      mode_pred_flush <= ($urandom_range(999) < 2);
      mode_pred_off <= (cycle % 8000 > 7600);
    end
  end

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("predictor: %0d cycles of random dispatch, training and rollback", CYCLES);
    repeat (CYCLES) @(posedge clk);
    $display("predictor: %0d loads predicted, %0d hits, %0d marks", stat_loads, stat_hits,
             stat_marks);
    $display("predictor: %0d trainings, %0d merges of two sets, %0d decays, %0d invalidations",
             stat_trainings, stat_merges, stat_decays, stat_invalidations);
    $display("predictor: %0d fallbacks to the youngest older store", stat_fallbacks);
    if (stat_hits < 100 || stat_trainings < 100 || stat_marks < 100 || stat_merges < 10 ||
        stat_decays < 2 || stat_invalidations < 10 || stat_fallbacks < 10)
      $fatal(1, "too few hits, marks, trainings, merges, decays or invalidations to mean anything");
    $display("TEST PASSED");
    $finish;
  end

endmodule
