// Store-set predictor model

`include "bsk_defines.vh"

module bsk_fwd_pred_model (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [              `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input logic [              `BSK_DISP_SLOTS-1:0] disp_sq_alloc,
    input logic [    `BSK_DISP_SLOTS*`BSK_OP_W-1:0] disp_op,
    input logic [    `BSK_DISP_SLOTS*`BSK_PC_W-1:0] disp_pc,
    input logic [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] disp_ssn,
    input logic [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] disp_ssn_older,
    input logic [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] disp_lq_ptr,
    input logic [                   `BSK_SSN_W-1:0] ssn_complete,
    input logic                                     mode_pred_off,
    input logic                                     mode_pred_flush,
    input logic                                     rb_valid,
    input logic [                   `BSK_SSN_W-1:0] rb_ssn,
    input logic [                   `BSK_SSN_W-1:0] rb_old_ssn,
    input logic [                   `BSK_SSN_W-1:0] ssn_verify,
    input logic [                              1:0] ld_commit_n,
    input logic                                     ssbf_reset,
    input logic [              `BSK_DISP_SLOTS-1:0] m_pred_valid,
    input logic [              `BSK_DISP_SLOTS-1:0] m_pred_hit,
    input logic [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] m_pred_ssn,
    input logic [             2*`BSK_LQ_IDX_W-1:0] s_mark_lq_idx,
    input logic [                              1:0] m_mark,
    input logic                                     s_train_valid,
    input logic [                   `BSK_PCH_W-1:0] s_train_pc,
    input logic [                   `BSK_SSN_W-1:0] s_train_ssn_older,
    input logic [                   `BSK_SSN_W-1:0] s_train_ssn
);

  // The model updates its own tables in order within one clocked block.
  /* verilator lint_off BLKSEQ */

  localparam int SSN = `BSK_SSN_W;
  localparam int SLOTS = `BSK_DISP_SLOTS;
  localparam int OPW = `BSK_OP_W;
  localparam int PCW = `BSK_PC_W;
  localparam int PCH = `BSK_PCH_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LOAD_ENTRIES = 512;
  localparam int STORE_ENTRIES = 128;
  localparam int SETS = 64;
  localparam int SLOT_ENTRIES = 256;
`ifdef BSK_PRED_DECAY_W
  localparam int DECAY_PERIOD = 1 << `BSK_PRED_DECAY_W;
`else
  localparam int DECAY_PERIOD = 8192;
`endif
  localparam int REPORT_CYCLES = 5000;

  // Tables
  bit load_valid[LOAD_ENTRIES];
  bit [5:0] load_set[LOAD_ENTRIES];
  bit [1:0] load_conf[LOAD_ENTRIES];
  bit store_valid[STORE_ENTRIES];
  bit [5:0] store_set[STORE_ENTRIES];
  bit young_valid[SETS];
  bit [SSN-1:0] young_ssn[SETS];
  bit old_valid[SETS];
  bit [SSN-1:0] old_ssn[SETS];
  bit slot_valid[SLOT_ENTRIES];
  bit [3:0] slot_high[SLOT_ENTRIES];
  bit [6:0] slot_index[SLOT_ENTRIES];
  bit slot_atomic[SLOT_ENTRIES];
  bit mark[1 << LQI];
  int commit_count;
  bit decay_next;

  // Group accepted in the previous cycle, with its table reads
  bit group_live;
  bit group_load[SLOTS];
  bit group_store[SLOTS];
  bit group_lq[SLOTS];
  bit [LQI-1:0] group_lq_idx[SLOTS];
  bit group_entry[SLOTS];
  bit [5:0] group_set[SLOTS];
  bit [1:0] group_conf[SLOTS];
  bit group_store_entry[SLOTS];
  bit [5:0] group_store_set[SLOTS];
  bit [SSN-1:0] group_ssn[SLOTS];
  bit [SSN-1:0] group_older[SLOTS];

  // Prediction expected on the port in the next cycle
  bit expect_live;
  bit expect_valid[SLOTS];
  bit expect_hit[SLOTS];
  bit [SSN-1:0] expect_ssn[SLOTS];

  // Training in its second and third cycle
  bit train_lookup;
  bit [PCH-1:0] train_lookup_pc;
  bit [SSN-1:0] train_lookup_older;
  bit [SSN-1:0] train_lookup_ssn;
  bit train_write;
  bit [PCH-1:0] train_write_pc;
  bit [6:0] train_write_store;

  // Rollback taken in the previous cycle
  bit rollback_next;
  bit [SSN-1:0] rollback_base;
  bit [SSN-1:0] rollback_old;

  // Coverage of the checks
  longint cycles;
  longint predictions;
  longint hits;
  longint group_hits;
  longint older_hits;
  longint fallbacks;
  longint marks_set;
  longint marks_checked;
  longint merges[4];
  longint drops[4];
  longint decays;
  longint invalidated;
  longint flushes;
  longint ssbf_clears;
  longint flush_kept;
  longint reset_writes;
  longint mark_races;
  bit trace;
  bit keep_going;
  longint differences;

  initial begin
    trace = $test$plusargs("model_trace");
    keep_going = $test$plusargs("model_keep_going");
  end

  // Stop at the first difference, or count them all on +model_keep_going
  function automatic void differ(string msg);
    differences++;
    if (!keep_going) $fatal(1, "model: %s", msg);
    if (differences <= 20) $display("model: difference: %s", msg);
  endfunction

  function automatic bit ssn_before(bit [SSN-1:0] a, bit [SSN-1:0] b);
    bit [SSN-1:0] diff = b - a;
    return diff != '0 && !diff[SSN-1];
  endfunction

  function automatic bit in_window(bit [SSN-1:0] ssn, bit [SSN-1:0] complete,
                                   bit [SSN-1:0] older);
    return ssn_before(complete, ssn) && !ssn_before(older, ssn);
  endfunction

  // Folds of PC[16:1]
  function automatic bit [8:0] load_index(bit [PCH-1:0] h);
    return h[8:0] ^ 9'(h[15:9]);
  endfunction

  function automatic bit [6:0] store_index(bit [PCH-1:0] h);
    return h[6:0] ^ h[13:7] ^ 7'(h[15:14]);
  endfunction

  function automatic bit [5:0] new_set(bit [PCH-1:0] h);
    return h[5:0] ^ h[11:6] ^ 6'(h[15:12]);
  endfunction

  function automatic void clear_all();
    foreach (load_valid[i]) begin
      load_valid[i] = 0;
      load_conf[i]  = 0;
    end
    foreach (store_valid[i]) store_valid[i] = 0;
    foreach (young_valid[i]) begin
      young_valid[i] = 0;
      old_valid[i]   = 0;
    end
    foreach (slot_valid[i]) slot_valid[i] = 0;
    foreach (mark[i]) mark[i] = 0;
    commit_count = 0;
    decay_next   = 0;
  endfunction

  // Check the port outputs of this cycle
  function automatic void check_outputs();
    for (int pipe = 0; pipe < 2; pipe++) begin
      bit [LQI-1:0] idx = s_mark_lq_idx[LQI*pipe+:LQI];
      if (m_mark[pipe] !== mark[idx])
        differ($sformatf("cycle %0d pipe %0d reads wait mark %0d for LQ index %h, the model has %0d",
                         cycles, pipe, m_mark[pipe], idx, mark[idx]));
      marks_checked++;
    end
    if (!expect_live) begin
      if (m_pred_valid !== '0)
        differ($sformatf("cycle %0d prediction valid %b with no group two cycles earlier", cycles,
                         m_pred_valid));
      return;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      bit [SSN-1:0] seen = m_pred_ssn[SSN*slot+:SSN];
      if (m_pred_valid[slot] !== expect_valid[slot] || m_pred_hit[slot] !== expect_hit[slot] ||
          (expect_hit[slot] && seen !== expect_ssn[slot]))
        differ($sformatf(
               "cycle %0d slot %0d predicts valid %0d hit %0d SSN %h, the model expects %0d %0d %h",
               cycles, slot, m_pred_valid[slot], m_pred_hit[slot], seen, expect_valid[slot],
               expect_hit[slot], expect_ssn[slot]));
      predictions += longint'(expect_valid[slot]);
      hits += longint'(expect_hit[slot]);
    end
  endfunction

  // Predict the group of the previous cycle and write its stores and marks
  function automatic void predict_group(bit flush);
    bit mark_write[SLOTS];
    expect_live = group_live;
    for (int slot = 0; slot < SLOTS; slot++) begin
      bit found = 0;
      bit any = 0;
      bit [SSN-1:0] chosen = '0;
      bit [5:0] set = group_set[slot];
      expect_valid[slot] = group_live && group_load[slot];
      expect_hit[slot] = 0;
      expect_ssn[slot] = '0;
      mark_write[slot] = 0;
      if (!expect_valid[slot] || !group_entry[slot]) continue;

      // Take the youngest candidate in the window
      for (int earlier = slot - 1; earlier >= 0 && !found; earlier--) begin
        if (group_store[earlier] && group_store_entry[earlier] &&
            group_store_set[earlier] == set) begin
          any = 1;
          if (in_window(group_ssn[earlier], ssn_complete, group_older[slot])) begin
            found  = 1;
            chosen = group_ssn[earlier];
            group_hits++;
          end
        end
      end
      any |= young_valid[set] || old_valid[set];
      if (!found && young_valid[set] && in_window(young_ssn[set], ssn_complete,
                                                  group_older[slot])) begin
        found  = 1;
        chosen = young_ssn[set];
      end
      if (!found && old_valid[set] && in_window(old_ssn[set], ssn_complete, group_older[slot])) begin
        found  = 1;
        chosen = old_ssn[set];
        older_hits++;
      end

      // A confident load with no candidate at all takes its own ssn_older
      if (!any && group_conf[slot] != 0 && ssn_before(ssn_complete, group_older[slot])) begin
        found  = 1;
        chosen = group_older[slot];
        fallbacks++;
      end
      if (mode_pred_off) found = 0;
      expect_hit[slot] = found;
      expect_ssn[slot] = chosen;
      mark_write[slot] = found && group_conf[slot] != 0;
      if (trace)
        $display("model: cycle %0d slot %0d load of set %0d older %h complete %h, hit %0d SSN %h",
                 cycles, slot, set, group_older[slot], ssn_complete, found, chosen);
    end
    if (!group_live || flush) return;

    // Stores move the youngest instance down, in slot order
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (group_store[slot] && group_store_entry[slot]) begin
        bit [5:0] set = group_store_set[slot];
        old_valid[set] = young_valid[set];
        old_ssn[set] = young_ssn[set];
        young_valid[set] = 1;
        young_ssn[set] = group_ssn[slot];
        reset_writes += longint'(ssbf_reset);
        if (trace)
          $display("model: cycle %0d store SSN %h is the youngest of set %0d", cycles,
                   group_ssn[slot], set);
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (group_lq[slot]) begin
        for (int pipe = 0; pipe < 2; pipe++)
          mark_races += longint'(s_mark_lq_idx[LQI*pipe+:LQI] == group_lq_idx[slot]);
        mark[group_lq_idx[slot]] = mark_write[slot];
        marks_set += longint'(mark_write[slot]);
      end
    end
  endfunction

  // Merge of a training request in its third cycle
  function automatic int train_merge();
    bit [8:0] lidx = load_index(train_write_pc);
    bit [6:0] sidx = train_write_store;
    bit [5:0] set;
    int kind;
    if (!load_valid[lidx] && !store_valid[sidx]) begin
      set  = new_set(train_write_pc);
      kind = 0;
    end else if (!store_valid[sidx]) begin
      set  = load_set[lidx];
      kind = 1;
    end else if (!load_valid[lidx]) begin
      set  = store_set[sidx];
      kind = 2;
    end else begin
      set  = load_set[lidx] < store_set[sidx] ? load_set[lidx] : store_set[sidx];
      kind = 3;
    end
    merges[kind]++;
    if (trace)
      $display("model: cycle %0d training h %h store index %0d, merge %0d to set %0d", cycles,
               train_write_pc, sidx, kind, set);
    load_valid[lidx] = 1;
    load_set[lidx] = set;
    load_conf[lidx] = 2'd3;
    store_valid[sidx] = 1;
    store_set[sidx] = set;
    return int'(lidx);
  endfunction

  // Look up the stamping store of a training request in its second cycle
  function automatic void train_take(bit flush);
    bit [7:0] low = train_lookup_ssn[7:0];
    train_write = 0;
    if (!train_lookup || flush) return;
    if (trace)
      $display("model: cycle %0d training lookup SSN %h older %h, slot valid %0d high %h atomic %0d",
               cycles, train_lookup_ssn, train_lookup_older, slot_valid[low], slot_high[low],
               slot_atomic[low]);
    if (ssn_before(train_lookup_older, train_lookup_ssn)) drops[0]++;
    else if (!slot_valid[low]) drops[1]++;
    else if (slot_high[low] != train_lookup_ssn[11:8]) drops[2]++;
    else if (slot_atomic[low]) drops[3]++;
    else begin
      train_write = 1;
      train_write_pc = train_lookup_pc;
      train_write_store = slot_index[low];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_all();
      group_live = 0;
      expect_live = 0;
      train_lookup = 0;
      train_write = 0;
      rollback_next = 0;
    end else begin
      automatic bit flush = mode_pred_flush;
      automatic int trained = -1;
      cycles++;
      if (cycles % longint'(REPORT_CYCLES) == 0)
        $display("model: cycle %0d, %0d predictions %0d hits, %0d marks set, merges %0d/%0d/%0d/%0d",
                 cycles, predictions, hits, marks_set, merges[0], merges[1], merges[2], merges[3]);

      check_outputs();
      predict_group(flush);

      // This cycle's group reads its entries as written before the cycle
      group_live = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        automatic bit [OPW-1:0] op = disp_op[OPW*slot+:OPW];
        automatic bit [PCH-1:0] h = disp_pc[PCW*slot+1+:PCH];
        automatic bit [8:0] lidx = load_index(h);
        automatic bit [6:0] sidx = store_index(h);
        group_lq[slot] = disp_lq_alloc[slot];
        group_lq_idx[slot] = disp_lq_ptr[LQP*slot+:LQI];
        group_load[slot] = disp_lq_alloc[slot] && (op == `BSK_OP_LOAD || op == `BSK_OP_LR);
        group_store[slot] = disp_sq_alloc[slot] && op == `BSK_OP_STORE;
        group_entry[slot] = load_valid[lidx] && !flush;
        group_set[slot] = load_set[lidx];
        group_conf[slot] = load_conf[lidx];
        group_store_entry[slot] = store_valid[sidx] && !flush;
        group_store_set[slot] = store_set[sidx];
        group_ssn[slot] = disp_ssn[SSN*slot+:SSN];
        group_older[slot] = disp_ssn_older[SSN*slot+:SSN];
        group_live |= disp_lq_alloc[slot] || disp_sq_alloc[slot];
        if (trace && (disp_lq_alloc[slot] || disp_sq_alloc[slot]))
          $display("model: cycle %0d slot %0d %s h %h entry %0d set %0d conf %0d SSN %h", cycles,
                   slot, group_load[slot] ? "load" : group_store[slot] ? "store" : $sformatf("op %0d", op), h,
                   group_load[slot] ? group_entry[slot] : group_store_entry[slot],
                   group_load[slot] ? group_set[slot] : group_store_set[slot], group_conf[slot],
                   group_load[slot] ? group_older[slot] : group_ssn[slot]);
      end

      // Training writes and lookups
      if (train_write && !flush) trained = train_merge();
      train_take(flush);
      train_lookup = s_train_valid;
      train_lookup_pc = s_train_pc;
      train_lookup_older = s_train_ssn_older;
      train_lookup_ssn = s_train_ssn;

      // Decay of the confidences
      if (decay_next) begin
        decays++;
        foreach (load_conf[i]) if (load_conf[i] != 0 && i != trained) load_conf[i]--;
      end
      commit_count += int'(ld_commit_n);
      decay_next = commit_count >= DECAY_PERIOD;
      commit_count = commit_count % DECAY_PERIOD;

      // Instances of the stores that the rollback squashed
      if (rollback_next) begin
        automatic bit [SSN-1:0] span = rollback_old - rollback_base;
        for (int set = 0; set < SETS; set++) begin
          automatic bit [6:0] young_gap = young_ssn[set][6:0] - rollback_base[6:0] - 7'd1;
          automatic bit [6:0] old_gap = old_ssn[set][6:0] - rollback_base[6:0] - 7'd1;
          if (young_valid[set] && SSN'(young_gap) < span) begin
            young_valid[set] = 0;
            invalidated++;
          end
          if (old_valid[set] && SSN'(old_gap) < span) begin
            old_valid[set] = 0;
            invalidated++;
          end
        end
      end
      rollback_next = rb_valid;
      rollback_base = ssn_before(rb_ssn, ssn_verify) ? ssn_verify : rb_ssn;
      rollback_old  = rb_old_ssn;

      if (ssbf_reset) begin
        ssbf_clears++;
        foreach (young_valid[i]) begin
          young_valid[i] = 0;
          old_valid[i]   = 0;
        end
      end

      // Clear every table on a flush
      if (flush) begin
        flushes++;
        clear_all();
      end

      // Every SQ operation of this cycle takes its slot-table entry
      // A group accepted in the flush cycle lies after the flush, so its entries
      // are written after the clear and kept.
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (disp_sq_alloc[slot]) begin
          automatic bit [SSN-1:0] ssn = disp_ssn[SSN*slot+:SSN];
          slot_valid[ssn[7:0]]  = 1;
          slot_high[ssn[7:0]]   = ssn[11:8];
          slot_index[ssn[7:0]]  = store_index(disp_pc[PCW*slot+1+:PCH]);
          slot_atomic[ssn[7:0]] = disp_op[OPW*slot+:OPW] != `BSK_OP_STORE;
          flush_kept += longint'(flush);
        end
      end
    end
  end

  // Report what the stimulus reached
  final begin
    $display("model: %0d predictions, %0d hits (%0d from the own group, %0d from the older instance, %0d of the own ssn_older)",
             predictions, hits, group_hits, older_hits, fallbacks);
    $display("model: %0d wait marks set, %0d mark reads checked", marks_set, marks_checked);
    $display("model: merges new %0d, load set %0d, store set %0d, smaller of two %0d", merges[0],
             merges[1], merges[2], merges[3]);
    $display("model: training dropped for a younger stamp %0d, no slot entry %0d, reused slot %0d, atomic %0d",
             drops[0], drops[1], drops[2], drops[3]);
    $display("model: %0d decays, %0d instances invalidated by rollbacks, %0d flushes, %0d SSBF resets",
             decays, invalidated, flushes, ssbf_clears);
    $display("model: same cycle: %0d slot entries kept by a flush, %0d last-store writes under an SSBF reset, %0d mark reads of an index written",
             flush_kept, reset_writes, mark_races);
    if (differences != 0) $fatal(1, "model: %0d differences", differences);
    if (hits == 0 || marks_set == 0 || merges[0] == 0 || merges[3] == 0)
      $fatal(1, "model: the stimulus reached no hit, no wait mark or no merge of two sets");
  end

endmodule

bind bsk_fwd_pred bsk_fwd_pred_model u_model (.*);
