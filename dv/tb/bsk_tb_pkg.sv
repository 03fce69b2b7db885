// Top testbench common types

`include "bsk_defines.vh"

// Lint follows neither class members nor virtual-interface signals across
// packages, so it reports them as unused or undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// Several classes share one package file
/* verilator lint_off DECLFILENAME */

package bsk_tb_pkg;

  localparam int SsnW = `BSK_SSN_W;
  localparam int LqpW = `BSK_LQ_PTR_W;
  localparam int CkptN = `BSK_CKPT_N;

  typedef logic [SsnW-1:0] ssn_t;
  typedef logic [LqpW-1:0] lqp_t;

  // Operation life in the core model
  typedef enum int {
    OP_WAIT_PRED,
    OP_READY,
    OP_ISSUED,
    OP_WAIT_WAKE,
    OP_DEFERRED,
    OP_DONE
  } op_state_e;

  // Modulo order of sequence numbers
  function automatic bit ssn_before(ssn_t a, ssn_t b);
    ssn_t distance = b - a;
    return distance != 0 && distance < (ssn_t'(1) << (SsnW - 1));
  endfunction

  function automatic bit ssn_not_after(ssn_t a, ssn_t b);
    return a == b || ssn_before(a, b);
  endfunction

  function automatic bit lqp_before(lqp_t a, lqp_t b);
    lqp_t distance = b - a;
    return distance != 0 && distance < (lqp_t'(1) << (LqpW - 1));
  endfunction

  // Stop the test on a check failure
  function automatic void tb_fail(string msg);
    $display("ERROR: %s", msg);
    $fatal(1, "TEST FAILED");
  endfunction

  // Test knobs, drawn once per test
  class bsk_tb_knobs;
    string name = "smoke";
    int ops = 200;
    int seed = 1;
    int max_cycles = 200000;

    rand int unsigned store_pct;
    rand int unsigned misalign_pct;
    rand int unsigned cross_page_pct;
    rand int unsigned pool_lines;
    rand int unsigned hot_pct;
    rand int unsigned ckpt_pct;
    rand int unsigned rollback_permille;
    rand int unsigned wrong_path_permille;
    rand int unsigned issue_delay_max;
    rand int unsigned issue_hold_pct;
    rand int unsigned hzn_lag_max;
    rand int unsigned retire_pct;

    bit directed = 0;
    int unsigned store_delay = 0;
    int unsigned replay_rollback_pct = 0;
    int unsigned double_rollback_pct = 10;
    bit stream = 0;
    bit random_lines = 0;
    bit reset_mid = 0;
    bit csr_poll = 1;
    bit [47:0] region_base = 48'h8000_0000;
    int unsigned region_lines = 256;

    // Share of accesses crowded into the first pool_sets sets, crowd_lines
    // lines 4 KiB apart in each
    int unsigned pool_sets = 0;
    int unsigned crowd_lines = 16;
    int unsigned crowd_pct = 0;

    // Resets under cluster traffic, and LR/SC pairs drawn as loops
    int unsigned resets = 0;
    bit lrsc_loops = 1;

    // Translation, ordering and error knobs
    bit [3:0] vm_mode = 0;
    int unsigned ctx_switch_permille = 0;
    int unsigned fault_pct = 0;
    int unsigned fence_pct = 0;
    int unsigned unc_pct = 0;
    int unsigned err_load_pct = 0;
    int unsigned err_store_pct = 0;
    bit [47:0] err_base = 48'h0000_9000_0000;
    bit check_mshr_wake = 0;
    bit quiet_on_request = 0;
    bit check_wbb = 0;
    int unsigned agent_permille = 0;

    // Atomics, uncached loads and SFENCE.VMA
    int unsigned amo_pct = 0;
    int unsigned lrsc_pct = 0;
    int unsigned unc_load_pct = 0;
    int unsigned sfence_pct = 0;
    int unsigned atomic_fault_pct = 0;
    int unsigned vm_phase_permille = 0;
    int unsigned perf_rollback_pct = 0;
    bit irq_rollbacks = 0;
    int unsigned contend_gap = 0;

    // Woken loads wait this many cycles before they issue again
    int unsigned wake_hold = 0;

    // Miss stream of loads alone, one new line each
    bit miss_loads_only = 0;

    // Hold the stores of each replay-landing round until they can commit at once
    bit replay_burst = 0;

    // Operations between bursts that fill one checkpoint, none when 0
    int unsigned ckpt_fill = 0;

    // Loads in each group of the translation-fault progress test
    int unsigned fault_group = 3;

    // Starvation probes
    // way_en is written into WAY_EN before the first operation when it is not
    // zero. The set stream loads from set_lines lines of one set, and the
    // buffer stream stores to a new line every store_gap operations.
    bit [7:0] way_en = 0;
    int unsigned set_lines = 64;
    int unsigned store_gap = 8;
    int watch_prog = -1;

    constraint c_ranges {
      store_pct inside {[25 : 45]};
      misalign_pct inside {[5 : 15]};
      cross_page_pct inside {[1 : 4]};
      pool_lines inside {[4 : 24]};
      hot_pct inside {[50 : 80]};
      ckpt_pct inside {[4 : 12]};
      rollback_permille inside {[2 : 8]};
      wrong_path_permille inside {[3 : 10]};
      issue_delay_max inside {[2 : 12]};
      issue_hold_pct inside {[0 : 20]};
      hzn_lag_max inside {[1 : 16]};
      retire_pct inside {[30 : 90]};
    }

    // Take the shape of the crowded-set mix from plusargs
    function void crowd_plusargs();
      int value;
      if ($value$plusargs("pool_sets=%d", value)) pool_sets = value;
      if ($value$plusargs("pool_lines=%d", value)) pool_lines = value;
      if ($value$plusargs("crowd_lines=%d", value)) crowd_lines = value;
      if ($value$plusargs("crowd_pct=%d", value)) crowd_pct = value;
      if ($value$plusargs("hot_pct=%d", value)) hot_pct = value;
      if ($value$plusargs("rollback_permille=%d", value)) rollback_permille = value;
      if ($value$plusargs("wrong_path_permille=%d", value)) wrong_path_permille = value;
      if ($value$plusargs("lrsc_pct=%d", value)) lrsc_pct = value;
      if ($value$plusargs("amo_pct=%d", value)) amo_pct = value;
    endfunction

    // Set every knob for the named test
    function void setup(string test_name);
      int value;
      string spike_dir;
      name = test_name;
      if ($value$plusargs("seed=%d", value)) seed = value;
      void'($urandom(seed));
      if (this.randomize() == 0) tb_fail("knob randomization failed");

      case (name)
        "smoke": begin
          ops = 48;
          misalign_pct = 0;
          cross_page_pct = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          issue_hold_pct = 0;
          pool_lines = 4;
          ckpt_pct = 0;
        end
        "random": ops = 3000;
        "spike": begin
          if (!$value$plusargs("spike=%s", spike_dir))
            tb_fail("test spike needs +spike=<directory>");
          ops = 0;
        end
        "alias": begin
          ops = 4000;
          pool_lines = 3;
          hot_pct = 90;
          store_pct = 40;
        end
        "stream", "stream_random", "stream_table", "stream_store", "miss_stream",
            "miss_stream_dirty": begin
          ops = 3000;
          stream = 1;
          random_lines = name == "stream_random" || name == "stream_table";
          misalign_pct = 0;
          cross_page_pct = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          issue_delay_max = 0;
          issue_hold_pct = 0;
          hzn_lag_max = 0;
          retire_pct = 100;
          ckpt_pct = 2;
          csr_poll = 0;
        end
        "load_to_use": begin
          ops = 24;
          store_pct = 0;
          pool_lines = 1;
          hot_pct = 100;
          misalign_pct = 0;
          cross_page_pct = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          issue_hold_pct = 0;
          issue_delay_max = 30;
        end
        "fwd_hole": begin
          ops = 400;
          pool_lines = 2;
          hot_pct = 100;
          store_pct = 50;
          store_delay = 40;
          ckpt_pct = 0;
          misalign_pct = 0;
          cross_page_pct = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          issue_delay_max = 2;
        end
        // Store-set predictor program, released round by round
        "pred_sets": begin
          ops = 0;
          csr_poll = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          misalign_pct = 0;
          cross_page_pct = 0;
        end
        "cross_store": begin
          directed = 1;
          rollback_permille = 0;
          wrong_path_permille = 0;
        end
        "replay_rollback": begin
          ops = 1500;
          rollback_permille = 8;
          replay_rollback_pct = 30;
        end
        "double_rollback": begin
          ops = 1500;
          rollback_permille = 8;
          double_rollback_pct = 100;
        end
        "reset_mid": begin
          ops = 1500;
          reset_mid = 1;
        end
        "backpressure": begin
          ops = 2000;
          issue_hold_pct = 60;
          issue_delay_max = 20;
        end
        "ssn_wrap": begin
          ops = 6000;
          store_pct = 60;
          rollback_permille = 4;
        end
        "vm_sv39", "vm_sv48": begin
          ops = 2000;
          vm_mode = name == "vm_sv39" ? 4'd8 : 4'd9;
          ctx_switch_permille = 8;
          fault_pct = 3;
          quiet_on_request = 1;
          cross_page_pct = 6;
          rollback_permille = 3;
        end
        "vm_faults": begin
          ops = 1200;
          vm_mode = 4'd8;
          ctx_switch_permille = 15;
          fault_pct = 12;
          quiet_on_request = 1;
          cross_page_pct = 15;
          rollback_permille = 2;
          wrong_path_permille = 3;
        end
        // Page-crossing loads and stores of every size over a row of pages that
        // are good or fault, good neighbours mapped to scattered frames
        "vm_split_kinds": begin
          ops = 1500;
          vm_mode = 4'd8;
          ctx_switch_permille = 10;
          fault_pct = 15;
          quiet_on_request = 1;
          cross_page_pct = 15;
          rollback_permille = 2;
          wrong_path_permille = 3;
          store_pct = 45;
        end
        "fence": begin
          ops = 2000;
          fence_pct = 6;
          unc_pct = 12;
          misalign_pct = 0;
          cross_page_pct = 0;
        end
        "csr_regs": begin
          directed = 1;
          ops = 0;
          csr_poll = 0;
        end
        "mshr_full", "wbb_full", "drain_race", "replay_snoop", "s1_cross", "reset_busy",
            "mshr_full_device": begin
          directed = name != "replay_snoop" && name != "drain_race";
          csr_poll = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          misalign_pct = 0;
          cross_page_pct = 0;
          if (name == "replay_snoop") begin
            ops = 2500;
            pool_lines = 2;
            hot_pct = 95;
            store_pct = 50;
            rollback_permille = 25;
            retire_pct = 5;
            agent_permille = 60;
          end
          if (name == "drain_race") begin
            ops = 2500;
            pool_lines = 1;
            hot_pct = 100;
            store_pct = 75;
            misalign_pct = 20;
            issue_delay_max = 2;
            agent_permille = 80;
          end
          reset_mid = name == "reset_busy";
          check_mshr_wake = name == "mshr_full" || name == "mshr_full_device";
          check_wbb = name == "wbb_full";
        end
        "bus_error": begin
          ops = 1500;
          err_load_pct = 3;
          err_store_pct = 3;
          rollback_permille = 2;
          quiet_on_request = 1;
        end
        "atomic_random": begin
          ops = 3000;
          amo_pct = 5;
          lrsc_pct = 4;
          unc_load_pct = 3;
          unc_pct = 3;
          fence_pct = 3;
          sfence_pct = 1;
          atomic_fault_pct = 2;
          quiet_on_request = 1;
          misalign_pct = 3;
          perf_rollback_pct = 10;

          // Translated phases under Sv39, or Sv48 with +atomic_sv48
          vm_mode = $test$plusargs("atomic_sv48") ? 4'd9 : 4'd8;
          vm_phase_permille = 15;
        end
        "sc_stolen", "lrsc_contend", "amo_snoop", "uc_irq", "uc_error", "sfence_walk",
            "sfence_stale", "amo_miss_sbfull", "amo_fwd", "uc_rollback", "amo_error",
            "snoop_hold", "sc_error", "vm_fault_group": begin
          directed = 1;
          csr_poll = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          misalign_pct = 0;
          cross_page_pct = 0;
          irq_rollbacks = name == "uc_irq";
          perf_rollback_pct = name == "uc_rollback" ? 60 : 0;
          contend_gap = name == "lrsc_contend" ? 40 : 0;
          if (name == "uc_error") begin
            err_base = 48'h0000_0100_2000;
            err_load_pct = 1;
            quiet_on_request = 1;
          end
          if (name == "amo_error") begin
            err_base = 48'h0000_8090_0000;
            err_load_pct = 1;
            quiet_on_request = 1;
          end
          if (name == "vm_fault_group") begin
            vm_mode = 4'd8;
            quiet_on_request = 1;
          end
          if (name == "sfence_walk" || name == "sfence_stale") begin
            vm_mode = 4'd8;
            quiet_on_request = 1;
          end
        end
        // Resets that land on fills, writebacks, snoops and Error answers of
        // crowded sets, with loads and stores to the error range
        "reset_error": begin
          ops = 4000;
          pool_sets = 4;
          crowd_pct = 25;
          rollback_permille = 2;
          wrong_path_permille = 2;
          err_load_pct = 2;
          err_store_pct = 2;
          lrsc_pct = 2;
          lrsc_loops = 0;
          quiet_on_request = 1;
          resets = 9;
        end
        // Loads to distinct lines of one set, or a dirty miss stream with
        // stores to absent lines, for the starvation probes
        "starve_set", "starve_wbb": begin
          ops = name == "starve_set" ? 1500 : 2000;
          store_pct = 0;
          misalign_pct = 0;
          cross_page_pct = 0;
          issue_delay_max = 0;
          issue_hold_pct = 0;
          csr_poll = 0;
          rollback_permille = 0;
          wrong_path_permille = 0;
          if (name == "starve_set") way_en = 8'h01;
          else begin
            hzn_lag_max = 0;
            retire_pct = 100;
            ckpt_pct = 2;
          end
        end
        default:  tb_fail({"unknown test ", name});
      endcase

      if ($value$plusargs("ops=%d", value)) ops = value;
      if ($test$plusargs("reset_mid")) reset_mid = 1;
      if ($value$plusargs("resets=%d", value)) resets = value;
      if (pool_sets != 0) crowd_plusargs();
      if ($test$plusargs("replay_burst")) replay_burst = 1;
      if ($value$plusargs("fault_pct=%d", value)) fault_pct = value;
      if ($value$plusargs("wake_hold=%d", value)) wake_hold = value;
      if ($test$plusargs("miss_loads_only")) miss_loads_only = 1;
      if ($value$plusargs("fault_group=%d", value)) fault_group = value;
      if ($value$plusargs("ckpt_fill=%d", value)) ckpt_fill = value;
      if ($value$plusargs("issue_delay_max=%d", value)) issue_delay_max = value;
      if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
      if ($value$plusargs("way_en=%h", value)) way_en = 8'(value);
      if ($value$plusargs("set_lines=%d", value)) set_lines = value;
      if ($value$plusargs("store_gap=%d", value)) store_gap = value;
      if ($value$plusargs("watch_prog=%d", value)) watch_prog = value;

      // Translation pressure knobs
      if ($value$plusargs("rollback_permille=%d", value)) rollback_permille = value;
      if ($value$plusargs("ctx_switch_permille=%d", value)) ctx_switch_permille = value;
      if ($value$plusargs("cross_page_pct=%d", value)) cross_page_pct = value;
      if ($test$plusargs("vm_ctx_more") && ctx_switch_permille < 25) ctx_switch_permille = 25;
      if ($test$plusargs("sv48") && vm_mode != 0) vm_mode = 4'd9;
      // The Spike program sets its length once the trace has been read
      if (name == "spike") $display("[tb] test spike seed %0d program %s", seed, spike_dir);
      else
        $display(
            "[tb] test %s seed %0d ops %0d store %0d%% pool %0d lines",
            name,
            seed,
            ops,
            store_pct,
            pool_lines
        );
    endfunction
  endclass

  // One memory operation of the program
  class bsk_tb_op;
    int prog = -1;
    longint dseq;
    bit wrong_path;
    logic [2:0] op;
    logic [1:0] size;
    bit sign;
    logic [63:0] va;
    logic [63:0] base;
    logic [11:0] imm;
    logic [63:0] data;
    logic [63:0] pc;
    logic [7:0] aux;

    // Translation as the reference model expects it
    int ctx;
    bit ctx_switch;
    logic [47:0] byte_pa[8];
    bit uncached;
    bit fault;
    logic [3:0] cause;
    logic [63:0] tval;
    logic [63:0] tval_alt;
    bit bus_error;
    int unc_before;
    int gate;
    int issue_ctx;

    // Part of a burst that fills one checkpoint
    bit fill;

    // Dispatch results
    lqp_t lq_ptr;
    lqp_t lq_next;
    ssn_t ssn;
    ssn_t ssn_older;
    bit silent;
    longint disp_cycle;

    // Issue state
    op_state_e state;
    bit pred_hit;
    ssn_t pred_ssn;
    longint ready_at;
    longint issue_at;
    longint result_at;
    logic [2:0] wake;
    ssn_t wake_arg;
    bit have_value;
    logic [63:0] value;
    int issues;
    bit sta_sent;
    bit std_sent;
    longint sta_at;
    longint sta_ready_at;
    longint std_ready_at;

    // Commit
    bit committed;
    longint commit_cycle;
    bit mismatch_wait;

    // Operations performed at the commit point
    bit aq;
    bit rl;
    bit sc_loop;
    int loop_id = -1;
    logic [15:0] asid;
    bit performed;
    bit sq_committed;
    logic [63:0] rmw_data;
    int unc_requests;
    longint perform_cycle;
    longint complete_cycle = -1;
    bit registered;

    function bit is_load();
      return op == `BSK_OP_LOAD;
    endfunction

    function bit takes_lq();
      return op != `BSK_OP_STORE;
    endfunction

    function bit is_fence();
      return op == `BSK_OP_FENCE;
    endfunction

    // FENCE with W or O before and R after
    function bit fence_holds_loads();
      return is_fence() && (aux[6] || aux[4]) && aux[1];
    endfunction

    function bit is_store();
      return op == `BSK_OP_STORE;
    endfunction

    function bit is_lr();
      return op == `BSK_OP_LR;
    endfunction

    function bit is_sc();
      return op == `BSK_OP_SC;
    endfunction

    function bit is_amo();
      return op == `BSK_OP_AMO;
    endfunction

    function bit is_sfence();
      return op == `BSK_OP_SFENCE;
    endfunction

    // SQ entry: store, SC, AMO
    function bit takes_sq();
      return op == `BSK_OP_STORE || op == `BSK_OP_SC || op == `BSK_OP_AMO;
    endfunction

    // Issued on a load port
    function bit on_load_port();
      return op == `BSK_OP_LOAD || op == `BSK_OP_LR || op == `BSK_OP_SC || op == `BSK_OP_AMO ||
          op == `BSK_OP_SFENCE;
    endfunction

    // Returns a value on the load-result or replay port
    function bit reads();
      return op == `BSK_OP_LOAD || op == `BSK_OP_LR || op == `BSK_OP_SC || op == `BSK_OP_AMO;
    endfunction

    // Performed at the commit point, with a DEFER result first
    function bit deferred();
      return is_sc() || is_amo() || is_sfence() || (is_load() && uncached);
    endfunction

    function int bytes();
      return 1 << size;
    endfunction

    function bit is_split();
      return (int'(va[2:0]) + bytes()) > 8;
    endfunction

    function bit crosses_page();
      return (int'(va[11:0]) + bytes()) > 4096;
    endfunction

    function bsk_tb_op copy();
      bsk_tb_op dup = new();
      dup.prog = prog;
      dup.wrong_path = wrong_path;
      dup.op = op;
      dup.size = size;
      dup.sign = sign;
      dup.va = va;
      dup.base = base;
      dup.imm = imm;
      dup.data = data;
      dup.pc = pc;
      dup.aux = aux;
      dup.ctx = ctx;
      dup.ctx_switch = ctx_switch;
      dup.byte_pa = byte_pa;
      dup.uncached = uncached;
      dup.fault = fault;
      dup.cause = cause;
      dup.tval = tval;
      dup.tval_alt = tval_alt;
      dup.bus_error = bus_error;
      dup.unc_before = unc_before;
      dup.gate = gate;
      dup.aq = aq;
      dup.rl = rl;
      dup.sc_loop = sc_loop;
      dup.loop_id = loop_id;
      dup.asid = asid;
      dup.fill = fill;
      return dup;
    endfunction

    function string kind_name();
      case (op)
        `BSK_OP_STORE: return "ST";
        `BSK_OP_LR: return "LR";
        `BSK_OP_SC: return "SC";
        `BSK_OP_AMO: return $sformatf("AMO%0d", aux[3:0]);
        `BSK_OP_FENCE: return $sformatf("FENCE %02h", aux);
        `BSK_OP_SFENCE: return $sformatf("SFENCE %0d", aux[1:0]);
        default: return uncached ? "LD-IO" : "LD";
      endcase
    endfunction

    function string describe();
      return $sformatf(
          "%s prog %0d va %h pa %h size %0d lq %h ssn %h older %h%s%s",
          kind_name(),
          prog,
          va,
          byte_pa[0],
          bytes(),
          lq_ptr,
          takes_sq() ? ssn : '0,
          ssn_older,
          {
            wrong_path ? " wrong-path" : "", fault ? $sformatf(" fault %0d", cause) : ""
          },
          takes_sq() ? $sformatf(
              " data %h", data
          ) : ""
      );
    endfunction
  endclass

  // Sign or zero extension of a load value
  function automatic logic [63:0] extend_value(logic [63:0] raw, logic [1:0] size, bit sign);
    case (size)
      2'd0: return sign ? {{56{raw[7]}}, raw[7:0]} : {56'd0, raw[7:0]};
      2'd1: return sign ? {{48{raw[15]}}, raw[15:0]} : {48'd0, raw[15:0]};
      2'd2: return sign ? {{32{raw[31]}}, raw[31:0]} : {32'd0, raw[31:0]};
      default: return raw;
    endcase
  endfunction

endpackage
