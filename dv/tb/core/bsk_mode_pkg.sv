// Mode writes of the core model

`include "bsk_defines.vh"

// Lint follows neither class members nor virtual-interface signals across
// packages, so it reports them as unused or undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// Several classes share one package file
/* verilator lint_off DECLFILENAME */

package bsk_mode_pkg;

  import bsk_tb_pkg::*;
  import bsk_core_pkg::*;

  localparam logic [63:0] ModeReset = 64'(`BSK_MODE_RESET);
  localparam int ChangeSlack = 64;
  localparam int FlushQuiet = 300;
  localparam int StatusChangeBusy = 32;
  localparam int StatusFlushBusy = 33;
  localparam int CompleteCycles = 3;
  localparam int FlushSets = 64;

  // Lines and slow loads of the eviction ordering test
  localparam logic [63:0] OrderBase = 64'h8080_0000;
  localparam logic [63:0] OrderSlowBase = 64'h80F0_0000;
  localparam int OrderFills = 12;
  localparam int OrderRoundsMax = 13;
  localparam logic [63:0] OrderStorePc = 64'h4000;
  localparam logic [63:0] OrderLoadPc = 64'h4100;

  // Kinds of change that the replay test lands during replay, in order
  localparam int ReplayKindCount = 9;

  function automatic string replay_kind(int index);
    case (index)
      0: return "ssbd";
      1: return "pred_off";
      2: return "pred_flush";
      3: return "dsc_off";
      4: return "ssbf_size";
      5: return "ssbf_hash";
      6: return "way_disable";
      7: return "way_enable";
      default: return "mshr_cap";
    endcase
  endfunction

  // Tests that this package drives, and the knob set each one starts from
  function automatic string base_test(string name);
    case (name)
      "mode_random", "dsc_off_random", "counters", "order_random": return "random";
      "atomic_modes", "atomic_dsc": return "atomic_random";
      "split": return "fwd_hole";
      "ssbf_resize_replay", "way_disable_replay", "way_dirty", "mshr_cap", "mode_latency",
          "way_resv", "way_overlap", "ssbd_miss", "resv_refetch", "mode_replay", "order_evict",
          "amo_slot":
      return "random";
      default: return "";
    endcase
  endfunction

  // Knobs of each test on top of its base set
  function automatic void tune_knobs(bsk_tb_knobs knobs, string test);
    int value;
    knobs.name = test;
    case (test)
      "mode_random", "counters": begin
        knobs.ops = 3000;
        knobs.replay_rollback_pct = 20;

        // Give cnt_rref and cnt_rflt events to count
        if (test == "counters") begin
          knobs.sfence_pct = 1;
          knobs.atomic_fault_pct = 2;
          knobs.quiet_on_request = 1;
        end
      end
      "dsc_off_random": knobs.ops = 3000;
      "order_random": begin
        knobs.ops = 2000;
        knobs.pool_sets = 4;
        knobs.crowd_pct = 25;

        // Keep rollbacks rare, because with many accesses missing the L1 a
        // rollback throws away hundreds of cycles of work
        knobs.rollback_permille = 2;
        knobs.wrong_path_permille = 2;
        knobs.lrsc_pct = 3;
        knobs.amo_pct = 1;
        knobs.replay_rollback_pct = 20;

        // A loop SC may fail for as long as older fills evict its line, and
        // no attempt bound holds under set pressure
        knobs.lrsc_loops = 0;
        if ($value$plusargs("ops=%d", value)) knobs.ops = value;
        knobs.crowd_plusargs();
      end
      "atomic_modes", "atomic_dsc": begin
        knobs.ops = 6000;
        knobs.replay_rollback_pct = 25;
        knobs.double_rollback_pct = 30;
        knobs.rollback_permille = 6;
        knobs.wrong_path_permille = 6;
        knobs.perf_rollback_pct = 25;
        knobs.err_load_pct = 1;
        knobs.err_store_pct = 1;

        // Open a checkpoint in one group of a hundred, so that the open one
        // reaches its LQ or SQ limit
        if (test == "atomic_dsc") knobs.ckpt_pct = 1;
      end
      "split": begin
        knobs.ops = 600;
        knobs.ckpt_pct = 3;
      end
      "ssbf_resize_replay", "way_disable_replay", "mode_replay": begin
        knobs.ops = 0;
        knobs.retire_pct = 15;
        knobs.ckpt_pct = 8;
        knobs.rollback_permille = 2;
        knobs.wrong_path_permille = 3;
        knobs.csr_poll = 0;
      end
      "way_dirty", "mshr_cap", "mode_latency", "way_resv", "way_overlap", "ssbd_miss",
          "resv_refetch", "order_evict", "amo_slot": begin
        knobs.ops = 0;
        knobs.rollback_permille = 0;
        knobs.wrong_path_permille = 0;
        knobs.misalign_pct = 0;
        knobs.cross_page_pct = 0;
        knobs.csr_poll = 0;

        // Bring up the core model's atomics for the directed LR and SC
        if (test == "way_resv" || test == "resv_refetch" || test == "order_evict")
          knobs.lrsc_pct = 1;

        // Keep every checkpoint where the AMO slot test places it
        if (test == "amo_slot") begin
          knobs.amo_pct  = 1;
          knobs.ckpt_pct = 0;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic int ways_of(logic [7:0] mask);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(mask[i]);
    return count;
  endfunction

  // Status image that a mode value gives once it is in force. An empty way mask
  // is stored as all ways, and a cap of 0 or above 32 as 32.
  function automatic logic [21:0] active_of(logic [63:0] value);
    logic [21:0] active = value[21:0];
    active[`BSK_MODE_PRED_FLUSH] = 1'b0;
    active[7] = 1'b0;
    if (active[`BSK_MODE_WAY_EN] == 8'd0) active[`BSK_MODE_WAY_EN] = 8'hFF;
    if (active[`BSK_MODE_MSHR_CAP] == 6'd0 || active[`BSK_MODE_MSHR_CAP] > 6'd32)
      active[`BSK_MODE_MSHR_CAP] = 6'd32;
    return active;
  endfunction

  function automatic int cap_of(logic [21:0] active);
    return int'(active[`BSK_MODE_MSHR_CAP]);
  endfunction

  // Name of a change by the fields it touches
  function automatic string change_name(logic [21:0] old_active, logic [63:0] value);
    logic [21:0] new_active = active_of(value);
    string names[$];
    if (old_active[`BSK_MODE_SSBD] != new_active[`BSK_MODE_SSBD]) names.push_back("ssbd");
    if (old_active[`BSK_MODE_PRED_OFF] != new_active[`BSK_MODE_PRED_OFF])
      names.push_back("pred_off");
    if (value[`BSK_MODE_PRED_FLUSH]) names.push_back("pred_flush");
    if (old_active[`BSK_MODE_DSC_OFF] != new_active[`BSK_MODE_DSC_OFF]) names.push_back("dsc_off");
    if (old_active[`BSK_MODE_SSBF_SIZE] != new_active[`BSK_MODE_SSBF_SIZE])
      names.push_back("ssbf_size");
    if (old_active[`BSK_MODE_SSBF_HASH] != new_active[`BSK_MODE_SSBF_HASH])
      names.push_back("ssbf_hash");
    if ((old_active[`BSK_MODE_WAY_EN] & ~new_active[`BSK_MODE_WAY_EN]) != 0)
      names.push_back("way_disable");
    else if (old_active[`BSK_MODE_WAY_EN] != new_active[`BSK_MODE_WAY_EN])
      names.push_back("way_enable");
    if (old_active[`BSK_MODE_MSHR_CAP] != new_active[`BSK_MODE_MSHR_CAP])
      names.push_back("mshr_cap");
    if (names.size() == 0) return "unchanged";
    if (names.size() > 1) return "mixed";
    return names[0];
  endfunction

  // One planned write of the mode register
  class bsk_mode_write;
    int prog;
    logic [63:0] value;
    string name;
    bit replay;
    bit poll;
    bit quiet;
    string condition = "traffic";
    int gate;
    longint gate_armed = -1;
    bit burst;
    int burst_prog;
    bsk_mode_write parent;
    bsk_mode_write follower;
    bit under_flush;
    longint present_at = -1;
    logic [47:0] check_sets[$];
    logic [47:0] keep_sets[$];

    // Filled in as the write goes
    logic [21:0] old_active;
    logic [21:0] new_active;
    bit marked;
    lqp_t mark_lq;
    ssn_t mark_ssn;
    bit replay_asked;
    longint replay_rollback_at = -1;
    bsk_csr_access access;
    bit sent;
    longint arrival = -1;
    lqp_t commit_lq_at_arrival;
    ssn_t verify_at_arrival;
    ssn_t drain_ssn;
    longint drain_done = -1;
    longint complete_at = -1;
    bit flush_expected;
    longint flush_done = -1;
    longint quiet_until = -1;
    bit in_replay;
    int stores_pending;
    int line_runs;
    bit wait_flush;
    bit under_walk;
    bit judged;

    function bit ssbf_changed();
      return old_active[`BSK_MODE_SSBF_SIZE] != new_active[`BSK_MODE_SSBF_SIZE] ||
          old_active[`BSK_MODE_SSBF_HASH] != new_active[`BSK_MODE_SSBF_HASH];
    endfunction

    function bit done();
      return complete_at >= 0 && (!(flush_expected || wait_flush) || flush_done >= 0);
    endfunction

    // Writebacks of a flush are counted from the write that started the walk
    function longint window_start();
      return parent != null ? parent.arrival : arrival;
    endfunction

    // A quiet write holds dispatch until its flush and the stores before it are
    // done, and the Writebacks they cause are out
    function bit quiet_over(longint cycle);
      return done() && drain_done >= 0 && cycle >= quiet_until &&
          cycle >= drain_done + longint'(FlushQuiet);
    endfunction
  endclass

  // Worst change of one kind
  class bsk_mode_stat;
    int count;
    longint worst = -1;
    longint worst_bound;
    longint worst_margin = -1000000;
    int misses;
  endclass

  // One round of the eviction ordering test and what the testbench saw of it
  class bsk_order_round;
    string kind;
    bit corr;
    bit resv;
    bit miss;
    bit fwd;
    bit dirty;
    logic [47:0] line;
    logic [63:0] va;
    logic [63:0] flag_va;
    int gate;
    int warm_last;
    int flag_prog = -1;
    int older_prog = -1;
    int load_prog = -1;
    int lr_prog = -1;
    int sc_prog = -1;
    int store_prog = -1;
    logic [63:0] store_value;
    bit forwarded;

    longint read_at = -1;
    logic [63:0] first_value;
    longint left_at = -1;
    longint data_issued = -1;
    longint data_written = -1;
    logic [63:0] data_value;
    longint flag_written = -1;
    logic [63:0] flag_value;
    longint snoop_at = -1;
    longint wb_done_at = -1;
    longint request_at = -1;
    longint event_at = -1;
    longint row_at = -1;
    longint done_at = -1;

    function string shape();
      if (resv) return "LR/SC";
      return corr ? "load-load" : "message passing";
    endfunction
  endclass

  // Sends the planned writes under core rules 1 to 3 and polls status
  class bsk_mode_agent extends bsk_core_hooks;
    virtual bsk_core_if vif;
    bsk_core_model core;
    bsk_tb_knobs knobs;
    string test;

    bsk_mode_write plan[int];
    bsk_mode_write order[$];
    int next_write;
    bsk_mode_write busy;
    bsk_mode_write arrived[$];
    logic [21:0] active;
    logic [21:0] requested;
    longint active_since;
    bsk_csr_access poll_read;
    bsk_csr_access mode_read;
    bit mode_check;
    longint poll_accept;
    lqp_t poll_commit_lq;
    ssn_t poll_verify;
    bit replay_rollback_now;
    logic [3:0] replay_rollback_id;
    int fresh_count;
    logic [47:0] checked_sets[$];

    // Results
    bsk_mode_stat stats[string];
    longint arrivals_in_replay;
    int replay_kinds[string];
    longint arrivals_sb_full;
    longint arrivals_replay_full;
    longint arrivals_miss;
    longint arrivals_poll;
    longint changes_done;
    longint ssbf_changes_done;
    longint ssbf_changes_arrived;
    longint flushes;
    longint flush_worst = -1;
    longint flush_requests;
    longint twins;
    longint arrivals_under_flush;
    longint arrivals_under_walk;
    string late_errors[$];
    int most_open_at_cap;

    // Way flushes still running after their change completed
    bsk_mode_write flushing[$];
    bit flush_busy_seen;
    logic [7:0] walk_ways;
    longint flush_requests_low;

    // Committed stores not yet complete, in SSN order
    bit pending_started;
    ssn_t pending_verify;
    ssn_t pending_ssn[$];
    logic [47:0] pending_first[$];
    logic [47:0] pending_last[$];

    // SC outcomes expected in program order, 1 for a failure
    bit sc_fail_expected[$];

    // Reserved lines of the refetch test, the program index of each round's LR
    // and whether the round evicts by a way disable
    logic [47:0] refetch_lines[$];
    logic [63:0] refetch_va[$];
    int refetch_lr_prog[$];
    bit refetch_by_flush[$];

    // Rounds of the eviction ordering test
    bsk_order_round order_rounds[$];
    longint sc_fail_seen;
    longint sc_success_seen;
    longint sc_failed_as_expected;
    longint sc_succeeded_as_expected;

    // Program points of the AMO slot test
    int slot_amo_prog = -1;
    int slot_load_prog = -1;
    int slot_probe_prog = -1;
    int slot_store_prog = -1;

    // Lines that no operation but one SSBD load touches
    bit probe_lines[longint];

    // Outstanding line requests, kept by the checker
    int lines_open;

    function new(virtual bsk_core_if vif_in, bsk_core_model core_in, bsk_tb_knobs knobs_in,
                 string test_in);
      vif = vif_in;
      core = core_in;
      knobs = knobs_in;
      test = test_in;
      active = active_of(ModeReset);
      requested = active;
      active_since = 0;
      walk_ways = 0;
    endfunction

    // Hooks of the core model

    virtual function bit marker_before(int prog);
      return plan.exists(prog);
    endfunction

    virtual function bit dispatch_hold(int prog);
      bsk_mode_write write;
      if (!plan.exists(prog)) return 0;

      // Check the write at the point and the one that follows it there
      for (write = plan[prog]; write != null; write = write.follower) begin
        if (!write.poll && !write.quiet) continue;
        if (!write.done()) return 1;
        if (write.quiet && !write.quiet_over(core.cycle)) return 1;
      end
      return 0;
    endfunction

    virtual function bit horizon_hold(int prog);
      if (next_write >= order.size()) return 0;
      return prog >= order[next_write].prog;
    endfunction

    // Keep the last rollback target of the next replay write
    // A write that waits for a way flush would otherwise see every checkpoint
    // behind it retire, and go out with no replay to land in. With DSC off the
    // hold is skipped, because stores complete only once their checkpoint retires.
    virtual function bit retire_hold();
      bsk_mode_write write;
      bsk_ckpt oldest;
      bsk_ckpt next;
      if (test != "mode_replay" || next_write >= order.size()) return 0;
      if (requested[`BSK_MODE_DSC_OFF]) return 0;
      write = order[next_write];
      if (!write.replay || write.replay_asked || core.ckpts.size() < 2) return 0;
      oldest = core.ckpts[0];
      next   = core.ckpts[1];
      if (oldest.wrong_path || oldest.mark_prog < 0 || oldest.mark_prog >= write.prog - 4) return 0;
      return next.wrong_path || next.mark_prog < 0 || next.mark_prog >= write.prog - 4;
    endfunction

    // Test setup

    function void configure_models();
      bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();

      // Keep random other agents out of the sets whose write-backs are counted
      foreach (checked_sets[i]) l2.agent_avoid_sets[checked_sets[i][11:6]] = 1'b1;
      case (test)
        "ssbf_resize_replay", "way_disable_replay": begin
          l2.lat_min   = 200;
          l2.lat_short = 300;
          l2.lat_max   = 400;
        end
        "mshr_cap": begin
          l2.lat_min   = 150;
          l2.lat_short = 200;
          l2.lat_max   = 250;
        end
        "mode_latency", "ssbd_miss": begin
          l2.lat_min   = 150;
          l2.lat_short = 300;
          l2.lat_max   = 400;
        end
        "resv_refetch", "order_evict": begin
          l2.lat_min = 20;
          l2.lat_short = 40;
          l2.lat_long_pct = 0;
          l2.slow_base = 48'h80F0_0000;
          l2.slow_size = 48'h0001_0000;
          l2.slow_lat = 600;
        end
        "way_dirty", "way_overlap", "way_resv": begin
          l2.lat_min   = 40;
          l2.lat_short = 120;
          l2.lat_max   = 300;
        end
        default: ;
      endcase
    endfunction

    // Fresh line in no set that a directed check watches
    function logic [63:0] fresh_line();
      logic [47:0] line;
      bit clash;
      do begin
        line = 48'h8040_0000 + 48'(64 * fresh_count);
        fresh_count++;
        clash = 0;
        foreach (checked_sets[i]) if (checked_sets[i][11:6] == line[11:6]) clash = 1;
      end while (clash);
      return {16'd0, line};
    endfunction

    function void add_random(int count);
      bsk_program source = core.source;
      repeat (count) source.ops.push_back(source.make(source.ops.size(), 0));
    endfunction

    function bsk_mode_write add_write(int prog, logic [63:0] value);
      bsk_mode_write write = new();
      write.prog  = prog;
      write.value = value;
      if (plan.exists(prog)) tb_fail($sformatf("two mode writes planned at prog %0d", prog));
      plan[prog] = write;
      order.push_back(write);
      return write;
    endfunction

    // Mode value that changes one kind of field of the value before it
    function logic [63:0] toggle(logic [63:0] value, string kind);
      logic [63:0] next = value;
      next[`BSK_MODE_PRED_FLUSH] = 1'b0;
      case (kind)
        "ssbd": next[`BSK_MODE_SSBD] = !value[`BSK_MODE_SSBD];
        "pred_off": next[`BSK_MODE_PRED_OFF] = !value[`BSK_MODE_PRED_OFF];
        "pred_flush": next[`BSK_MODE_PRED_FLUSH] = 1'b1;
        "dsc_off": next[`BSK_MODE_DSC_OFF] = !value[`BSK_MODE_DSC_OFF];
        "ssbf_size":
        next[`BSK_MODE_SSBF_SIZE] = value[`BSK_MODE_SSBF_SIZE] + 2'd1 + 2'($urandom_range(2));
        "ssbf_hash": next[`BSK_MODE_SSBF_HASH] = !value[`BSK_MODE_SSBF_HASH];
        "way_disable": begin
          if (value[`BSK_MODE_WAY_EN] != 8'hFF) next[`BSK_MODE_WAY_EN] = 8'hFF;
          else next[`BSK_MODE_WAY_EN] = random_ways(1, 6);
        end
        "mshr_cap": begin
          if (value[`BSK_MODE_MSHR_CAP] != 6'd32 && value[`BSK_MODE_MSHR_CAP] != 6'd0)
            next[`BSK_MODE_MSHR_CAP] = ($urandom_range(1) == 0) ? 6'd0 : 6'd32;
          else next[`BSK_MODE_MSHR_CAP] = 6'($urandom_range(16, 1));
        end
        default: tb_fail({"unknown mode kind ", kind});
      endcase
      return next;
    endfunction

    function logic [7:0] random_ways(int low, int high);
      int count = $urandom_range(high, low);
      logic [7:0] mask = 0;
      while (ways_of(mask) < count) mask[$urandom_range(7)] = 1'b1;
      return mask;
    endfunction

    // Every field at random, with the stored-as values and the bits that read 0
    function logic [63:0] random_mode();
      logic [63:0] value = 0;
      if ($urandom_range(3) == 0) value = {$urandom(), $urandom()};
      value[`BSK_MODE_SSBD] = $urandom_range(3) == 0;
      value[`BSK_MODE_PRED_OFF] = $urandom_range(3) == 0;
      value[`BSK_MODE_PRED_FLUSH] = $urandom_range(3) == 0;
      value[`BSK_MODE_DSC_OFF] = $urandom_range(3) == 0;
      value[`BSK_MODE_SSBF_SIZE] = 2'($urandom_range(3));
      value[`BSK_MODE_SSBF_HASH] = 1'($urandom_range(1));
      value[`BSK_MODE_WAY_EN] = $urandom_range(1) == 0 ? 8'hFF : random_ways(0, 8);
      value[`BSK_MODE_MSHR_CAP] = $urandom_range(1) == 0 ? 6'd32 : 6'($urandom_range(63, 0));
      return value;
    endfunction

    // Plan the program points and the directed parts of the program
    function void build();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      case (test)
        "mode_random", "counters", "order_random", "atomic_modes": begin
          int prog = 100 + $urandom_range(100);
          logic [63:0] previous = ModeReset;
          string kinds[8] = '{
              "ssbd",
              "pred_off",
              "pred_flush",
              "dsc_off",
              "ssbf_size",
              "ssbf_hash",
              "way_disable",
              "mshr_cap"
          };
          while (prog < knobs.ops - 50) begin
            bsk_mode_write write;
            // Leave five ways or more enabled, so that the crowded sets keep most
            // of their lines
            if (test == "order_random" && $urandom_range(2) != 0) begin
              value = toggle(value, "way_disable");
              if (value[`BSK_MODE_WAY_EN] != 8'hFF) value[`BSK_MODE_WAY_EN] = random_ways(5, 7);
            end else if ($urandom_range(2) == 0) value = random_mode();
            else value = toggle(value, kinds[$urandom_range(7)]);
            write = add_write(prog, value);
            write.poll = $urandom_range(4) == 0;
            write.replay = $urandom_range(4) == 0;
            if (!write.poll && $urandom_range(
                    2
                ) == 0 && (active_of(
                    previous
                ) [`BSK_MODE_WAY_EN] & ~active_of(
                    value
                ) [`BSK_MODE_WAY_EN]) == 0) begin
              bsk_mode_write twin = new();
              value = toggle(value, kinds[$urandom_range(5)]);
              twin.prog = prog;
              twin.value = value;
              twin.parent = write;
              twin.condition = "right behind another";
              order.push_back(twin);
            end
            previous = value;
            prog += 120 + $urandom_range(250);
          end
        end
        "dsc_off_random": begin
          value[`BSK_MODE_DSC_OFF] = 1'b1;
          void'(add_write(0, value));
        end
        "atomic_dsc": build_dsc_changes();
        "split": begin
          value[`BSK_MODE_DSC_OFF] = 1'b1;
          void'(add_write(0, value));
          value[`BSK_MODE_SSBD] = 1'b1;
          void'(add_write(knobs.ops / 2, value));
        end
        "ssbf_resize_replay", "way_disable_replay": build_replay_landing();
        "mode_replay": build_replay_kinds();
        "way_dirty": build_way_dirty();
        "way_resv": build_way_resv();
        "resv_refetch": build_resv_refetch();
        "order_evict": build_order_evict();
        "way_overlap": build_way_overlap();
        "ssbd_miss": build_ssbd_miss();
        "mshr_cap": build_mshr_cap();
        "mode_latency": build_latency();
        "amo_slot": begin
          value[`BSK_MODE_DSC_OFF] = 1'b1;
          void'(add_write(0, value));
          build_amo_slot();
        end
        default: tb_fail({"no mode plan for test ", test});
      endcase
      if (knobs.directed || knobs.ops == 0) begin
        knobs.directed = 1;
        knobs.ops = source.ops.size();
      end
      $display("[modes] %0d mode writes planned over %0d operations", order.size(), knobs.ops);
    endfunction

    // An AMO opens its own checkpoint and commits, and a gated load right behind
    // it keeps that checkpoint live. With DSC off the AMO's SSN is complete but
    // no store behind it is, so dispatch runs 128 SQ operations ahead and the
    // last store takes the AMO's SQ slot. A probe load older than that store, in
    // the next checkpoint, reads the store's bytes once the AMO's checkpoint has
    // retired, and must still see memory.
    function void build_amo_slot();
      bsk_program source = core.source;
      bsk_atomic_gen atomics = source.atomics;
      logic [63:0] amo_va = 64'h8001_5000;
      logic [63:0] slot_va = 64'h8000_d008;
      if (atomics == null) begin
        tb_fail("the AMO slot test runs without the atomics model");
        return;
      end

      // Warm up in the checkpoint before the AMO
      for (int i = 0; i < 4; i++) source.add_op(1, 3, fresh_line());
      source.add_op(0, 3, slot_va);

      // Put the AMO and the first gated load in one checkpoint
      slot_amo_prog = source.ops.size();
      atomics.marker_at[slot_amo_prog] = 1;
      atomics.add(atomics.amo(amo_va, 3, `BSK_AMO_ADD));
      atomics.add_plain(0, 3, slot_va, 1);
      atomics.commit_queue();
      slot_load_prog = slot_amo_prog + 1;

      // Open the next checkpoint at the probe load
      slot_probe_prog = source.ops.size();
      atomics.marker_at[slot_probe_prog] = 1;
      atomics.add_plain(0, 3, slot_va, 2);
      atomics.commit_queue();

      // Fill the SQ up to the AMO's slot, the last store hitting the probed bytes
      for (int i = 0; i < `BSK_SQ_N - 1; i++) source.add_op(1, 3, fresh_line());
      slot_store_prog = source.ops.size();
      source.add_op(1, 1, slot_va);
      source.add_op(0, 3, slot_va);

      // Count the stores behind the last queued atomic as program too
      knobs.directed = 1;
    endfunction

    // DSC off from the first operation, with changes of every kind between
    function void build_dsc_changes();
      logic [63:0] value = ModeReset;
      int prog = 150 + $urandom_range(150);
      string kinds[8] = '{
          "ssbd",
          "pred_off",
          "pred_flush",
          "dsc_off",
          "ssbf_size",
          "ssbf_hash",
          "way_disable",
          "mshr_cap"
      };
      value[`BSK_MODE_DSC_OFF] = 1'b1;
      void'(add_write(0, value));
      while (prog < knobs.ops - 50) begin
        bsk_mode_write write;
        string kind = kinds[$urandom_range(7)];

        // Turn DSC on seldom and off again at the next write or the one after
        if (kind == "dsc_off" && value[`BSK_MODE_DSC_OFF] && $urandom_range(2) != 0)
          kind = "ssbf_hash";
        if (!value[`BSK_MODE_DSC_OFF] && $urandom_range(1) == 0) kind = "dsc_off";
        value = toggle(value, kind);
        write = add_write(prog, value);
        write.poll = $urandom_range(4) == 0;
        write.replay = $urandom_range(3) == 0;
        prog += 200 + $urandom_range(400);
      end
    endfunction

    // Committed stores that fill the store buffer, then a rollback behind them
    function void build_replay_landing();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      add_random(40);
      for (int round = 0; round < 10; round++) begin
        bsk_mode_write write;
        int first;

        // Put the burst right in front of the write and gate it, so that its
        // ownership requests are still out when the write lands
        if (knobs.replay_burst) add_random(10 + $urandom_range(10));
        first = source.ops.size();
        for (int i = 0; i < 20; i++) source.add_op(1, 3, fresh_line() + 64'(8 * $urandom_range(7)));
        if (knobs.replay_burst)
          for (int i = first; i < source.ops.size(); i++) source.ops[i].gate = round + 1;
        else add_random(10 + $urandom_range(10));
        if (test == "ssbf_resize_replay")
          value = toggle(value, ($urandom_range(1) == 0) ? "ssbf_size" : "ssbf_hash");
        else value = toggle(value, "way_disable");
        write = add_write(source.ops.size(), value);
        write.replay = 1;
        write.condition = "replay, full SB";
        if (knobs.replay_burst) begin
          write.gate = round + 1;
          write.burst = 1;
          write.burst_prog = first;
        end
        add_random(30 + $urandom_range(30));
      end
    endfunction

    // Every kind of change once per round, each behind a rollback
    function void build_replay_kinds();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      add_random(40);
      for (int round = 0; round < 4; round++) begin
        for (int k = 0; k < ReplayKindCount; k++) begin
          string kind = replay_kind(k);
          bsk_mode_write write;
          for (int i = 0; i < 8; i++)
          source.add_op(1, 3, fresh_line() + 64'(8 * $urandom_range(7)));
          add_random(10 + $urandom_range(10));

          // Enable the ways again by toggling the mask a second time
          value = toggle(value, kind == "way_enable" ? "way_disable" : kind);
          write = add_write(source.ops.size(), value);
          write.replay = 1;
          write.condition = "replay";
          add_random(30 + $urandom_range(30));
        end
      end
    endfunction

    // Dirty every way of a few sets, then disable ways under pending drains
    function void build_way_dirty();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      logic [47:0] sets[4] = '{48'h8050_00C0, 48'h8050_0440, 48'h8050_0A00, 48'h8050_0E80};
      foreach (sets[i]) checked_sets.push_back(sets[i]);
      for (int round = 0; round < 3; round++) begin
        bsk_mode_write write;
        for (int way = 0; way < 8; way++) begin
          foreach (sets[i]) source.add_op(1, 3, {16'd0, sets[i]} + 64'(4096 * way + 8 * round));
        end
        for (int i = 0; i < 10; i++) source.add_op(1, 3, fresh_line());
        for (int i = 0; i < 4; i++) source.add_op(0, 3, {16'd0, sets[i]} + 64'(4096 * i));
        value[`BSK_MODE_WAY_EN] = random_ways(1, 4);
        write = add_write(source.ops.size(), value);
        write.quiet = 1;
        write.condition = "dirty ways, pending drains";
        foreach (sets[i]) write.check_sets.push_back(sets[i]);

        // Dirty the sets again under the smaller mask
        for (int way = 0; way < 8; way++) begin
          foreach (sets[i]) source.add_op(1, 2, {16'd0, sets[i]} + 64'(4096 * way + 32));
        end
        for (int i = 0; i < 6; i++) source.add_op(0, 3, fresh_line());
        if (round < 2) begin
          value[`BSK_MODE_WAY_EN] = 8'hFF;
          write = add_write(source.ops.size(), value);
          write.poll = 1;
          for (int i = 0; i < 6; i++) source.add_op(0, 3, fresh_line());
        end
      end
    endfunction

    // An LR fills the only enabled way of its set, then that way is flushed
    // before the SC. Every fourth round opens a second way instead, so that its
    // SC must succeed.
    function void build_way_resv();
      bsk_program source = core.source;
      bsk_atomic_gen atomics = source.atomics;
      logic [63:0] value = ModeReset;
      bsk_mode_write write;
      if (atomics == null) begin
        tb_fail("the way reservation test runs without the atomics model");
        return;
      end
      for (int i = 0; i < 4; i++) source.add_op(0, 3, fresh_line());
      for (int round = 0; round < 8; round++) begin
        int way = (3 * round + 1) % 8;
        bit control = round % 4 == 3;
        logic [63:0] line = fresh_line();
        int offset = 8 * (round % 8);
        logic [63:0] va = line + 64'(offset);

        // Keep every other fill out of the LR's set
        checked_sets.push_back(line[47:0]);

        // Leave one way for the LR's fill
        value[`BSK_MODE_WAY_EN] = 8'd1 << way;
        write = add_write(source.ops.size(), value);
        write.poll = 1;
        write.condition = "one way left for an LR";
        atomics.add(atomics.atomic_op(`BSK_OP_LR, 3, va));
        atomics.commit_queue();

        // Flush the reserved line, or keep it in a control round
        if (control) value[`BSK_MODE_WAY_EN] = (8'd1 << way) | (8'd1 << ((way + 1) % 8));
        else value[`BSK_MODE_WAY_EN] = ~(8'd1 << way);
        write = add_write(source.ops.size(), value);
        write.quiet = 1;
        write.condition = control ? "reserved line kept" : "reserved line flushed";
        atomics.add(atomics.atomic_op(`BSK_OP_SC, 3, va));
        atomics.add_plain(0, 3, va);
        atomics.commit_queue();
        sc_fail_expected.push_back(!control);
      end
      value[`BSK_MODE_WAY_EN] = 8'hFF;
      write = add_write(source.ops.size(), value);
      write.poll = 1;
      for (int i = 0; i < 4; i++) source.add_op(0, 3, fresh_line());
    endfunction

    // An LR reads its line while an older load waits on the slow range of the
    // L2. The line is then evicted, written by another agent and fetched again
    // before the LR can verify. Even rounds evict by fills of the same set, odd
    // rounds by a way disable, and there a second, slower load keeps the LR
    // from verifying until the flush has passed.
    function void build_resv_refetch();
      bsk_program source = core.source;
      bsk_atomic_gen atomics = source.atomics;
      logic [63:0] value = ModeReset;
      bsk_mode_write write;
      if (atomics == null) begin
        tb_fail("the reservation refetch test runs without the atomics model");
        return;
      end
      for (int round = 0; round < 8; round++) begin
        bit flush = round % 2 == 1;
        int way = (3 * round + 2) % 8;
        logic [63:0] line = 64'h8070_0000 + 64'(64 * (8 * round + 3));
        logic [63:0] va = line + 64'(8 * (round % 4));
        logic [63:0] slow = 64'h80F0_0000 + 64'(64 * (8 * round + 6));
        checked_sets.push_back(line[47:0]);
        refetch_lines.push_back(line[47:0]);
        refetch_va.push_back(va);
        refetch_by_flush.push_back(flush);

        // Bring the line in dirty, in one known way for a flush round
        if (flush) begin
          value[`BSK_MODE_WAY_EN] = 8'd1 << way;
          write = add_write(source.ops.size(), value);
          write.poll = 1;
          write.condition = "one way left for a reserved line";
        end
        source.add_op(1, 3, line + 64'h38);
        source.add_op(0, 3, slow);
        if (flush) begin
          value[`BSK_MODE_WAY_EN] = ~(8'd1 << way);
          write = add_write(source.ops.size(), value);
          write.condition = "reserved line flushed before its LR verifies";
          source.add_op(0, 3, slow + 64'h3000);
        end

        refetch_lr_prog.push_back(source.ops.size());
        atomics.add(atomics.atomic_op(`BSK_OP_LR, 3, va));
        atomics.commit_queue();
        if (!flush) begin
          for (int k = 1; k <= 9; k++) source.add_op(0, 3, line + 64'(4096 * k + 8 * (k % 8)));
        end
        atomics.add(atomics.atomic_op(`BSK_OP_SC, 3, va));
        atomics.add_plain(0, 3, va);
        atomics.commit_queue();
      end
      value[`BSK_MODE_WAY_EN] = 8'hFF;
      write = add_write(source.ops.size(), value);
      write.poll = 1;
    endfunction

    // Eviction ordering rounds. A younger load, or a committed LR, reads a line
    // that then leaves the L1 by fills to its set or by a way flush, and
    // another agent writes it. A load round keeps verification behind an older
    // load to the slow range, whose flag the agent writes after the line in the
    // message-passing shape. In the load-load shape an older load of the same
    // doubleword is held back until the write and fetches the new line.
    function void build_order_evict();
      bsk_program source = core.source;
      bsk_atomic_gen atomics = source.atomics;
      logic [63:0] value = ModeReset;
      bsk_mode_write write;
      string set = "fill";
      string kinds[$];
      int rounds = 8;
      if (atomics == null) begin
        tb_fail("the eviction ordering test runs without the atomics model");
        return;
      end
      void'($value$plusargs("order_set=%s", set));
      void'($value$plusargs("order_rounds=%d", rounds));
      case (set)
        "fill": kinds = '{"fill_dirty", "fill_clean", "fill_miss"};
        "flush": kinds = '{"flush_dirty", "flush_clean", "flush_miss"};
        "snoop": kinds = '{"wb_snoop"};
        "resv": kinds = '{"resv_fill", "resv_flush"};
        "fwd": kinds = '{"fill_fwd"};
        default: tb_fail({"unknown eviction ordering set ", set});
      endcase
      if (rounds > OrderRoundsMax) tb_fail($sformatf("at most %0d ordering rounds", OrderRoundsMax));

      // Train the predictor on the store and load PCs of the forwarding rounds.
      // A load there is re-executed by the eviction's event, which does not
      // train, so two pairs behind slow loads, with no eviction, teach it first.
      if (set == "fwd") begin
        for (int pair = 0; pair < 2; pair++) begin
          logic [63:0] va = OrderBase + 64'(64 * (2 + pair));
          atomics.add_plain(0, 3, OrderSlowBase + 64'(4096 + 64 * (2 * pair + 2)), 0);
          atomics.add_plain(1, 3, va, 0);
          atomics.queue[atomics.queue.size()-1].pc = OrderStorePc;
          atomics.add_plain(0, 3, va, 0);
          atomics.queue[atomics.queue.size()-1].pc = OrderLoadPc;
        end
        atomics.commit_queue();
      end

      for (int index = 0; index < rounds; index++) begin
        bsk_order_round round = new();
        int gate = 3 * index;
        int way = (3 * index + 2) % 8;
        logic [63:0] line = OrderBase + 64'(64 * (8 + 4 * index));
        bit flush;
        int others;
        round.kind = kinds[index % kinds.size()];
        round.resv = round.kind == "resv_fill" || round.kind == "resv_flush";
        round.corr = !round.resv && (index / kinds.size()) % 2 == 1;
        round.miss = round.kind == "fill_miss" || round.kind == "flush_miss";
        round.fwd = round.kind == "fill_fwd";
        round.dirty = !round.miss && round.kind != "fill_clean" && round.kind != "flush_clean";
        round.line = line[47:0];
        round.va = line + 64'(8 * (index % 6));
        round.gate = gate;
        flush = round.kind == "flush_dirty" || round.kind == "flush_clean" ||
            round.kind == "flush_miss" || round.kind == "resv_flush";
        checked_sets.push_back(line[47:0]);

        // Enable every way again after a flush round, so that the warm-up of a
        // fill round fits the set and leaves its line dirty
        if (!flush && value[`BSK_MODE_WAY_EN] != 8'hFF) begin
          value[`BSK_MODE_WAY_EN] = 8'hFF;
          write = add_write(source.ops.size(), value);
          write.poll = 1;
          write.condition = "every way enabled for an ordering set";
        end

        // Bring the line in, into one known way for a flush round
        if (flush) begin
          value[`BSK_MODE_WAY_EN] = 8'd1 << way;
          write = add_write(source.ops.size(), value);
          write.poll = 1;
          write.condition = "one way left for an ordering line";
        end

        // Fill the set. A miss round leaves the line out, so that the younger
        // load reads it from its own fill.
        if (!flush) others = round.miss ? 8 : 7;
        else others = round.miss ? 1 : 0;
        if (!round.miss) atomics.add_plain(round.dirty, 3, line + 64'h38, gate);
        for (int k = 1; k <= others; k++)
        atomics.add_plain(round.dirty, 3, line + 64'(4096 * k + 8 * (k % 8)), gate);
        atomics.commit_queue();
        round.warm_last = source.ops.size() - 1;

        // Hold dispatch until the warm-up stores have completed and 300 cycles
        // more, so that no uncommitted load or store of the warm-up is left on
        // the set when the round's own loads read the line. A forwarding round
        // writes the mode unchanged, to keep what the predictor has learnt.
        value[`BSK_MODE_PRED_FLUSH] = !round.fwd;
        write = add_write(source.ops.size(), value);
        write.quiet = 1;
        write.condition = "ordering warm-up settles";
        value[`BSK_MODE_PRED_FLUSH] = 1'b0;

        // LR, eviction or flush, then a load that fetches the line again and the SC
        if (round.resv) begin
          round.lr_prog = source.ops.size();
          atomics.add(atomics.atomic_op(`BSK_OP_LR, 3, round.va), gate + 1);
          atomics.commit_queue();
          if (flush) begin
            value[`BSK_MODE_WAY_EN] = ~(8'd1 << way);
            write = add_write(source.ops.size(), value);
            write.condition = "reserved line flushed after its LR";
          end else begin
            for (int k = 9; k < 9 + OrderFills; k++)
            atomics.add_plain(0, 3, line + 64'(4096 * k + 8 * (k % 8)), gate + 2);
          end
          atomics.add_plain(0, 3, round.va, gate + 3);
          atomics.add(atomics.atomic_op(`BSK_OP_SC, 3, round.va), gate + 3);
          atomics.add_plain(0, 3, round.va, gate + 3);
          round.sc_prog = source.ops.size() + atomics.queue.size() - 2;
          atomics.commit_queue();
          sc_fail_expected.push_back(1);
          order_rounds.push_back(round);
          continue;
        end

        // Older slow load, then the flag, the held older load and the younger load.
        // A forwarding round puts a store to the younger load's doubleword first,
        // behind a slow load that keeps it from completing, with fixed PCs, so
        // that the predictor learns the pair.
        if (round.fwd) begin
          atomics.add_plain(0, 3, OrderSlowBase + 64'(64 * (2 * index + 1)), gate + 1);
          atomics.commit_queue();
          round.store_prog = source.ops.size();
          atomics.add_plain(1, 3, round.va, gate + 1);
          atomics.queue[atomics.queue.size()-1].pc = OrderStorePc;
          round.store_value = atomics.queue[atomics.queue.size()-1].data;
          atomics.commit_queue();
        end
        round.flag_va = OrderSlowBase + 64'(4096 * (flush || round.fwd ? 9 : 2) + 64 * (2 * index + 1));
        if (flush) begin
          atomics.add_plain(0, 3, OrderSlowBase + 64'(64 * (2 * index + 1)), gate + 1);
          atomics.commit_queue();
          value[`BSK_MODE_WAY_EN] = ~(8'd1 << way);
          write = add_write(source.ops.size(), value);
          write.condition = "ordering line flushed under an older load";
        end
        round.flag_prog = source.ops.size();
        atomics.add_plain(0, 3, round.flag_va, gate + 1);
        if (round.corr) begin
          round.older_prog = round.flag_prog + 1;
          atomics.add_plain(0, 3, round.va, gate + 3);
        end
        round.load_prog = round.flag_prog + 1 + int'(round.corr);
        atomics.add_plain(0, 3, round.va, gate + 1);
        if (round.fwd) atomics.queue[atomics.queue.size()-1].pc = OrderLoadPc;
        if (!flush) begin
          for (int k = 9; k < 9 + OrderFills; k++)
          atomics.add_plain(0, 3, line + 64'(4096 * k + 8 * (k % 8)), gate + 2);
        end
        atomics.commit_queue();
        order_rounds.push_back(round);
      end
      value[`BSK_MODE_WAY_EN] = 8'hFF;
      write = add_write(source.ops.size(), value);
      write.poll = 1;
    endfunction

    // A second write follows a way disable while its walk runs. In even rounds it
    // enables the way again, in odd rounds it disables one more way.
    function void build_way_overlap();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      for (int round = 0; round < 4; round++) begin
        bsk_mode_write write;
        bsk_mode_write second;
        int way = (5 * round + 2) % 8;
        bit reenable = round % 2 == 0;
        logic [47:0] sets[4];

        // Use the last sets of the walk, so that a re-enable lands before it gets there
        for (int i = 0; i < 4; i++) begin
          int set = 63 - 4 * round - i;
          sets[i] = 48'h8060_0000 + 48'(64 * set);
        end
        foreach (sets[i]) checked_sets.push_back(sets[i]);
        for (int line = 0; line < 8; line++) begin
          foreach (sets[i]) source.add_op(1, 3, {16'd0, sets[i]} + 64'(4096 * line + 8 * round));
        end

        // Let the stores drain so that every way of the sets holds a dirty line
        value[`BSK_MODE_PRED_FLUSH] = 1'b1;
        write = add_write(source.ops.size(), value);
        write.quiet = 1;
        write.condition = "dirty sets settle";
        value[`BSK_MODE_PRED_FLUSH] = 1'b0;
        source.add_op(0, 3, fresh_line());

        value[`BSK_MODE_WAY_EN] = ~(8'd1 << way);
        write = add_write(source.ops.size(), value);
        write.condition = "walk starts";
        second = new();
        second.prog = write.prog;
        second.parent = write;
        second.under_flush = 1;
        second.quiet = 1;
        if (reenable) begin
          value[`BSK_MODE_WAY_EN] = 8'hFF;
          second.condition = "way enabled again under the walk";
          foreach (sets[i]) second.keep_sets.push_back(sets[i]);
        end else begin
          value[`BSK_MODE_WAY_EN] = ~((8'd1 << way) | (8'd1 << ((way + 3) % 8)));
          second.condition = "another way disabled during the walk";
          foreach (sets[i]) second.check_sets.push_back(sets[i]);
        end
        second.value   = value;
        write.follower = second;
        order.push_back(second);
        for (int i = 0; i < 4; i++) source.add_op(0, 3, fresh_line());
        if (!reenable) begin
          value[`BSK_MODE_WAY_EN] = 8'hFF;
          write = add_write(source.ops.size(), value);
          write.poll = 1;
          for (int i = 0; i < 2; i++) source.add_op(0, 3, fresh_line());
        end
      end
    endfunction

    // Loads of untouched lines under SSBD behind stores that wait for their lines
    function void build_ssbd_miss();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      bsk_mode_write write;
      value[`BSK_MODE_SSBD] = 1'b1;
      void'(add_write(0, value));
      add_random(10);
      for (int round = 0; round < 10; round++) begin
        for (int i = 0; i < 8; i++) source.add_op(1, 3, fresh_line() + 64'(8 * i));
        for (int i = 0; i < 4; i++) begin
          logic [63:0] line = fresh_line();
          probe_lines[longint'(line)] = 1;
          source.add_op(0, 3, line + 64'(8 * i));
        end
        add_random(8);
      end
      value[`BSK_MODE_SSBD] = 1'b0;
      write = add_write(source.ops.size(), value);
      write.condition = "SSBD off";
      add_random(20);
    endfunction

    // Cap lowered while every MSHR is busy with younger misses. A gated store
    // keeps the commit point in front of the write until the misses are out.
    function void build_mshr_cap();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      int caps[4] = '{$urandom_range(8, 2), 1, $urandom_range(16, 4), $urandom_range(31, 17)};
      foreach (caps[round]) begin
        bsk_mode_write write;
        source.add_op(1, 3, fresh_line());
        source.ops[source.ops.size()-1].gate = round + 1;
        value[`BSK_MODE_MSHR_CAP] = 6'(caps[round]);
        write = add_write(source.ops.size(), value);
        write.condition = "every MSHR busy";
        write.gate = round + 1;
        for (int i = 0; i < 48; i++) source.add_op(0, 3, fresh_line() + 64'(8 * i[2:0]));
        for (int i = 0; i < 8; i++) source.add_op(1, 3, fresh_line());
        value[`BSK_MODE_MSHR_CAP] = round[0] ? 6'd32 : 6'd0;
        write = add_write(source.ops.size(), value);
        write.poll = 1;
      end
      add_random(20);
    endfunction

    // Every kind with a full store buffer, with an outstanding miss, and polled
    function void build_latency();
      bsk_program source = core.source;
      logic [63:0] value = ModeReset;
      string kinds[8] = '{
          "ssbd",
          "pred_off",
          "pred_flush",
          "dsc_off",
          "ssbf_size",
          "ssbf_hash",
          "way_disable",
          "mshr_cap"
      };
      add_random(30);
      foreach (kinds[k]) begin
        for (int condition = 0; condition < 3; condition++) begin
          bsk_mode_write write;
          case (condition)
            0: for (int i = 0; i < 12; i++) source.add_op(1, 3, fresh_line());
            1: source.add_op(0, 3, fresh_line());
            default: add_random(6);
          endcase
          value = toggle(value, kinds[k]);
          write = add_write(source.ops.size(), value);
          case (condition)
            0: write.condition = "full SB";
            1: begin
              write.condition = "outstanding miss";
              for (int i = 0; i < 4; i++) source.add_op(0, 3, fresh_line());
            end
            default: begin
              write.condition = "polling loop";
              write.poll = 1;
            end
          endcase
          add_random(20);
        end
      end
    endfunction

    // Sample phase, before the core model takes the same cycle

    // Silent values still owed, or the core dispatching again behind the write
    function bit in_replay(bsk_mode_write write);
      return core.rpl_expect.size() != 0 || core.next_prog < write.prog;
    endfunction

    // Store-buffer lines that the committed, incomplete stores need at least. Only
    // stores next to each other in SSN order coalesce, and a store across a line
    // boundary takes two entries.
    function int line_runs();
      int runs = 0;
      bit have = 0;
      logic [47:0] last_line = 0;
      foreach (pending_ssn[i]) begin
        if (pending_first[i] == '1) continue;
        if (!have || pending_first[i] != last_line) runs++;
        if (pending_last[i] != pending_first[i]) runs++;
        last_line = pending_last[i];
        have = 1;
      end
      return runs;
    endfunction

    function void note_pending(ssn_t ssn);
      logic [47:0] first = '1;
      logic [47:0] last = '1;
      foreach (core.window[i]) begin
        bsk_tb_op op = core.window[i];
        if (!op.is_store() || op.wrong_path || op.silent || op.ssn != ssn) continue;
        first = {op.byte_pa[0][47:6], 6'd0};
        last  = {op.byte_pa[(1<<op.size)-1][47:6], 6'd0};
        break;
      end
      pending_ssn.push_back(ssn);
      pending_first.push_back(first);
      pending_last.push_back(last);
    endfunction

    // Follow ssn_verify and ssn_complete. A jump larger than any commit group
    // resynchronizes the list instead of walking the SSN space.
    function void follow_pending();
      ssn_t verify = vif.m_cmt_ssn_verify;
      if (!pending_started || ssn_t'(verify - pending_verify) > ssn_t'(64)) begin
        pending_started = 1;
        pending_verify  = verify;
        pending_ssn.delete();
        pending_first.delete();
        pending_last.delete();
      end
      while (pending_verify != verify) begin
        pending_verify = pending_verify + 1;
        note_pending(pending_verify);
      end
      while (pending_ssn.size() != 0 && ssn_not_after(
          pending_ssn[0], vif.m_cmt_ssn_complete
      )) begin
        void'(pending_ssn.pop_front());
        void'(pending_first.pop_front());
        void'(pending_last.pop_front());
      end
    endfunction

    // SCs commit in program order, so each new outcome belongs to the oldest
    // expectation
    function void judge_sc(bit failed);
      bit expect_fail;
      if (sc_fail_expected.size() == 0) return;
      expect_fail = sc_fail_expected.pop_front();
      if (failed == expect_fail) begin
        sc_failed_as_expected += longint'(failed);
        sc_succeeded_as_expected += longint'(!failed);
        return;
      end
      late_error($sformatf(
                 "SC %s in cycle %0d, expected it to %s",
                 failed ? "failed" : "succeeded",
                 core.cycle,
                 expect_fail ? "fail after its line's way was flushed" :
                           "succeed with its reservation kept"
                 ));
    endfunction

    function void follow_sc();
      if (core.atomics == null) return;
      while (sc_fail_seen < core.atomics.reservation.sc_fail) begin
        sc_fail_seen++;
        judge_sc(1);
      end
      while (sc_success_seen < core.atomics.reservation.sc_success) begin
        sc_success_seen++;
        judge_sc(0);
      end
    endfunction

    // Ask for the rollback that makes a write land during replay
    function void before_drive();
      if (replay_rollback_now && !core.rollback_next) begin
        core.rollback_next = 1;
        core.rollback_next_id = replay_rollback_id;
        replay_rollback_now = 0;
      end
    endfunction

    function bsk_ckpt ckpt_at(int prog);
      foreach (core.ckpts[i]) begin
        if (core.ckpts[i].mark_prog == prog && !core.ckpts[i].wrong_path) return core.ckpts[i];
      end
      return null;
    endfunction

    // The oldest live checkpoint before a program point, for a rollback behind it
    function bit replay_target(int prog, output logic [3:0] id);
      id = 0;
      foreach (core.ckpts[i]) begin
        if (core.ckpts[i].wrong_path || core.ckpts[i].mark_prog < 0) continue;
        if (core.ckpts[i].mark_prog < prog - 4) begin
          id = core.ckpts[i].id;
          return 1;
        end
      end
      return 0;
    endfunction

    // Every operation ahead of the burst has been dispatched and has committed
    function bit burst_due(bsk_mode_write write);
      if (core.next_prog <= write.burst_prog) return 0;
      foreach (core.window[i]) begin
        bsk_tb_op op = core.window[i];
        if (op.wrong_path || op.committed) continue;
        return op.prog >= write.burst_prog;
      end
      return 1;
    endfunction

    function void try_send();
      bsk_mode_write write;
      bsk_ckpt ckpt;
      bit due;
      if (next_write >= order.size()) return;
      write = order[next_write];

      // A follower goes right behind its first write, or once that change is done
      if (write.parent != null) begin
        if (write.access == null && (write.under_flush ? busy == null && write.parent.complete_at >= 0
                                         : busy == write.parent)) begin
          core.csr_write(`BSK_CSR_MODE, write.value);
          write.access = core.csr_queue[$];
        end
        return;
      end
      if (busy != null || flushing.size() != 0) return;

      // Open the gate in front of the write once every MSHR is busy
      // A store burst goes once everything before it has committed instead.
      if (write.gate > core.gate_open) begin
        if (write.gate_armed < 0) write.gate_armed = core.cycle;
        if (write.burst) due = burst_due(write);
        else due = lines_open >= `BSK_MSHR_N || core.cycle - write.gate_armed > 1500;
        if (due) core.gate_open = write.gate;
        if (due && write.burst)
          $display(
              "[modes] cycle %0d: store burst at prog %0d released after %0d cycles of waiting",
              core.cycle,
              write.burst_prog,
              core.cycle - write.gate_armed
          );
        return;
      end
      if (write.access != null) return;
      if (core.rbq_open || vif.m_rbq_valid || core.rollback_now) return;

      // Rule 1: every older memory operation has committed
      if (!write.marked) begin
        ckpt = ckpt_at(write.prog);
        if (ckpt == null) return;
        if (core.lq_commit != ckpt.mark_lq || core.ssn_verify != ckpt.mark_ssn) return;
        write.marked   = 1;
        write.mark_lq  = ckpt.mark_lq;
        write.mark_ssn = ckpt.mark_ssn;
      end
      if (core.lq_commit != write.mark_lq || core.ssn_verify != write.mark_ssn) return;

      // Roll back behind the write first when it must land during replay
      if (write.replay && !write.replay_asked) begin
        logic [3:0] id;
        write.replay_asked = 1;
        if (replay_target(write.prog, id)) begin
          replay_rollback_now = 1;
          replay_rollback_id = id;
          write.replay_rollback_at = core.cycle;
          return;
        end
      end
      if (write.replay_rollback_at >= 0 && core.last_rollback < write.replay_rollback_at) return;

      core.csr_write(`BSK_CSR_MODE, write.value);
      write.access = core.csr_queue[$];
    endfunction

    function void poll();
      if (mode_check && mode_read == null) begin
        core.csr_read(`BSK_CSR_MODE);
        mode_read  = core.csr_queue[$];
        mode_check = 0;
      end
      if (poll_read != null || (busy == null && flushing.size() == 0)) return;
      core.csr_read(`BSK_CSR_STATUS);
      poll_read   = core.csr_queue[$];
      poll_accept = -1;
    endfunction

    function void take_arrival(bsk_mode_write write);
      logic [7:0] disabled;
      logic [7:0] reenabled;
      int full_walks;
      string notes = "";
      if (write.parent != null && !write.under_flush) take_twin(write);
      if (write.under_flush) begin
        write.wait_flush = flushing.size() != 0;
        write.under_walk = flush_busy_seen;
        arrivals_under_flush += longint'(write.wait_flush);
        arrivals_under_walk += longint'(write.under_walk);

        // CHANGE_BUSY is clear, so the write must be taken in the cycle it is shown
        if (core.cycle != write.present_at)
          late_error($sformatf(
                     "mode write shown in cycle %0d under FLUSH_BUSY accepted only in cycle %0d",
                     write.present_at,
                     core.cycle
                     ));
      end
      write.sent = 1;
      write.arrival = core.cycle;
      write.commit_lq_at_arrival = vif.m_cmt_lq_ptr;
      write.verify_at_arrival = vif.m_cmt_ssn_verify;
      write.drain_ssn = vif.m_cmt_ssn_verify;
      write.old_active = requested;
      write.new_active = active_of(write.value);
      write.name = change_name(requested, write.value);
      write.flush_expected = (write.old_active[`BSK_MODE_WAY_EN] & ~write.new_active[`BSK_MODE_WAY_EN]) != 0;
      write.in_replay = in_replay(write);
      write.stores_pending = int'(ssn_t'(vif.m_cmt_ssn_verify - vif.m_cmt_ssn_complete));
      write.line_runs = line_runs();
      requested = write.new_active;

      // A way enabled again under its walk may stop short of its 64 requests
      disabled = write.old_active[`BSK_MODE_WAY_EN] & ~write.new_active[`BSK_MODE_WAY_EN];
      reenabled = walk_ways & write.new_active[`BSK_MODE_WAY_EN];
      flush_requests += longint'(FlushSets * ways_of(disabled));
      full_walks = ways_of(disabled) - ways_of(reenabled);
      flush_requests_low += longint'(FlushSets * full_walks);
      walk_ways = (walk_ways & ~reenabled) | disabled;
      if (write.ssbf_changed()) ssbf_changes_arrived++;
      arrivals_in_replay += longint'(write.in_replay);
      if (write.in_replay) begin
        if (!replay_kinds.exists(write.name)) replay_kinds[write.name] = 0;
        replay_kinds[write.name]++;
      end
      arrivals_sb_full += longint'(write.line_runs >= `BSK_SB_N);
      arrivals_replay_full += longint'(write.in_replay && write.line_runs >= `BSK_SB_N);
      arrivals_miss += longint'(lines_open > 0);
      arrivals_poll += longint'(write.poll);
      if (write.name == "mshr_cap" && lines_open > most_open_at_cap) most_open_at_cap = lines_open;
      busy = write;
      arrived.push_back(write);
      next_write++;
      if (write.in_replay) notes = {notes, ", during replay"};
      if (write.under_walk) notes = {notes, ", under FLUSH_BUSY"};
      if (disabled != 0 || reenabled != 0)
        notes = {
          notes, $sformatf(", %0d to %0d flush requests", flush_requests_low, flush_requests)
        };
      $display(
          "[modes] cycle %0d: mode write %h (%s, %s) at prog %0d, %0d stores in %0d line runs to drain, %0d line requests open%s",
          core.cycle, write.value, write.name, write.condition, write.prog, write.stores_pending,
          write.line_runs, lines_open, notes);
    endfunction

    function void complete(bsk_mode_write write, longint cycle);
      write.complete_at = cycle;
      mode_check = 1;
      active = write.new_active;
      active_since = cycle;
      changes_done++;
      if (write.ssbf_changed()) ssbf_changes_done++;
      $display("[modes] cycle %0d: mode change %s done after %0d cycles", core.cycle, write.name,
               cycle - write.arrival);
    endfunction

    // A second write sent right behind the first is held off while the first is busy,
    // for at most two cycles, and its acceptance shows the first complete
    function void take_twin(bsk_mode_write write);
      bsk_mode_write first = write.parent;
      twins++;
      if (core.cycle < first.arrival + longint'(CompleteCycles))
        tb_fail($sformatf(
                "mode write accepted in cycle %0d during the change of cycle %0d",
                core.cycle,
                first.arrival
                ));
      if (core.cycle - write.present_at > 2)
        tb_fail($sformatf(
                "mode write presented in cycle %0d accepted only in cycle %0d",
                write.present_at,
                core.cycle
                ));
      if (first.complete_at < 0) complete(first, core.cycle);
      busy = null;
    endfunction

    // Every walk that is still running ends when FLUSH_BUSY falls
    function void end_flushes(longint accepted);
      foreach (flushing[i]) begin
        bsk_mode_write write = flushing[i];
        write.flush_done  = accepted;
        write.quiet_until = accepted + longint'(FlushQuiet);
        if (!write.flush_expected) continue;
        flushes++;
        if (accepted - write.arrival > flush_worst) flush_worst = accepted - write.arrival;
        $display("[modes] cycle %0d: way flush done %0d cycles after the write", core.cycle,
                 accepted - write.arrival);
      end
      flushing.delete();
      walk_ways = 0;
    endfunction

    // A status read shows the change done or still busy
    function void take_status(logic [63:0] status, longint accepted, lqp_t commit_lq, ssn_t verify);
      bsk_mode_write write = busy;
      if (status[31:22] != 0 || status[63:35] != 0)
        tb_fail($sformatf("status %h has bits set that read 0", status));
      flush_busy_seen = status[StatusFlushBusy];
      if (!status[StatusFlushBusy]) end_flushes(accepted);
      if (write == null) return;
      if (write.flush_expected && write.flush_done < 0 && accepted <= write.arrival + 2 &&
          !status[StatusFlushBusy])
        late_error($sformatf(
                   "FLUSH_BUSY clear in cycle %0d after a way disable accepted in cycle %0d",
                   accepted,
                   write.arrival
                   ));
      if (write.complete_at < 0) begin
        bit done = status[21:0] == write.new_active && !status[StatusChangeBusy];

        // The change completes exactly three cycles after the write is accepted
        if (done && accepted < write.arrival + longint'(CompleteCycles))
          tb_fail($sformatf(
                  "mode change accepted in cycle %0d shows done in cycle %0d, status %h",
                  write.arrival,
                  accepted,
                  status
                  ));
        if (!done && accepted >= write.arrival + longint'(CompleteCycles))
          tb_fail($sformatf(
                  "mode change accepted in cycle %0d not done in cycle %0d, status %h, expected %h",
                  write.arrival,
                  accepted,
                  status,
                  write.new_active
                  ));
        if (!done && !status[StatusChangeBusy])
          tb_fail($sformatf(
                  "CHANGE_BUSY clear in cycle %0d during the change of cycle %0d",
                  accepted,
                  write.arrival
                  ));
        if (!done) begin
          // Verification holds until the change is in force
          if (commit_lq != write.commit_lq_at_arrival || verify != write.verify_at_arrival)
            tb_fail($sformatf(
                    "commit moved to lq %h ssn %h while the mode change of cycle %0d was busy",
                    commit_lq,
                    verify,
                    write.arrival
                    ));
          if (accepted - write.arrival > 100000)
            tb_fail($sformatf("mode change of cycle %0d never completed", write.arrival));
          return;
        end
        complete(write, accepted);
      end

      // Hand a running walk over to the flush list, so that the next write can go
      if (write.flush_expected || write.wait_flush) begin
        if (write.flush_done < 0) begin
          flushing.push_back(write);
          if (!status[StatusFlushBusy]) end_flushes(accepted);
        end
      end else if (status[StatusFlushBusy] && flushing.size() == 0) begin
        tb_fail($sformatf(
                "FLUSH_BUSY set after a mode write that disabled no way, status %h", status));
      end
      busy = null;
    endfunction

    // Latency of each change against the drain time at its arrival plus 64
    function void judge();
      foreach (arrived[i]) begin
        bsk_mode_write write = arrived[i];
        longint latency;
        longint bound;
        if (write.judged || write.complete_at < 0 || write.drain_done < 0) continue;
        write.judged = 1;
        latency = write.complete_at - write.arrival;
        bound = (write.drain_done - write.arrival) + longint'(ChangeSlack);
        if (!stats.exists(write.name)) stats[write.name] = new();
        stats[write.name].count++;
        if (latency > stats[write.name].worst) begin
          stats[write.name].worst = latency;
          stats[write.name].worst_bound = bound;
        end
        if (bound - latency < stats[write.name].worst_margin || stats[write.name].count == 1)
          stats[write.name].worst_margin = bound - latency;
        if (latency > bound) begin
          stats[write.name].misses++;
          $display("[modes] mode change %s of cycle %0d took %0d cycles, bound %0d", write.name,
                   write.arrival, latency, bound);
        end
      end
    endfunction

    function void sample ();
      if (core.in_reset) return;

      // Transfers on the CSR port
      if (core.csr_busy && next_write < order.size() && core.csr_now == order[next_write].access &&
          order[next_write].present_at < 0)
        order[next_write].present_at = core.cycle;
      if (core.csr_busy && vif.s_csr_ready) begin
        if (next_write < order.size() && core.csr_now == order[next_write].access)
          take_arrival(order[next_write]);
        if (poll_read != null && core.csr_now == poll_read) begin
          poll_accept = core.cycle;
          poll_commit_lq = vif.m_cmt_lq_ptr;
          poll_verify = vif.m_cmt_ssn_verify;
        end
      end
      if (core.csr_wait_resp && vif.s_csr_rvalid && poll_read != null &&
          core.csr_resp == poll_read) begin
        bsk_csr_access read = poll_read;
        poll_read = null;
        if (busy != null || flushing.size() != 0)
          take_status(vif.s_csr_rdata, poll_accept, poll_commit_lq, poll_verify);
      end
      if (core.csr_wait_resp && vif.s_csr_rvalid && mode_read != null &&
          core.csr_resp == mode_read) begin
        mode_read = null;
        if (vif.s_csr_rdata != 64'(requested))
          tb_fail($sformatf("mode reads %h, expected %h", vif.s_csr_rdata, 64'(requested)));
      end

      follow_pending();
      follow_sc();

      // Drain time of every arrived write
      foreach (arrived[i]) begin
        if (arrived[i].drain_done < 0 && ssn_not_after(
                arrived[i].drain_ssn, vif.m_cmt_ssn_complete
            ))
          arrived[i].drain_done = core.cycle;
      end
      judge();

      try_send();
      poll();

      // With DSC off the last checkpoint needs a successor before its stores complete
      if (active[`BSK_MODE_DSC_OFF] && core.program_done() && core.ckpts.size() == 1 &&
          core.ssn_complete != core.ssn_verify && !core.marker_request)
        core.marker_request = 1;
    endfunction

    function bit idle();
      if (busy != null || poll_read != null || mode_read != null || mode_check) return 0;
      if (flushing.size() != 0) return 0;
      if (next_write < order.size()) return 0;
      foreach (arrived[i]) if (!arrived[i].judged) return 0;
      return 1;
    endfunction

    function void report();
      string names[$];
      foreach (stats[name]) names.push_back(name);
      foreach (names[i]) begin
        bsk_mode_stat stat = stats[names[i]];
        $display("MEASURE: mode change %s: %0d cycles, bound %0d (%0d changes, %0d over bound)",
                 names[i], stat.worst, stat.worst_bound, stat.count, stat.misses);
      end
      $display(
          "[modes] covers: %0d changes, %0d during replay, %0d with 8 or more store lines to drain, %0d with a line request open, %0d polled, %0d right behind another, %0d way flushes (longest %0d cycles)",
          changes_done, arrivals_in_replay, arrivals_sb_full, arrivals_miss, arrivals_poll, twins,
          flushes, flush_worst);
      $display(
          "[modes] covers: %0d during replay with 8 or more store lines to drain, %0d writes after a change with a walk pending, %0d of them under FLUSH_BUSY, %0d SCs failed after a way flush, %0d kept their reservation",
          arrivals_replay_full, arrivals_under_flush, arrivals_under_walk, sc_failed_as_expected,
          sc_succeeded_as_expected);
      if (test == "mode_replay") begin
        string line = "[modes] covers: changes during replay by kind:";
        for (int k = 0; k < ReplayKindCount; k++)
        line = {
          line,
          $sformatf(
              " %s %0d",
              replay_kind(
                  k
              ),
              replay_kinds.exists(
                  replay_kind(k)
              ) ? replay_kinds[replay_kind(
                  k
              )] : 0
          )
        };
        $display("%s", line);
      end
    endfunction

    // A rule broken in a way that leaves the rest of the test meaningful is
    // reported at once and fails the test at the end
    function void late_error(string msg);
      $display("[modes] error: %s", msg);
      if (late_errors.size() < 20) late_errors.push_back(msg);
    endfunction

    // Fail on a missed bound or a case the test never reached
    function void verdict();
      bit failed = 0;
      if (late_errors.size() != 0)
        tb_fail($sformatf("%0d mode errors, first: %s", late_errors.size(), late_errors[0]));
      foreach (stats[name]) if (stats[name].misses != 0) failed = 1;
      if (order.size() != int'(changes_done))
        tb_fail($sformatf("%0d mode writes planned, %0d completed", order.size(), changes_done));

      // Each directed test must reach its own case
      case (test)
        "ssbf_resize_replay", "way_disable_replay":
        if (arrivals_replay_full == 0)
          tb_fail("no mode write arrived during replay with a full store buffer");
        "mshr_cap":
        if (most_open_at_cap < `BSK_MSHR_N)
          tb_fail(
              $sformatf(
              "at most %0d line requests open when a cap arrived, not every MSHR", most_open_at_cap
              ));
        "mode_latency":
        if (arrivals_sb_full == 0 || arrivals_miss == 0 || arrivals_poll == 0)
          tb_fail("mode latency test missed a full store buffer, a miss or a polling loop");
        "mode_replay":
        for (int k = 0; k < ReplayKindCount; k++)
        if (!replay_kinds.exists(replay_kind(k)))
          tb_fail($sformatf("no %s change arrived during replay", replay_kind(k)));
        "way_dirty": if (flushes == 0) tb_fail("no way flush ran");
        "way_overlap":
        if (arrivals_under_walk < 4)
          tb_fail($sformatf("only %0d of 4 writes arrived under FLUSH_BUSY", arrivals_under_walk));
        "way_resv":
        if (sc_fail_expected.size() != 0 || sc_failed_as_expected + sc_succeeded_as_expected == 0)
          tb_fail($sformatf("%0d planned SCs never committed", sc_fail_expected.size()));
        default: ;
      endcase
      if (failed) tb_fail("a mode change took longer than the drain time at its arrival plus 64");
    endfunction
  endclass

endpackage
