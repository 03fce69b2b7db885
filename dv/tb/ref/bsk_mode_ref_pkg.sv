// Mode and counter checks

`include "bsk_defines.vh"

// Lint follows neither class members nor virtual-interface signals across
// packages, so it reports them as unused or undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// Several classes share one package file
/* verilator lint_off DECLFILENAME */

package bsk_mode_ref_pkg;

  import bsk_tb_pkg::*;
  import bsk_ref_pkg::*;
  import bsk_core_pkg::*;
  import bsk_mode_pkg::*;

  localparam int CntLoad = 0;
  localparam int CntRply = 1;
  localparam int CntRexe = 2;
  localparam int CntMism = 3;
  localparam int CntSlnt = 4;
  localparam int CntPmis = 5;
  localparam int CntSplt = 6;
  localparam int CntSrst = 7;
  localparam int CntMiss = 8;
  localparam int CntMode = 9;
  localparam int CntStor = 10;
  localparam int CntRmis = 11;
  localparam int CntRflt = 12;
  localparam int CntRref = 13;
  localparam int CntRoll = 14;
  localparam int CntFlsh = 15;
  localparam int CntN = `BSK_CNT_N;
  localparam logic [11:0] CsrCntDlay = 12'h7E1;
  localparam int CntAll = 16;
  localparam int HistoryDepth = 1024;
  localparam int ReadSlack = 6;

  // Test counts of one cycle, low and high ends
  class bsk_count_snap;
    longint cycle;
    longint count [CntAll];
  endclass

  // Counter read in the middle of traffic
  class bsk_counter_read;
    int index;
    bsk_csr_access access;
    longint accepted = -1;
    bit answered;
    logic [63:0] value;
  endclass

  // Issue that counts as a prediction miss if its result allows it
  class bsk_pmis_issue;
    bsk_tb_op op;
    int pipe;
    longint issued;
    ssn_t pred;
    bit mode_clear;
    bit complete_reached;
    bit undecided;
  endclass

  // Issue that counts as a delayed load if its result is the delay
  class bsk_delay_issue;
    bsk_tb_op op;
    int pipe;
    longint issued;
    ssn_t pred;
    bit mode_clear;
    bit complete_reached;
  endclass

  // Counts every event at the ports and checks the rules of the modes in force
  class bsk_mode_checker;
    virtual bsk_core_if vif;
    bsk_core_model core;
    bsk_mode_agent agent;
    bsk_ref_model model;
    bsk_tb_knobs knobs;
    string test;

    // Event counts at the ports
    longint replays;
    longint silent_values;
    longint splits;
    longint mismatches;
    longint line_requests;
    longint requests_by_op[int];
    longint wraps;
    longint faults;
    longint refetches;
    longint rollbacks_taken;

    // Rollback and limit events of the atomics mode tests
    longint ckpt_full_cycles;
    longint rollbacks_paired;
    longint rollbacks_in_replay;
    longint rollbacks_dsc_off;
    longint last_rollback = -100;
    longint last_silent = -100;
    longint loads_port;
    longint stores_port;
    longint pred_hit_issues;

    // DSC-off writes, by arrival cycle, whose stores committed before them have completed
    bit dsc_floor_done[longint];

    // Prediction misses by the rule of the CSR map, and issues whose result a
    // rollback took away, which the rule does not decide
    longint pred_misses;
    longint pred_misses_open;
    longint pred_misses_walk;
    bsk_pmis_issue pmis_pending[$];
    bit pmis_trace;
    longint wake_cycle[int];

    // Cycles with s_ld_ready low on each pipe, and those of them that the second
    // part of a split issue took. Every re-execution takes at least one of the
    // others.
    longint ready_low;
    longint ready_low_split;
    bit split_issued[2];

    // Two events in one cycle
    longint pmis_pairs;
    longint pmis_last_issue = -1;
    longint replay_pairs;
    longint silent_pairs;
    longint commit_pairs;

    // Rollback requests
    bit rbq_prev;

    // Delayed loads by the rule of the CSR map
    bsk_delay_issue delay_pending[$];
    longint delay_cycles[$];
    longint delays_lost;
    longint delay_pairs;
    longint delay_candidates;

    // Modes in force
    longint ssbd_loads;
    longint ssbd_replays;
    longint pred_off_checked;
    longint dsc_off_stores;

    // Line requests on the cluster
    bit line_open[int];
    int lines_open;
    int lines_open_max_capped;
    bit cap_armed;
    int cap_now;
    longint cap_cycles;

    // Writebacks and snoop data by line
    longint wb_cycles[longint][$];
    longint cwb_cycles[longint][$];
    longint flush_dirty_expected;
    longint snoop_data_at[longint];
    longint readback_from = -1;
    bit set_checked[int];

    // Line requests for lines that only an SSBD load touches
    logic [47:0] probe_requests[$];
    longint probes_checked;

    // SPLIT requests against the first cycle their conditions show at the ports
    bsk_tb_op split_op;
    longint split_since = -1;
    bit split_reported;
    longint splits_timed;
    longint split_delay_max = -1;
    bit split_timing = 1;
    lqp_t commit_seen;
    ssn_t verify_seen;
    longint commit_since;
    longint split_blocked = -1;

    // Counter reads
    bsk_count_snap history[$];
    bsk_counter_read reads[$];
    longint mid_reads_checked;
    int mid_period;
    longint next_mid = -1;
    bit started;
    ssn_t verify_prev;
    ssn_t complete_prev;
    lqp_t commit_prev;
    string counter_errors[$];

    function new(virtual bsk_core_if vif_in, bsk_core_model core_in, bsk_mode_agent agent_in,
                 bsk_ref_model model_in, bsk_tb_knobs knobs_in, string test_in);
      vif = vif_in;
      core = core_in;
      agent = agent_in;
      model = model_in;
      knobs = knobs_in;
      test = test_in;
      mid_period = test == "counters" ? 250 : 900;
      if ($test$plusargs("no_split_timing")) split_timing = 0;
      if ($test$plusargs("pmis_trace")) pmis_trace = 1;
      next_mid = longint'(mid_period);
    endfunction

    // Cluster channels, sampled at the rising edge
    function void cluster_tick(
        bit creq_fire, logic [`BSK_CREQ_W-1:0] creq_op, logic [`BSK_CL_ID_W-1:0] creq_id,
        logic [`BSK_PA_W-1:0] creq_addr, bit cresp_valid, logic [`BSK_CRSP_W-1:0] cresp_op,
        logic [`BSK_CL_ID_W-1:0] cresp_id, bit cresp_beat, bit cwb_fire,
        logic [`BSK_CWB_W-1:0] cwb_op, logic [`BSK_PA_W-1:0] cwb_addr, bit cwb_beat, longint cycle);
      if (creq_fire && (creq_op == `BSK_CREQ_READ_SHARED || creq_op == `BSK_CREQ_READ_UNIQUE ||
                        creq_op == `BSK_CREQ_CLEAN_UNIQUE)) begin
        if (line_open.exists(int'(creq_id)))
          tb_fail($sformatf("line request with id %0d, which is still open", creq_id));
        line_open[int'(creq_id)] = 1;
        line_requests++;
        requests_by_op[int'(creq_op)]++;
        if (agent.probe_lines.exists(longint'({creq_addr[47:6], 6'd0})))
          probe_requests.push_back({creq_addr[47:6], 6'd0});
      end

      // Close a line request on its last beat, an upgrade ack or an error
      if (cresp_valid && line_open.exists(int'(cresp_id))) begin
        if ((cresp_op == `BSK_CRSP_DATA && cresp_beat) || cresp_op == `BSK_CRSP_UPG_ACK ||
            cresp_op == `BSK_CRSP_ERROR)
          line_open.delete(int'(cresp_id));
      end
      lines_open = line_open.num();
      agent.lines_open = lines_open;

      if (cwb_fire && !cwb_beat) begin
        longint line = longint'({cwb_addr[47:6], 6'd0});
        if (cwb_op == `BSK_CWB_WRITEBACK) wb_cycles[line].push_back(cycle);
        cwb_cycles[line].push_back(cycle);
        if (cwb_op == `BSK_CWB_SNP_DATA && readback_from >= 0 && !snoop_data_at.exists(line))
          snoop_data_at[line] = cycle;
      end
    endfunction

    // Test counts of the port events up to this cycle
    function void snap();
      bsk_count_snap now = new();
      now.cycle = core.cycle;
      foreach (now.count[i]) now.count[i] = 0;
      now.count[CntLoad] = loads_port;
      now.count[CntRply] = replays;
      now.count[CntMism] = mismatches;
      now.count[CntSlnt] = silent_values;
      now.count[CntSplt] = splits;
      now.count[CntMiss] = line_requests;
      now.count[CntStor] = stores_port;
      now.count[CntRmis] = mismatches;
      now.count[CntRflt] = faults;
      now.count[CntRexe] = ready_low - ready_low_split;
      now.count[CntRref] = refetches;
      now.count[CntRoll] = rollbacks_taken;
      history.push_back(now);
      if (history.size() > HistoryDepth) void'(history.pop_front());
    endfunction

    function longint count_at(int index, longint cycle);
      foreach (history[i]) if (history[i].cycle >= cycle) return history[i].count[index];
      return history[history.size()-1].count[index];
    endfunction

    function string request_mix();
      return $sformatf(
          "ReadShared %0d, ReadUnique %0d, CleanUnique %0d",
          requests_by_op.exists(
              0
          ) ? requests_by_op[0] : 0,
          requests_by_op.exists(
              1
          ) ? requests_by_op[1] : 0,
          requests_by_op.exists(
              2
          ) ? requests_by_op[2] : 0
      );
    endfunction

    // Mode changes and resets are counted from their fixed cycles after acceptance
    function longint changes_by(longint cycle, bit ssbf_only, int delay);
      longint count = 0;
      foreach (agent.arrived[i]) begin
        bsk_mode_write write = agent.arrived[i];
        if (write.arrival + longint'(delay) > cycle) continue;
        if (!ssbf_only || write.ssbf_changed()) count++;
      end
      return count;
    endfunction

    // Count a read accepted in cycle t should return
    function void expected_range(int index, longint t, output longint low, output longint high);
      case (index)
        CntLoad, CntStor: begin
          low  = count_at(index, t);
          high = low;
        end
        CntMode: begin
          low  = changes_by(t, 0, 3);
          high = low;
        end
        CntSrst: begin
          low  = changes_by(t, 1, 2) + wraps;
          high = low;
        end
        CntMiss: begin
          low  = count_at(index, t - longint'(ReadSlack));
          high = count_at(index, t + longint'(ReadSlack));
        end
        CntRexe: begin
          low  = count_at(CntRmis, t - 1);
          high = count_at(CntRexe, t + longint'(ReadSlack));
        end
        CntPmis, CntMism: begin
          low  = 0;
          high = -1;
        end
        CntFlsh: begin
          low  = 0;
          high = agent.flush_requests;
        end
        default: begin
          low  = count_at(index, t - 1);
          high = low;
        end
      endcase
    endfunction

    // Mode in force for the work of one cycle: the newest write accepted before it
    function logic [21:0] mode_at(longint cycle);
      logic [21:0] mode = active_of(ModeReset);
      foreach (agent.arrived[i]) begin
        if (agent.arrived[i].arrival + 1 <= cycle) mode = agent.arrived[i].new_active;
      end
      return mode;
    endfunction

    // The write that last turned DSC off, if DSC is off in the given cycle
    function bsk_mode_write dsc_off_write(longint cycle);
      bsk_mode_write found = null;
      foreach (agent.arrived[i]) begin
        bsk_mode_write write = agent.arrived[i];
        if (write.arrival + 1 > cycle) break;
        if (!write.new_active[`BSK_MODE_DSC_OFF]) found = null;
        else if (!write.old_active[`BSK_MODE_DSC_OFF]) found = write;
      end
      return found;
    endfunction

    // Whether an SSN lies after the stores that had committed when DSC went off.
    // Once those have completed every later SSN does, also after the SSN space
    // has turned further than a modulo compare can follow.
    function bit after_dsc_floor(bsk_mode_write write, ssn_t ssn);
      if (dsc_floor_done.exists(write.arrival)) return 1;
      return ssn_before(write.verify_at_arrival, ssn);
    endfunction

    // Note when the stores committed before the DSC-off write have completed
    function void follow_dsc_floor();
      bsk_mode_write write = dsc_off_write(core.cycle);
      if (write == null || dsc_floor_done.exists(write.arrival)) return;
      if (!ssn_before(vif.m_cmt_ssn_complete, write.verify_at_arrival))
        dsc_floor_done[write.arrival] = 1;
    endfunction

    // The cap holds once the misses from before it have fallen under it
    function void follow_cap();
      if (agent.busy != null || agent.active != agent.requested) begin
        cap_armed = 0;
      end else if (!cap_armed && lines_open <= cap_of(agent.active)) begin
        cap_armed = 1;
        cap_now   = cap_of(agent.active);
      end
      if (cap_armed && cap_now < `BSK_MSHR_N) begin
        cap_cycles++;
        if (lines_open > lines_open_max_capped) lines_open_max_capped = lines_open;
        if (lines_open > cap_now)
          tb_fail($sformatf("%0d line requests open under an MSHR cap of %0d", lines_open, cap_now
                  ));
      end
    endfunction

    // Whether an access went through the DTLB. The context is the one live at its
    // issue, because a load issued ahead of a context switch runs under the old one.
    function bit translated(bsk_tb_op op);
      if (op.issue_ctx < 0 || op.issue_ctx >= core.source.contexts.size()) return 0;
      return core.source.contexts[op.issue_ctx].data_priv() != `BSK_PRIV_M &&
          core.source.contexts[op.issue_ctx].satp[63:60] != 4'd0;
    endfunction

    // A walk that ends while a load is in the pipe turns its wake TLB into NOW
    function bit walk_ended_since(longint issued);
      return core.tlb_bcast >= issued;
    endfunction

    // SSBD: a load executes only once every older store has completed. Until
    // then it replays on its ssn_older, or on a walk when it misses the DTLB.
    function void check_result(int pipe);
      int idx = int'(vif.m_ldr_lq_idx[8*pipe+:8]);
      logic [1:0] status = vif.m_ldr_status[2*pipe+:2];
      logic [63:0] data = vif.m_ldr_data[64*pipe+:64];
      bsk_tb_op op = core.find_issued(idx);
      bit late;
      if (status == `BSK_RES_REPLAY) replays++;
      if (op == null || op.state != OP_ISSUED) return;

      // Both S3 cycles of a split access must lie under SSBD
      if (!mode_at(op.issue_at + 2) [`BSK_MODE_SSBD] || !mode_at(op.issue_at + 3) [`BSK_MODE_SSBD])
        return;
      late = ssn_before(vif.m_cmt_ssn_complete, op.ssn_older);
      if (status == `BSK_RES_REPLAY) begin
        logic [2:0] wake = vif.m_ldr_wake[3*pipe+:3];
        bit waits_complete = wake == `BSK_WAKE_COMPLETE &&
            vif.m_ldr_wake_arg[SsnW*pipe+:SsnW] == op.ssn_older;
        bit waits_walk = translated(op) &&
            (wake == `BSK_WAKE_TLB || (wake == `BSK_WAKE_NOW && walk_ended_since(op.issue_at)));
        if (late) ssbd_replays++;
        if (late && !waits_complete && !waits_walk)
          tb_fail($sformatf(
                  "SSBD: %s replayed with wake %0d arg %h, expected COMPLETE %h or a DTLB miss (issued in context %0d of %0d, %s)",
                  op.describe(),
                  wake,
                  vif.m_ldr_wake_arg[SsnW*pipe+:SsnW],
                  op.ssn_older,
                  op.issue_ctx,
                  core.source.contexts.size(),
                  translated(op) ? "translated" : "not translated"
                  ));
        return;
      end
      if (status != `BSK_RES_DATA) return;
      ssbd_loads++;
      if (late)
        tb_fail($sformatf(
                "SSBD: DATA for %s with ssn_complete %h, older stores not all complete",
                op.describe(),
                vif.m_cmt_ssn_complete
                ));
      if (op.prog >= 0 && !op.wrong_path && op.issue_ctx == op.ctx && model.check_load(
              op, data, op.issue_at - 2, core.cycle
          ) < 0)
        tb_fail($sformatf(
                "SSBD: DATA %h for %s is no in-order value between cycles %0d and %0d",
                data,
                op.describe(),
                op.issue_at - 2,
                core.cycle
                ));
    endfunction

    // PRED_OFF: no hit for a group accepted in the cycle of the write or later
    function void check_predictions();
      if (!mode_at(core.cycle - 1) [`BSK_MODE_PRED_OFF]) return;
      for (int slot = 0; slot < 3; slot++) begin
        if (!vif.m_pred_valid[slot]) continue;
        pred_off_checked++;
        if (vif.m_pred_hit[slot])
          tb_fail($sformatf(
                  "PRED_OFF: slot %0d of the group of cycle %0d predicted SSN %h",
                  slot,
                  core.cycle - 2,
                  vif.m_pred_ssn[SsnW*slot+:SsnW]
                  ));
      end
    endfunction

    // DSC off: a store committed after the write completes only once its checkpoint retires
    function void check_completions();
      ssn_t now = vif.m_cmt_ssn_complete;
      ssn_t ssn = complete_prev;
      bsk_mode_write write = dsc_off_write(core.cycle - 1);
      complete_prev = now;
      if (write == null) return;
      while (ssn != now) begin
        ssn = ssn + 1;
        foreach (core.window[i]) begin
          bsk_tb_op op = core.window[i];
          if (!op.is_store() || op.silent || !op.committed || op.ssn != ssn) continue;
          if (op.commit_cycle <= write.arrival) continue;
          tb_fail($sformatf(
                  "DSC off since cycle %0d: %s completed before its checkpoint retired",
                  write.arrival,
                  op.describe()
                  ));
        end
        dsc_off_stores++;
      end
    endfunction

    // SPLIT: only with DSC off, at the oldest uncommitted operation, behind a store
    // of its own checkpoint that committed after DSC went off. The same operation
    // can be named again after a rollback behind its new checkpoint.
    function void check_split();
      bsk_tb_op op = null;
      bsk_ckpt home = null;
      bsk_mode_write write = dsc_off_write(core.cycle);
      if (write == null) tb_fail("SPLIT rollback request with DSC on");
      foreach (core.window[i]) begin
        if (core.window[i].committed || core.window[i].silent || core.window[i].wrong_path)
          continue;
        op = core.window[i];
        break;
      end
      if (op == null || op.lq_ptr != vif.m_rbq_lq_ptr || op.ssn_older != vif.m_rbq_ssn)
        tb_fail($sformatf(
                "SPLIT request at lq %h ssn %h, the oldest uncommitted operation is %s",
                vif.m_rbq_lq_ptr,
                vif.m_rbq_ssn,
                op == null ? "none" : op.describe()
                ));
      foreach (core.ckpts[i]) if (core.ckpts[i].mark_dseq <= op.dseq) home = core.ckpts[i];
      if (home == null || home.id != vif.m_rbq_ckpt)
        tb_fail($sformatf(
                "SPLIT request names checkpoint %0d, %s lies in checkpoint %0d",
                vif.m_rbq_ckpt,
                op.describe(),
                home == null ? -1 : int'(home.id)
                ));
      if (!ssn_before(home.mark_ssn, op.ssn_older) || !after_dsc_floor(write, op.ssn_older))
        tb_fail($sformatf(
                "SPLIT request at %s, checkpoint %0d mark SSN %h, %h committed when DSC went off",
                op.describe(),
                home.id,
                home.mark_ssn,
                write.verify_at_arrival
                ));
    endfunction

    // A line that only one SSBD load touches is requested only once every store
    // older than that load has completed. The check reads ssn_complete after the
    // clock edge of the request, so it can only have moved on since the allocation.
    function void check_probes();
      foreach (probe_requests[i]) begin
        bsk_tb_op load = null;
        foreach (core.window[k]) begin
          bsk_tb_op op = core.window[k];
          if (op.is_load() && !op.wrong_path && {op.byte_pa[0][47:6], 6'd0} == probe_requests[i]) begin
            load = op;
            break;
          end
        end
        probes_checked++;
        if (load != null && ssn_before(vif.m_cmt_ssn_complete, load.ssn_older))
          late_error($sformatf(
                     "SSBD: line %h requested with ssn_complete %h before the ssn_older of %s",
                     probe_requests[i],
                     vif.m_cmt_ssn_complete,
                     load.describe()
                     ));
      end
      probe_requests.delete();
    endfunction

    // Load whose SPLIT conditions the ports show in this cycle, with the first
    // cycle of that state: DSC off, the load at the commit point waiting on a
    // store of its own checkpoint, and either a last result of REPLAY with wake
    // COMPLETE or, with SSBD set, no DATA or FAULT result yet
    function bsk_tb_op split_candidate(bit rise, output longint since);
      bsk_mode_write write = dsc_off_write(core.cycle);
      bsk_tb_op op = null;
      bsk_ckpt home = null;
      bit waiting;
      longint hzn_cycle;
      since = -1;

      // Leave out cycles in which another request, a rollback or a change is open,
      // and start the conditions after them
      if (write == null) return null;
      if ((vif.m_rbq_valid && !rise) || core.rbq_open || core.rollback_now || agent.busy != null) begin
        split_blocked = core.cycle;
        return null;
      end
      foreach (core.window[i]) begin
        if (core.window[i].committed || core.window[i].silent || core.window[i].wrong_path)
          continue;
        op = core.window[i];
        break;
      end
      if (op == null || !op.is_load() || op.lq_ptr != vif.m_cmt_lq_ptr ||
          op.ssn_older != vif.m_cmt_ssn_verify)
        return null;
      foreach (core.ckpts[i]) if (core.ckpts[i].mark_dseq <= op.dseq) home = core.ckpts[i];
      waiting = (op.state == OP_WAIT_WAKE && op.wake == `BSK_WAKE_COMPLETE) ||
          (mode_at(core.cycle - 1) [`BSK_MODE_SSBD] && mode_at(core.cycle) [`BSK_MODE_SSBD] &&
           op.state != OP_DONE && op.state != OP_DEFERRED);
      if (!waiting || home == null || !ssn_before(
              vif.m_cmt_ssn_complete, op.ssn_older
          ) || !ssn_before(
              home.mark_ssn, op.ssn_older
          ) || !after_dsc_floor(
              write, op.ssn_older
          ))
        return null;

      // Take the latest of DSC off in force, the commit point at the load, its
      // REPLAY result, the end of the last change and the last cycle left out
      since = write.arrival + 1;
      if (commit_since > since) since = commit_since;
      if (split_blocked + 1 > since) since = split_blocked + 1;
      if (op.state == OP_WAIT_WAKE && op.result_at > since) since = op.result_at;
      if (agent.active_since > since) since = agent.active_since;

      // Start no earlier than the load's dispatch, because after a rollback the
      // unit sees it only from its dispatch again
      if (op.disp_cycle > since) since = op.disp_cycle;

      // Verification reaches the load only under a horizon past it. A rollback
      // puts the horizon back at the commit point, so count from the first
      // horizon sent after it: held from the next cycle, the load is looked up
      // there and decided two cycles later.
      hzn_cycle = core.horizon_past(op.dseq);
      if (hzn_cycle < 0) return null;
      if (hzn_cycle + 3 > since) since = hzn_cycle + 3;
      return op;
    endfunction

    // Time each SPLIT request from the first cycle its conditions show
    function void time_split(bit rise);
      longint   since;
      bsk_tb_op op;
      if (vif.m_cmt_lq_ptr != commit_seen || vif.m_cmt_ssn_verify != verify_seen) begin
        commit_seen  = vif.m_cmt_lq_ptr;
        verify_seen  = vif.m_cmt_ssn_verify;
        commit_since = core.cycle;
      end
      op = split_candidate(rise, since);
      if (op != null && split_op != op) begin
        split_op = op;
        split_since = since;
        split_reported = 0;
      end
      if (rise) begin
        if (op != null && vif.m_rbq_lq_ptr == op.lq_ptr) begin
          splits_timed++;
          if (core.cycle - split_since > split_delay_max)
            split_delay_max = core.cycle - split_since;
          if (split_timing && !split_reported && core.cycle > split_since + 2)
            late_error($sformatf(
                       "SPLIT request in cycle %0d, its conditions hold at the ports from cycle %0d for %s",
                       core.cycle,
                       split_since,
                       op.describe()
                       ));
        end
        split_op = null;
        return;
      end
      if (op == null) begin
        split_op = null;
        return;
      end
      if (split_timing && !split_reported && core.cycle > split_since + 2) begin
        split_reported = 1;
        late_error($sformatf(
                   "no SPLIT request by cycle %0d, its conditions hold at the ports from cycle %0d for %s",
                   core.cycle,
                   split_since,
                   op.describe()
                   ));
      end
    endfunction

    function void late_error(string msg);
      agent.late_error(msg);
    endfunction

    // Whether any byte of a load lies under a store
    function bit bytes_meet(bsk_tb_op load, bsk_tb_op store);
      for (int i = 0; i < load.bytes(); i++) begin
        for (int j = 0; j < store.bytes(); j++) if (load.byte_pa[i] == store.byte_pa[j]) return 1;
      end
      return 0;
    endfunction

    // The store of an SSN. A committed store leaves the core's window when its
    // checkpoint retires, but it stays in the SQ until it completes.
    function bsk_tb_op store_of(ssn_t ssn);
      bsk_tb_op store = core.find_ssn(ssn);
      int found = -1;
      if (store != null) return store;
      foreach (core.committed_ssn[prog]) begin
        if (core.committed_ssn[prog] == ssn && prog < core.source.ops.size()) found = prog;
      end
      return found < 0 ? null : core.source.ops[found];
    endfunction

    // Count prediction misses as the CSR map defines them: an issue with a
    // prediction whose store is still in the SQ, broadcast and in one word, that
    // reads the L1 because no byte of the load lies under the store
    function void follow_pred_misses();
      bsk_pmis_issue still[$];
      ssn_t complete_now = vif.m_cmt_ssn_complete;

      // Stores broadcast on the wake port, forgotten when their SSN is dispatched again
      for (int slot = 0; slot < 3; slot++) begin
        if (vif.s_disp_ready && vif.s_disp_valid[slot] && !vif.s_disp_silent[slot] &&
            vif.s_disp_op[3*slot+:3] inside {`BSK_OP_STORE, `BSK_OP_SC, `BSK_OP_AMO})
          wake_cycle.delete(int'(vif.s_disp_ssn[SsnW*slot+:SsnW]));
      end
      for (int i = 0; i < 2; i++) begin
        if (vif.m_wake_st_valid[i]) wake_cycle[int'(vif.m_wake_st_ssn[SsnW*i+:SsnW])] = core.cycle;
      end

      // Results and lost results of the issues taken before
      foreach (pmis_pending[i]) begin
        bsk_pmis_issue issue = pmis_pending[i];
        int pipe = issue.pipe;
        if (core.cycle == issue.issued + 2 && !ssn_before(complete_now, issue.pred)) begin
          if (pmis_trace)
            $display("[pmis] cycle %0d: issue of cycle %0d not counted, store complete by t+2",
                     core.cycle, issue.issued);
          continue;
        end
        if (core.cycle == issue.issued + 2) begin
          logic [21:0] mode = mode_at(core.cycle);
          // Drop an issue that SSBD holds, because its store is not complete in t+2
          if (mode[`BSK_MODE_SSBD]) begin
            if (pmis_trace)
              $display("[pmis] cycle %0d: issue of cycle %0d not counted, held by SSBD",
                       core.cycle, issue.issued);
            continue;
          end
          issue.mode_clear = !mode[`BSK_MODE_DSC_OFF];
        end
        if (core.cycle == issue.issued + 3)
          issue.complete_reached = !ssn_before(complete_now, issue.pred);
        if (core.cycle < issue.issued + 4) begin
          still.push_back(issue);
          continue;
        end
        if (vif.m_ldr_valid[pipe] && vif.m_ldr_lq_idx[8*pipe+:8] == issue.op.lq_ptr[7:0]) begin
          logic [1:0] status = vif.m_ldr_status[2*pipe+:2];
          logic [2:0] wake = vif.m_ldr_wake[3*pipe+:3];
          // Leave out a delayed load whose store completed in t+3, which cnt_dlay counts
          bit delayed = issue.mode_clear && issue.complete_reached &&
              status == `BSK_RES_REPLAY && wake == `BSK_WAKE_NOW;
          // A NOW may stand for a DTLB walk that ended in the pipe, which is not
          // counted, so bound it only from above
          bit unsure = !delayed && status == `BSK_RES_REPLAY && wake == `BSK_WAKE_NOW &&
              translated(issue.op) && walk_ended_since(issue.issued);
          if (unsure) begin
            pred_misses_open++;
            pred_misses_walk++;
          end else if (!delayed && (status == `BSK_RES_DATA ||
              (status == `BSK_RES_REPLAY && !(wake inside {`BSK_WAKE_TLB, `BSK_WAKE_STORE,
                                                            `BSK_WAKE_COMPLETE})))) begin
            if (issue.undecided) pred_misses_open++;
            else pred_misses++;
            if (issue.issued == pmis_last_issue) pmis_pairs++;
            pmis_last_issue = issue.issued;
          end
          if (pmis_trace)
            $display("[pmis] cycle %0d: issue of cycle %0d result %0d wake %0d, %0d counted",
                     core.cycle, issue.issued, status, wake, pred_misses);
        end else begin
          pred_misses_open++;
          if (pmis_trace)
            $display("[pmis] cycle %0d: issue of cycle %0d lost its result", core.cycle,
                     issue.issued);
        end
      end
      pmis_pending = still;

      // Issues of this cycle
      for (int port = 0; port < 2; port++) begin
        bsk_tb_op op = core.ld_hold[port];
        bsk_tb_op store;
        bsk_pmis_issue issue;
        string reason = "";
        if (op == null || !vif.s_ld_ready[port] || !op.pred_hit) continue;
        store = store_of(op.pred_ssn);
        if (!(op.is_load() || op.is_lr())) reason = "not a LOAD or LR";
        else if (op.is_split()) reason = "split load";
        else if (!ssn_before(complete_now, op.pred_ssn) || ssn_before(op.ssn_older, op.pred_ssn))
          reason = "prediction outside (ssn_complete, ssn_older]";
        else if (store == null || !store.is_store() || store.fault || store.is_split())
          reason = "store missing, not a STORE, faulted or split";
        else if (!wake_cycle.exists(int'(op.pred_ssn))) reason = "store not broadcast";
        else if (bytes_meet(op, store)) reason = "bytes under the store";
        if (pmis_trace)
          $display("[pmis] cycle %0d: issue port %0d pred %h %s: %s", core.cycle, port,
                   op.pred_ssn, reason == "" ? "candidate" : reason, op.describe());
        if (reason != "") continue;
        issue = new();
        issue.op = op;
        issue.pipe = port;
        issue.issued = core.cycle;
        issue.pred = op.pred_ssn;

        // Bound a store address issued under an older context from above only
        // Its switch will squash it, and until then its address may fault in the unit
        // where the model, which translates in the store's own context, expects none.
        issue.undecided = core.sta_issue_ctx.exists(store.dseq) &&
            core.sta_issue_ctx[store.dseq] != store.ctx;
        if (pmis_trace && issue.undecided)
          $display("[pmis] cycle %0d: store %h address issued under an older context",
                   core.cycle, op.pred_ssn);
        pmis_pending.push_back(issue);
      end
    endfunction

    // Delayed-load counter
    // Delayed loads are counted as the CSR map defines them: an issue that would
    // count as a prediction miss, with SSBD and DSC_OFF clear in t+2, whose result
    // is a REPLAY with wake COMPLETE on the predicted store, or with wake NOW once
    // ssn_complete has reached that store in t+3
    function void follow_delays();
      bsk_delay_issue still[$];
      ssn_t complete_now = vif.m_cmt_ssn_complete;
      int counted = 0;

      foreach (delay_pending[i]) begin
        bsk_delay_issue issue = delay_pending[i];
        int pipe = issue.pipe;
        if (core.cycle == issue.issued + 2) begin
          logic [21:0] mode = mode_at(core.cycle);
          if (!ssn_before(complete_now, issue.pred)) continue;
          issue.mode_clear = !mode[`BSK_MODE_SSBD] && !mode[`BSK_MODE_DSC_OFF];
        end
        if (core.cycle == issue.issued + 3) issue.complete_reached = !ssn_before(complete_now,
                                                                                 issue.pred);
        if (core.cycle < issue.issued + 4) begin
          still.push_back(issue);
          continue;
        end
        if (vif.m_ldr_valid[pipe] && vif.m_ldr_lq_idx[8*pipe+:8] == issue.op.lq_ptr[7:0]) begin
          logic [1:0] status = vif.m_ldr_status[2*pipe+:2];
          logic [2:0] wake = vif.m_ldr_wake[3*pipe+:3];
          ssn_t arg = vif.m_ldr_wake_arg[SsnW*pipe+:SsnW];
          if (issue.mode_clear && status == `BSK_RES_REPLAY &&
              ((wake == `BSK_WAKE_COMPLETE && arg == issue.pred) ||
               (wake == `BSK_WAKE_NOW && issue.complete_reached))) begin
            delay_cycles.push_back(core.cycle);
            counted++;
          end
        end else delays_lost++;
      end
      delay_pending = still;
      if (counted == 2) delay_pairs++;

      // Issues of this cycle that meet the conditions of a prediction miss
      foreach (pmis_pending[i]) begin
        if (pmis_pending[i].issued == core.cycle) begin
          bsk_delay_issue issue = new();
          issue.op = pmis_pending[i].op;
          issue.pipe = pmis_pending[i].pipe;
          issue.issued = core.cycle;
          issue.pred = pmis_pending[i].pred;
          delay_pending.push_back(issue);
          delay_candidates++;
        end
      end
    endfunction

    // Delayed loads counted before a cycle
    function longint delays_before(longint cycle);
      longint count = 0;
      foreach (delay_cycles[i]) count += longint'(delay_cycles[i] < cycle);
      return count;
    endfunction

    // Check cnt_dlay as of the cycle its final read was accepted
    function void check_delays();
      int addr = int'(CsrCntDlay);
      longint expected;
      if (!core.csr_value.exists(addr) || !core.csr_accepted.exists(addr)) begin
        counter_error("cnt_dlay was not read at the end");
        return;
      end
      expected = delays_before(core.csr_accepted[addr]);
      $display("[modes] counter %h: %0d delayed loads, test counts %0d (%0d issues could be delayed, %0d results lost, two in a cycle %0d)",
               CsrCntDlay, core.csr_value[addr], expected, delay_candidates, delays_lost,
               delay_pairs);
      if (longint'(core.csr_value[addr]) != expected)
        counter_error($sformatf("cnt_dlay reads %0d, the test counts %0d delayed loads",
                                core.csr_value[addr], expected));
      if (delay_cycles.size() == 0) counter_error("no delayed load in the counter test");
    endfunction

    // Requests count in the cycle m_rbq_valid rises
    function void take_request();
      bit rise = vif.m_rbq_valid && !rbq_prev;
      rbq_prev = vif.m_rbq_valid;
      time_split(rise && vif.m_rbq_kind == `BSK_RBQ_SPLIT);
      if (!rise) return;
      case (vif.m_rbq_kind)
        `BSK_RBQ_MISMATCH: mismatches++;
        `BSK_RBQ_SPLIT: begin
          splits++;
          check_split();
        end
        `BSK_RBQ_FAULT: faults++;
        default: refetches++;
      endcase
    endfunction

    // Read every counter in the middle of traffic
    function void schedule_reads();
      if (core.cycle < next_mid || core.program_done()) return;
      next_mid = core.cycle + longint'(mid_period);
      for (int i = 0; i < CntN; i++) begin
        bsk_counter_read read = new();
        read.index = i;
        core.csr_read(`BSK_CSR_CNT_BASE + 12'(i));
        read.access = core.csr_queue[$];
        reads.push_back(read);
      end
    endfunction

    function void take_reads();
      bsk_counter_read still[$];
      foreach (reads[i]) begin
        bsk_counter_read read = reads[i];
        if (core.csr_busy && vif.s_csr_ready && core.csr_now == read.access)
          read.accepted = core.cycle;
        if (core.csr_wait_resp && vif.s_csr_rvalid && core.csr_resp == read.access) begin
          read.answered = 1;
          read.value = vif.s_csr_rdata;
        end
        if (read.answered && core.cycle >= read.accepted + longint'(ReadSlack)) begin
          longint low;
          longint high;
          longint value = longint'(read.value);
          expected_range(read.index, read.accepted, low, high);
          if (high >= 0 && (value < low || value > high))
            counter_error($sformatf(
                          "counter %h read %0d in cycle %0d, the test counts %0d to %0d%s",
                          `BSK_CSR_CNT_BASE + 12'(read.index),
                          value,
                          read.accepted,
                          low,
                          high,
                          read.index == CntMiss ? {" (", request_mix(), ")"} : ""
                          ));
          mid_reads_checked++;
        end else still.push_back(read);
      end
      reads = still;
    endfunction

    function void sample ();
      lqp_t commit_now = vif.m_cmt_lq_ptr;
      ssn_t verify_now = vif.m_cmt_ssn_verify;
      if (core.in_reset) return;
      if (!started) begin
        started = 1;
        verify_prev = verify_now;
        complete_prev = vif.m_cmt_ssn_complete;
        commit_prev = commit_now;
      end
      follow_cap();
      follow_dsc_floor();

      // Port events of this cycle
      for (int pipe = 0; pipe < 2; pipe++) if (vif.m_ldr_valid[pipe]) check_result(pipe);
      if (vif.m_ldr_valid == 2'b11 && vif.m_ldr_status[1:0] == `BSK_RES_REPLAY &&
          vif.m_ldr_status[3:2] == `BSK_RES_REPLAY)
        replay_pairs++;
      silent_values += longint'(vif.m_rpl_valid[0]) + longint'(vif.m_rpl_valid[1]);
      if (vif.m_rpl_valid == 2'b11) silent_pairs++;
      if (lqp_t'(commit_now - commit_prev) == lqp_t'(2)) commit_pairs++;
      loads_port += longint'(lqp_t'(commit_now - commit_prev));
      stores_port += longint'(ssn_t'(verify_now - verify_prev));
      commit_prev = commit_now;
      rollbacks_taken += longint'(vif.s_ckpt_rb_valid);
      count_rollbacks();
      for (int port = 0; port < 2; port++) begin
        if (core.ld_hold[port] != null && vif.s_ld_ready[port] && core.ld_hold[port].pred_hit)
          pred_hit_issues++;
      end

      // Pipe slots a re-execution may have taken
      for (int port = 0; port < 2; port++) begin
        if (!vif.s_ld_ready[port]) begin
          ready_low++;
          if (split_issued[port]) ready_low_split++;
        end
        split_issued[port] = core.ld_hold[port] != null && vif.s_ld_ready[port] &&
            core.ld_hold[port].is_split();
      end
      follow_pred_misses();
      follow_delays();

      check_predictions();
      check_completions();
      take_request();

      // Conservative resets at each crossing of a quarter of the SSN space
      if (verify_now[SsnW-1-:2] != verify_prev[SsnW-1-:2]) wraps++;
      verify_prev = verify_now;

      snap();
      take_reads();
      schedule_reads();
      check_probes();
      check_flush_writebacks();
    endfunction

    // Count rollbacks behind rollbacks, during replay and under DSC off
    function void count_rollbacks();
      if (vif.s_disp_ckpt_full) ckpt_full_cycles++;
      if ((vif.s_disp_valid & vif.s_disp_silent) != 0) last_silent = core.cycle;
      if (!vif.s_ckpt_rb_valid) return;
      if (core.cycle - last_rollback <= 2) rollbacks_paired++;
      if (core.cycle - last_silent <= 4) rollbacks_in_replay++;
      if (agent.active[`BSK_MODE_DSC_OFF]) rollbacks_dsc_off++;
      last_rollback = core.cycle;
    endfunction

    // Events that the atomics mode tests must reach
    function void atomic_mode_checks();
      bsk_atomic_core atomics = core.atomics;
      $display("[modes] covers: AMOs %0d, LRs %0d, SCs %0d (%0d failed), device loads %0d, SFENCE.VMA %0d, traps %0d, performed-operation rollbacks %0d",
               atomics.amo_committed, atomics.lr_committed, atomics.sc_committed,
               atomics.reservation.sc_fail, atomics.unc_loads_committed,
               atomics.sfence_committed, core.traps, atomics.perf_rollbacks);
      $display("[modes] covers: rollbacks %0d (%0d within two cycles of another, %0d during replay, %0d under DSC off), MISMATCH %0d, SPLIT %0d, FAULT %0d, REFETCH %0d",
               rollbacks_taken, rollbacks_paired, rollbacks_in_replay, rollbacks_dsc_off,
               mismatches, splits, faults, refetches);
      $display("[modes] covers: %0d stores verified, %0d quarter crossings of the SSN space, %0d cycles with the open checkpoint full (most held %0d LQ and %0d SQ operations), %0d mode writes",
               stores_port, wraps, ckpt_full_cycles, core.ckpt_lq_peak, core.ckpt_sq_peak,
               agent.order.size());
      if (atomics.amo_committed == 0 || atomics.sc_committed == 0 ||
          atomics.reservation.sc_fail == 0 || atomics.unc_loads_committed == 0 || core.traps == 0)
        tb_fail("the atomics mode test committed no AMO, SC, failed SC or device load, or took no trap");
      if (rollbacks_paired == 0 || rollbacks_in_replay == 0 || mismatches == 0)
        tb_fail("no rollback behind a rollback, none during replay or no MISMATCH request");
      if (stores_port < 8 * longint'(`BSK_SQ_N))
        tb_fail($sformatf("%0d stores verified, too few to reuse every SQ slot eight times",
                          stores_port));
      if (SsnW <= 10 && wraps < 4)
        tb_fail($sformatf("the SSN space was crossed %0d times in quarters, not once in full", wraps));
      if (test == "atomic_dsc" && (splits == 0 || rollbacks_dsc_off == 0 || ckpt_full_cycles == 0))
        tb_fail("the DSC-off atomics test raised no SPLIT request, rolled back never under DSC off or never filled a checkpoint");
    endfunction

    // Writebacks of one line from a cycle on
    function bit written_back(longint line, longint from_cycle);
      if (!wb_cycles.exists(line)) return 0;
      foreach (wb_cycles[line][k]) begin
        if (wb_cycles[line][k] >= from_cycle && wb_cycles[line][k] <= core.cycle) return 1;
      end
      return 0;
    endfunction

    // A line is dirty at a cycle when a store completed into it before, and no
    // writeback-channel message of the line came since
    function bit dirty_at(longint line, longint at_cycle);
      longint done_cycle;
      if (!model.line_done.exists(line) || model.line_done[line] >= at_cycle) return 0;
      done_cycle = model.line_done[line];
      if (cwb_cycles.exists(line)) begin
        foreach (cwb_cycles[line][k])
        if (cwb_cycles[line][k] >= done_cycle && cwb_cycles[line][k] < at_cycle) return 0;
      end
      return 1;
    endfunction

    // Dirty lines of the watched sets go out as Writebacks while their ways flush.
    // A way enabled again under its walk keeps the lines the walk has not reached.
    // Each dirty line lies in a way enabled before the first write of the window,
    // and at most one per way that stays enabled can stay, so the rest must be
    // written back.
    function void check_flush_writebacks();
      foreach (agent.arrived[w]) begin
        bsk_mode_write write = agent.arrived[w];
        bsk_mode_write first = write.parent != null ? write.parent : write;
        logic [7:0] kept_ways = first.old_active[`BSK_MODE_WAY_EN] &
            first.new_active[`BSK_MODE_WAY_EN] & write.new_active[`BSK_MODE_WAY_EN];
        int kept = ways_of(kept_ways);
        if (write.check_sets.size() == 0 && write.keep_sets.size() == 0) continue;
        if (set_checked.exists(w) || !write.quiet_over(core.cycle)) continue;
        set_checked[w] = 1;
        foreach (write.check_sets[s]) begin
          int seen = 0;
          int dirty = 0;
          int wanted;
          for (int way = 0; way < 8; way++) begin
            longint line = longint'(write.check_sets[s]) + longint'(4096 * way);
            seen  += int'(written_back(line, write.window_start()));
            dirty += int'(dirty_at(line, first.arrival));
          end
          wanted = dirty > kept ? dirty - kept : 0;
          flush_dirty_expected += longint'(wanted);
          $display("[modes] set %h: %0d dirty lines at the write, %0d ways kept, %0d written back, %0d expected",
                   {write.check_sets[s][11:6], 6'd0}, dirty, kept, seen, wanted);
          if (seen < wanted)
            tb_fail($sformatf(
                    "way disable to %h: %0d dirty lines of set %h written back, %0d expected",
                    write.new_active[`BSK_MODE_WAY_EN],
                    seen,
                    write.check_sets[s],
                    wanted
                    ));
        end
        foreach (write.keep_sets[s]) begin
          int seen = 0;
          for (int way = 0; way < 8; way++)
          seen += int'(written_back(
              longint'(write.keep_sets[s]) + longint'(4096 * way), write.window_start()
          ));
          $display("[modes] set %h: %0d of 8 dirty lines written back after the walk was stopped",
                   {write.keep_sets[s][11:6], 6'd0}, seen);
          if (seen != 0)
            late_error($sformatf(
                       "way enabled again under its walk in cycle %0d: %0d dirty lines of set %h, which the walk had not reached, written back",
                       write.arrival,
                       seen,
                       write.keep_sets[s]
                       ));
        end
      end
    endfunction

    // Counter differences are listed and fail the test at the end, so that the
    // checks of the modes still run
    function void counter_error(string msg);
      $display("[modes] counter error: %s", msg);
      if (counter_errors.size() < 40) counter_errors.push_back(msg);
    endfunction

    function void mark_readback();
      readback_from = core.cycle;
    endfunction

    function longint counter(int index);
      int addr = int'(`BSK_CSR_CNT_BASE) + index;
      if (!core.csr_value.exists(addr)) return -1;
      return longint'(core.csr_value[addr]);
    endfunction

    // A port-event count is taken as of the cycle the final read was accepted,
    // because events can still arrive after it
    function void expect_counter(int index, longint expected, string what, bit at_read = 0);
      longint value = counter(index);
      int addr = int'(`BSK_CSR_CNT_BASE) + index;
      if (at_read && core.csr_accepted.exists(addr)) begin
        longint later = expected - count_at(index, core.csr_accepted[addr] - 1);
        expected = count_at(index, core.csr_accepted[addr] - 1);
        if (later != 0)
          $display("[modes] counter %h: %0d events after the final read in cycle %0d",
                   `BSK_CSR_CNT_BASE + 12'(index), later, core.csr_accepted[addr]);
      end
      $display("[modes] counter %h: %0d, test counts %0d %s", `BSK_CSR_CNT_BASE + 12'(index),
               value, expected, what);
      if (value != expected)
        counter_error($sformatf(
                      "counter %h reads %0d, the test counts %0d %s",
                      `BSK_CSR_CNT_BASE + 12'(index),
                      value,
                      expected,
                      what
                      ));
    endfunction

    // After the final counter reads and the read-back of every line
    function void final_checks();
      snap();

      // The dirty-ways test must write back dirty lines by a way disable
      $display("[modes] covers: %0d dirty lines that way disables had to write back",
               flush_dirty_expected);
      if (agent.test == "way_dirty" && flush_dirty_expected == 0)
        tb_fail("no way disable met a dirty line in a disabled way");

      // Counters with an exact count of their own
      expect_counter(CntLoad, loads_port, "LQ operations passed by lq_commit", 1);
      expect_counter(CntRply, replays, "REPLAY results", 1);
      expect_counter(CntSlnt, silent_values, "replay-port values", 1);
      expect_counter(CntSplt, splits, "SPLIT requests", 1);
      expect_counter(CntSrst, agent.ssbf_changes_done + wraps,
                     "SSBF size or hash changes and wraps");
      expect_counter(CntMiss, line_requests, {"line requests, ", request_mix()}, 1);
      expect_counter(CntMode, agent.changes_done, "completed mode changes");
      expect_counter(CntStor, stores_port, "SQ operations passed by ssn_verify", 1);
      if (CntN > CntFlsh) begin
        expect_counter(CntRmis, mismatches, "MISMATCH requests", 1);
        expect_counter(CntRflt, faults, "FAULT requests", 1);
        expect_counter(CntRref, refetches, "REFETCH requests", 1);
        expect_counter(CntRoll, rollbacks_taken, "rollbacks taken", 1);
        if (agent.flush_requests_low == agent.flush_requests)
          expect_counter(CntFlsh, agent.flush_requests, "flush requests of the disabled ways");
        else begin
          $display("[modes] counter %h: %0d, test counts %0d to %0d flush requests",
                   `BSK_CSR_CNT_BASE + 12'(CntFlsh), counter(CntFlsh), agent.flush_requests_low,
                   agent.flush_requests);
          if (counter(
                  CntFlsh
              ) < agent.flush_requests_low || counter(
                  CntFlsh
              ) > agent.flush_requests)
            counter_error($sformatf(
                          "cnt_flsh reads %0d, the test counts %0d to %0d",
                          counter(
                              CntFlsh
                          ),
                          agent.flush_requests_low,
                          agent.flush_requests
                          ));
        end
      end
      if (counter(CntMism) < mismatches || counter(CntMism) > counter(CntRexe))
        counter_error($sformatf(
                      "cnt_mism %0d outside the %0d MISMATCH requests to cnt_rexe %0d",
                      counter(
                          CntMism
                      ),
                      mismatches,
                      counter(
                          CntRexe
                      )
                      ));

      // Each mismatch raises its own MISMATCH request
      expect_counter(CntMism, mismatches, "MISMATCH requests", 1);
      if (test == "counters") check_delays();

      // Re-executions show at the ports only when they mismatch, and each takes
      // a cycle of s_ld_ready low that no split issue took
      $display("[modes] counter %h: %0d re-executions, test counts %0d mismatches to %0d pipe cycles with s_ld_ready low (%0d more after a split issue)",
               `BSK_CSR_CNT_BASE + 12'(CntRexe), counter(CntRexe), mismatches,
               ready_low - ready_low_split, ready_low_split);
      if (counter(CntRexe) > ready_low - ready_low_split)
        counter_error($sformatf(
                      "cnt_rexe reads %0d, above the %0d pipe cycles with s_ld_ready low that no split issue took",
                      counter(
                          CntRexe
                      ),
                      ready_low - ready_low_split
                      ));

      // Prediction misses, with the issues whose result a rollback took away
      if (counter(CntPmis) > core.issues)
        tb_fail($sformatf("cnt_pmis %0d above the %0d issues", counter(CntPmis), core.issues));
      $display("[modes] counter %h: %0d prediction misses, test counts %0d and %0d issues without a result or with NOW after a walk (%0d of these), %0d issues with a prediction hit",
               `BSK_CSR_CNT_BASE + 12'(CntPmis), counter(CntPmis), pred_misses,
               pred_misses_open, pred_misses_walk, pred_hit_issues);
      if (counter(CntPmis) < pred_misses || counter(CntPmis) > pred_misses + pred_misses_open)
        counter_error($sformatf(
                      "cnt_pmis reads %0d, the test counts %0d to %0d prediction misses",
                      counter(
                          CntPmis
                      ),
                      pred_misses,
                      pred_misses + pred_misses_open
                      ));

      // At most the enabled ways of a watched set still hold dirty lines
      foreach (agent.checked_sets[s]) begin
        int held = 0;
        int ways = ways_of(agent.active[`BSK_MODE_WAY_EN]);
        for (int way = 0; way < 8; way++) begin
          longint line = longint'(agent.checked_sets[s]) + longint'(4096 * way);
          held += int'(snoop_data_at.exists(line));
        end
        $display("[modes] set %h: %0d dirty lines read back, %0d ways enabled", {
                 agent.checked_sets[s][11:6], 6'd0}, held, ways);
        if (held > ways)
          tb_fail(
              $sformatf(
              "set %h held %0d dirty lines with %0d ways enabled", agent.checked_sets[s], held, ways
              ));
      end
      foreach (agent.arrived[w]) begin
        if ((agent.arrived[w].check_sets.size() != 0 || agent.arrived[w].keep_sets.size() != 0) &&
            !set_checked.exists(
                w
            ))
          tb_fail($sformatf("way flush of cycle %0d never checked", agent.arrived[w].arrival));
      end

      $display(
          "[modes] covers: %0d mid-test counter reads, %0d SPLIT requests, %0d SSBD loads checked and %0d replayed, %0d predictions checked off, %0d cycles under a cap (most open %0d)",
          mid_reads_checked, splits, ssbd_loads, ssbd_replays, pred_off_checked, cap_cycles,
          lines_open_max_capped);
      $display(
          "[modes] covers: two REPLAY results in a cycle %0d, two replay values %0d, two loads committed %0d, two prediction misses %0d, FAULT requests %0d",
          replay_pairs, silent_pairs, commit_pairs, pmis_pairs, faults);
      $display(
          "[modes] covers: %0d SPLIT requests timed from their port conditions (longest %0d cycles), %0d requests of SSBD probe lines checked",
          splits_timed, split_delay_max, probes_checked);

      if (counter_errors.size() != 0)
        tb_fail($sformatf(
                "%0d counter reads differ from the test's count, first: %s",
                counter_errors.size(),
                counter_errors[0]
                ));
      if (test == "counters" && (replay_pairs == 0 || silent_pairs == 0 || commit_pairs == 0 ||
                                 pmis_pairs == 0 || refetches == 0 || faults == 0 ||
                                 mid_reads_checked == 0))
        tb_fail("counter test saw no cycle with two events of one kind, no REFETCH or FAULT request or no mid-test read");
      if ((test == "split" || test == "dsc_off_random") && splits == 0)
        tb_fail("DSC off test raised no SPLIT request");
      if (test == "split" && ssbd_replays == 0) tb_fail("no load replayed under SSBD");
      if (test == "atomic_modes" || test == "atomic_dsc") atomic_mode_checks();
      if (test == "mshr_cap" && cap_cycles == 0) tb_fail("no cycle ran under an MSHR cap");
      if (test == "ssbd_miss" && (probes_checked == 0 || ssbd_replays == 0))
        tb_fail("no SSBD load replayed, or no probe line was requested");
    endfunction
  endclass

endpackage
