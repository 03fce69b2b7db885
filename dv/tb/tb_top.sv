// Top testbench

`include "bsk_defines.vh"

module tb_top;

  import bsk_tb_pkg::*;
  import bsk_ref_pkg::*;
  import bsk_core_pkg::*;
  import bsk_mode_pkg::*;
  import bsk_mode_ref_pkg::*;

  logic clk;
  logic rst_n;
  longint cycle_count;

  // Cluster and walker nets
  logic m_walk_valid;
  logic m_walk_ready;
  logic [`BSK_VPN_W-1:0] m_walk_vpn;
  logic [`BSK_ASID_W-1:0] m_walk_asid;
  logic s_walkr_valid;
  logic [`BSK_XLEN-1:0] s_walkr_pte;
  logic [1:0] s_walkr_level;
  logic [1:0] s_walkr_fault;
  logic m_creq_valid;
  logic m_creq_ready;
  logic [`BSK_CREQ_W-1:0] m_creq_op;
  logic [`BSK_CL_ID_W-1:0] m_creq_id;
  logic [`BSK_PA_W-1:0] m_creq_addr;
  logic [`BSK_SIZE_W-1:0] m_creq_size;
  logic [`BSK_XLEN-1:0] m_creq_data;
  logic [7:0] m_creq_mask;
  logic s_cresp_valid;
  logic [`BSK_CRSP_W-1:0] s_cresp_op;
  logic [`BSK_CL_ID_W-1:0] s_cresp_id;
  logic s_cresp_beat;
  logic [`BSK_GRANT_W-1:0] s_cresp_state;
  logic [`BSK_BEAT_W-1:0] s_cresp_data;
  logic s_csnp_valid;
  logic s_csnp_ready;
  logic [`BSK_CSNP_W-1:0] s_csnp_op;
  logic [`BSK_SNP_ID_W-1:0] s_csnp_id;
  logic [`BSK_PA_W-1:0] s_csnp_addr;
  logic m_cwb_valid;
  logic m_cwb_ready;
  logic [`BSK_CWB_W-1:0] m_cwb_op;
  logic [`BSK_WB_ID_W-1:0] m_cwb_id;
  logic [`BSK_PA_W-1:0] m_cwb_addr;
  logic m_cwb_beat;
  logic [`BSK_BEAT_W-1:0] m_cwb_data;

  bsk_core_if core_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bsk_lsu dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_disp_valid(core_if.s_disp_valid),
      .s_disp_op(core_if.s_disp_op),
      .s_disp_size(core_if.s_disp_size),
      .s_disp_signed(core_if.s_disp_signed),
      .s_disp_aux(core_if.s_disp_aux),
      .s_disp_pc(core_if.s_disp_pc),
      .s_disp_ckpt_valid(core_if.s_disp_ckpt_valid),
      .s_disp_ckpt_slot(core_if.s_disp_ckpt_slot),
      .s_disp_ready(core_if.s_disp_ready),
      .s_disp_ckpt_full(core_if.s_disp_ckpt_full),
      .s_disp_lq_ptr(core_if.s_disp_lq_ptr),
      .s_disp_ssn(core_if.s_disp_ssn),
      .s_disp_ssn_older(core_if.s_disp_ssn_older),
      .s_disp_silent(core_if.s_disp_silent),
      .s_disp_ckpt_id(core_if.s_disp_ckpt_id),
      .m_pred_valid(core_if.m_pred_valid),
      .m_pred_hit(core_if.m_pred_hit),
      .m_pred_ssn(core_if.m_pred_ssn),
      .s_ld_valid(core_if.s_ld_valid),
      .s_ld_ready(core_if.s_ld_ready),
      .s_ld_lq_idx(core_if.s_ld_lq_idx),
      .s_ld_op(core_if.s_ld_op),
      .s_ld_size(core_if.s_ld_size),
      .s_ld_signed(core_if.s_ld_signed),
      .s_ld_ssn_older(core_if.s_ld_ssn_older),
      .s_ld_pred_hit(core_if.s_ld_pred_hit),
      .s_ld_pred_ssn(core_if.s_ld_pred_ssn),
      .s_ld_base(core_if.s_ld_base),
      .s_ld_imm(core_if.s_ld_imm),
      .s_ld_asid(core_if.s_ld_asid),
      .m_ldr_valid(core_if.m_ldr_valid),
      .m_ldr_lq_idx(core_if.m_ldr_lq_idx),
      .m_ldr_status(core_if.m_ldr_status),
      .m_ldr_data(core_if.m_ldr_data),
      .m_ldr_cause(core_if.m_ldr_cause),
      .m_ldr_wake(core_if.m_ldr_wake),
      .m_ldr_wake_arg(core_if.m_ldr_wake_arg),
      .s_sta_valid(core_if.s_sta_valid),
      .s_sta_ready(core_if.s_sta_ready),
      .s_sta_ssn(core_if.s_sta_ssn),
      .s_sta_size(core_if.s_sta_size),
      .s_sta_base(core_if.s_sta_base),
      .s_sta_imm(core_if.s_sta_imm),
      .s_std_valid(core_if.s_std_valid),
      .s_std_ready(core_if.s_std_ready),
      .s_std_ssn(core_if.s_std_ssn),
      .s_std_data(core_if.s_std_data),
      .m_wake_st_valid(core_if.m_wake_st_valid),
      .m_wake_st_ssn(core_if.m_wake_st_ssn),
      .m_wake_fill_valid(core_if.m_wake_fill_valid),
      .m_wake_fill_mshr(core_if.m_wake_fill_mshr),
      .m_wake_tlb(core_if.m_wake_tlb),
      .m_wake_mshr_free(core_if.m_wake_mshr_free),
      .m_rpl_valid(core_if.m_rpl_valid),
      .m_rpl_lq_idx(core_if.m_rpl_lq_idx),
      .m_rpl_data(core_if.m_rpl_data),
      .s_ckpt_rb_valid(core_if.s_ckpt_rb_valid),
      .s_ckpt_rb_id(core_if.s_ckpt_rb_id),
      .s_ckpt_retire(core_if.s_ckpt_retire),
      .s_hzn_valid(core_if.s_hzn_valid),
      .s_hzn_lq_ptr(core_if.s_hzn_lq_ptr),
      .s_hzn_ssn(core_if.s_hzn_ssn),
      .m_cmt_lq_ptr(core_if.m_cmt_lq_ptr),
      .m_cmt_ssn_verify(core_if.m_cmt_ssn_verify),
      .m_cmt_ssn_complete(core_if.m_cmt_ssn_complete),
      .m_cmt_performed(core_if.m_cmt_performed),
      .m_rbq_valid(core_if.m_rbq_valid),
      .m_rbq_kind(core_if.m_rbq_kind),
      .m_rbq_ckpt(core_if.m_rbq_ckpt),
      .m_rbq_lq_ptr(core_if.m_rbq_lq_ptr),
      .m_rbq_ssn(core_if.m_rbq_ssn),
      .m_rbq_cause(core_if.m_rbq_cause),
      .m_rbq_tval(core_if.m_rbq_tval),
      .s_priv(core_if.s_priv),
      .s_satp(core_if.s_satp),
      .s_mprv(core_if.s_mprv),
      .s_mpp(core_if.s_mpp),
      .s_sum(core_if.s_sum),
      .s_mxr(core_if.s_mxr),
      .s_pmpcfg(core_if.s_pmpcfg),
      .s_pmpaddr(core_if.s_pmpaddr),
      .s_csr_valid(core_if.s_csr_valid),
      .s_csr_ready(core_if.s_csr_ready),
      .s_csr_write(core_if.s_csr_write),
      .s_csr_addr(core_if.s_csr_addr),
      .s_csr_wdata(core_if.s_csr_wdata),
      .s_csr_rvalid(core_if.s_csr_rvalid),
      .s_csr_rdata(core_if.s_csr_rdata),
      .s_csr_error(core_if.s_csr_error),
      .m_err_irq(core_if.m_err_irq),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_asid(m_walk_asid),
      .s_walkr_valid(s_walkr_valid),
      .s_walkr_pte(s_walkr_pte),
      .s_walkr_level(s_walkr_level),
      .s_walkr_fault(s_walkr_fault),
      .m_creq_valid(m_creq_valid),
      .m_creq_ready(m_creq_ready),
      .m_creq_op(m_creq_op),
      .m_creq_id(m_creq_id),
      .m_creq_addr(m_creq_addr),
      .m_creq_size(m_creq_size),
      .m_creq_data(m_creq_data),
      .m_creq_mask(m_creq_mask),
      .s_cresp_valid(s_cresp_valid),
      .s_cresp_op(s_cresp_op),
      .s_cresp_id(s_cresp_id),
      .s_cresp_beat(s_cresp_beat),
      .s_cresp_state(s_cresp_state),
      .s_cresp_data(s_cresp_data),
      .s_csnp_valid(s_csnp_valid),
      .s_csnp_ready(s_csnp_ready),
      .s_csnp_op(s_csnp_op),
      .s_csnp_id(s_csnp_id),
      .s_csnp_addr(s_csnp_addr),
      .m_cwb_valid(m_cwb_valid),
      .m_cwb_ready(m_cwb_ready),
      .m_cwb_op(m_cwb_op),
      .m_cwb_id(m_cwb_id),
      .m_cwb_addr(m_cwb_addr),
      .m_cwb_beat(m_cwb_beat),
      .m_cwb_data(m_cwb_data)
  );

  bsk_l2_model u_l2 (
      .clk(clk),
      .rst_n(rst_n),
      .m_creq_valid(m_creq_valid),
      .m_creq_ready(m_creq_ready),
      .m_creq_op(m_creq_op),
      .m_creq_id(m_creq_id),
      .m_creq_addr(m_creq_addr),
      .m_creq_size(m_creq_size),
      .m_creq_data(m_creq_data),
      .m_creq_mask(m_creq_mask),
      .s_cresp_valid(s_cresp_valid),
      .s_cresp_op(s_cresp_op),
      .s_cresp_id(s_cresp_id),
      .s_cresp_beat(s_cresp_beat),
      .s_cresp_state(s_cresp_state),
      .s_cresp_data(s_cresp_data),
      .s_csnp_valid(s_csnp_valid),
      .s_csnp_ready(s_csnp_ready),
      .s_csnp_op(s_csnp_op),
      .s_csnp_id(s_csnp_id),
      .s_csnp_addr(s_csnp_addr),
      .m_cwb_valid(m_cwb_valid),
      .m_cwb_ready(m_cwb_ready),
      .m_cwb_op(m_cwb_op),
      .m_cwb_id(m_cwb_id),
      .m_cwb_addr(m_cwb_addr),
      .m_cwb_beat(m_cwb_beat),
      .m_cwb_data(m_cwb_data)
  );

  bsk_walker_model u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .s_satp(core_if.s_satp),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_asid(m_walk_asid),
      .s_walkr_valid(s_walkr_valid),
      .s_walkr_pte(s_walkr_pte),
      .s_walkr_level(s_walkr_level),
      .s_walkr_fault(s_walkr_fault)
  );

  // Cluster monitors of the directed tests
  int wb_open;
  int wb_open_max;
  longint snoops_wbb_full;
  longint snoops_in_replay;
  longint writebacks;
  bit in_replay;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_open <= 0;
    end else begin
      wb_open <= wb_open + int'(m_cwb_valid && m_cwb_ready && m_cwb_op == `BSK_CWB_WRITEBACK &&
                                !m_cwb_beat) - int'(s_cresp_valid && s_cresp_op == `BSK_CRSP_WB_ACK);
      if (m_cwb_valid && m_cwb_ready && m_cwb_op == `BSK_CWB_WRITEBACK && !m_cwb_beat)
        writebacks <= writebacks + 1;
      if (wb_open > wb_open_max) wb_open_max <= wb_open;
      if (s_csnp_valid && s_csnp_ready) begin
        if (wb_open >= `BSK_WBB_N) snoops_wbb_full <= snoops_wbb_full + 1;
        if (in_replay) snoops_in_replay <= snoops_in_replay + 1;
      end
    end
  end

  bsk_tb_knobs knobs;
  bsk_ref_model model;
  bsk_scoreboard sb;
  bsk_ref_observer observer;
  bsk_core_model core;
  bsk_mode_agent modes;
  bsk_mode_checker mode_check;

  // Cluster channels for the mode checks
  always @(posedge clk) begin
    if (rst_n && mode_check != null)
      mode_check.cluster_tick(m_creq_valid && m_creq_ready, m_creq_op, m_creq_id, m_creq_addr,
                              s_cresp_valid, s_cresp_op, s_cresp_id, s_cresp_beat,
                              m_cwb_valid && m_cwb_ready, m_cwb_op, m_cwb_addr, m_cwb_beat,
                              cycle_count);
  end

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Atomics monitors
  // A snoop of a reserved line may be held the specification's 64 cycles. Allow
  // 16 more from acceptance to answer for the lookup and the writeback channel.
  localparam longint SnoopHoldLimit = 64 + 16;
  int walks_open;
  longint walks_at_sfence;
  longint snoop_taken[$];
  longint snoop_wait_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      walks_open <= 0;
    end else begin
      walks_open <= walks_open + int'(m_walk_valid && m_walk_ready) - int'(s_walkr_valid);
    end
  end

  // SC ownership errors
  // The L2 model answers the ownership request of a performed SC's line with
  // Error. That SC must then trap with a store/AMO access fault at its address.
  longint sc_error_traps_expected;

  function automatic void sc_error_watch(bsk_tb_op op);
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    bsk_atomic_gen gen = core.source.atomics;
    if (l2.sc_error == 0) return;

    // Open the next round once its line has been in the L1 for 10 cycles
    if (core.gate_open < gen.sc_error_lines.size()) begin
      logic [47:0] line = gen.sc_error_lines[core.gate_open];
      if (l2.line_answered.exists(line) && cycle_count >= l2.line_answered[line] + 10)
        core.gate_open++;
    end

    // Name the line of the SC at the commit point once it is performed
    l2.sc_armed = op != null && op.is_sc() && core_if.m_cmt_performed;
    if (l2.sc_armed) l2.sc_line = {op.byte_pa[0][47:6], 6'd0};

    // Expect the fault of each SC whose request was answered so
    while (l2.sc_errored.size() > 0) begin
      logic [47:0] line = l2.sc_errored.pop_front();
      if (op == null || !op.is_sc() || {op.byte_pa[0][47:6], 6'd0} != line)
        tb_fail($sformatf("ownership request of line %h answered with Error, no SC of it performed",
                          line));
      op.fault = 1;
      op.cause = `BSK_CAUSE_ST_ACCESS;
      op.tval = op.va;
      op.tval_alt = op.va;
      sc_error_traps_expected++;
      $display("[tb] cycle %0d: ownership request of %s answered with Error", cycle_count,
               op.describe());
    end
  endfunction

  // Check the cluster traffic of the cycle against the operations at the commit point
  function automatic void watch_atomics();
    bsk_tb_op op;
    if (core.atomics == null || core.in_reset) return;
    if (m_creq_valid && m_creq_ready && m_creq_op == `BSK_CREQ_READ_NOSNOOP)
      core.atomics.unc_request(m_creq_addr, m_creq_size);
    op = core.atomics.op_at(core_if.m_cmt_lq_ptr);
    sc_error_watch(op);
    if (s_csnp_valid && core_if.m_cmt_performed && op != null &&
        s_csnp_addr == {op.byte_pa[0][47:6], 6'd0})
      core.atomics.snoops_while_performed++;
    if (core_if.m_rbq_valid && core_if.m_rbq_kind == `BSK_RBQ_REFETCH && walks_open != 0)
      walks_at_sfence++;

    // Time from a snoop's acceptance to its answer
    if (s_csnp_valid && s_csnp_ready) snoop_taken.push_back(cycle_count);
    if (m_cwb_valid && m_cwb_ready && !m_cwb_beat &&
        (m_cwb_op == `BSK_CWB_SNP_ACK || m_cwb_op == `BSK_CWB_SNP_DATA) &&
        snoop_taken.size() != 0) begin
      longint wait_cycles = cycle_count - snoop_taken.pop_front();
      if (wait_cycles > snoop_wait_max) snoop_wait_max = wait_cycles;
    end
  endfunction

  // Snoop answers of the hold test, by what each snoop met when it was taken
  // Kind 0 met nothing known, 1 a committed store of its line still to drain,
  // 2 a reserved line whose SC waits for the answer.
  localparam longint SnoopAnswerBound = 160;
  localparam longint ResvHoldReached = 40;
  longint hold_taken[$];
  longint hold_stalls[$];
  int hold_kind[$];
  logic [`BSK_SNP_ID_W-1:0] hold_id[$];
  logic [47:0] hold_resv_line;
  bit hold_resv_armed;
  longint hold_count[3];
  longint hold_longest[3];
  longint hold_resv_reached;

  // A committed store of the line that has not completed
  function automatic bit drain_pending(logic [47:0] line);
    bsk_atomic_gen gen = core.source.atomics;
    foreach (gen.drain_first[round]) begin
      int last = gen.drain_first[round] + HoldBurst;
      for (int prog = gen.drain_first[round]; prog < last; prog++) begin
        bsk_tb_op op = core.source.ops[prog];
        if ({op.byte_pa[0][47:6], 6'd0} != line || !core.committed_ssn.exists(prog)) continue;
        if (ssn_before(core.ssn_complete, core.committed_ssn[prog])) return 1;
      end
    end
    return 0;
  endfunction

  function automatic void watch_snoop_hold();
    string kinds[3] = '{"other", "drain", "reservation"};
    if (knobs.name != "snoop_hold" || core.in_reset) return;

    // Stalls of the writeback channel do not count against the bound
    if (m_cwb_valid && !m_cwb_ready) foreach (hold_stalls[i]) hold_stalls[i]++;

    // Classify each snoop as it is taken
    if (s_csnp_valid && s_csnp_ready) begin
      logic [47:0] line = {s_csnp_addr[47:6], 6'd0};
      int kind = 0;
      if (hold_resv_armed && line == hold_resv_line) kind = 2;
      else if (drain_pending(line)) kind = 1;
      hold_taken.push_back(cycle_count);
      hold_stalls.push_back(0);
      hold_kind.push_back(kind);
      hold_id.push_back(s_csnp_id);
    end

    // Time the first beat of each answer
    if (m_cwb_valid && m_cwb_ready && !m_cwb_beat &&
        (m_cwb_op == `BSK_CWB_SNP_ACK || m_cwb_op == `BSK_CWB_SNP_DATA)) begin
      int found = -1;
      foreach (hold_id[i]) begin
        if (found < 0 && hold_id[i] == m_cwb_id[`BSK_SNP_ID_W-1:0]) found = i;
      end
      if (found < 0)
        tb_fail($sformatf("snoop answer with id %0d, which no open snoop has", m_cwb_id));
      begin
        int kind = hold_kind[found];
        longint wait_cycles = cycle_count - hold_taken[found] - hold_stalls[found];
        hold_count[kind]++;
        if (wait_cycles > hold_longest[kind]) hold_longest[kind] = wait_cycles;
        if (kind == 2 && wait_cycles >= ResvHoldReached) hold_resv_reached++;
        $display("[tb] cycle %0d: %s snoop of line %h answered after %0d cycles", cycle_count,
                 kinds[kind], m_cwb_addr, wait_cycles);
        if (wait_cycles > SnoopAnswerBound)
          tb_fail($sformatf("%s snoop of line %h answered after %0d cycles, the bound is %0d",
                            kinds[kind], m_cwb_addr, wait_cycles, SnoopAnswerBound));
        if (kind == 2 && wait_cycles > SnoopHoldLimit)
          tb_fail($sformatf("snoop of reserved line %h held %0d cycles, the bound is %0d",
                            m_cwb_addr, wait_cycles, SnoopHoldLimit));
        hold_taken.delete(found);
        hold_stalls.delete(found);
        hold_kind.delete(found);
        hold_id.delete(found);
      end
    end
  endfunction

  // Stop a run whose oldest snoop never gets its answer
  // A held snoop is answered within the specification's bounds, far below
  // this limit, so a snoop this old means that the L1 and the L2 wait on
  // each other.
  localparam longint SnoopHangLimit = 5000;

  function automatic void watch_snoops();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    longint age;
    string state;
    if (core.in_reset || l2.snoop_open_shown < 0) return;
    if (l2.snoop_open_taken) state = "taken";
    else state = "not taken";
    age = bsk_mem_pkg::shared_mem().cycle - l2.snoop_open_shown;
    if (age > SnoopHangLimit)
      $fatal(1,
             "watchdog: snoop id %0d of line %012h %s, unanswered for %0d cycles at cycle %0d, %0d response beats %s, lq_commit %h",
             l2.snoop_open_id, l2.snoop_open_line, state,
             age, cycle_count, l2.responses_held,
             l2.withhold != 0 ? "withheld behind it" : "waiting", core.lq_commit);
  endfunction

  // Run one cycle of the core model
  task automatic step();
    @(negedge clk);
    core.cycle = cycle_count;
    if (modes != null) modes.before_drive();
    core.drive();
    #1;
    if (mode_check != null) mode_check.sample();
    if (modes != null) modes.sample();
    core.sample();
    watch_atomics();
    watch_snoop_hold();
    report_flushes();
    in_replay = core.rpl_expect.size() != 0;
    if (cycle_count > longint'(knobs.max_cycles))
      $fatal(
          1,
          "watchdog: cycle limit %0d reached, %0d loads committed",
          knobs.max_cycles,
          core.loads_committed
      );
    watch_snoops();
    if (!core.in_reset && cycle_count - core.last_progress > 20000) begin
      // Show the oldest operations that have not committed
      int shown = 0;
      foreach (core.window[i]) begin
        if (shown < 4 && !core.window[i].committed && !core.window[i].wrong_path) begin
          $display("[tb] waiting: %s", core.window[i].describe());
          shown++;
        end
      end
      foreach (core.window[i]) begin
        if (core.window[i].lq_ptr == core.lq_commit)
          $display("[tb] at lq_commit: %s committed %0b silent %0b wrong path %0b",
                   core.window[i].describe(), core.window[i].committed, core.window[i].silent,
                   core.window[i].wrong_path);
      end
      $display("[tb] ssn_verify %h ssn_complete %h performed %0b", core_if.m_cmt_ssn_verify,
               core_if.m_cmt_ssn_complete, core_if.m_cmt_performed);
      $display("[tb] L2: %0d response beats withheld, %0d requests in flight",
               bsk_mem_pkg::l2_config().responses_held, bsk_mem_pkg::l2_config().in_flight);
    end
    if (!core.in_reset && cycle_count - core.last_progress > 20000)
      $fatal(
          1,
          "watchdog: no commit for 20000 cycles at cycle %0d, lq_commit %h lq_tail %h",
          cycle_count,
          core.lq_commit,
          core.lq_tail
      );
  endtask

  logic [11:0] bad_csr[5] = '{12'h7C2, 12'h7BF, 12'h7CF, 12'h7E0, 12'h300};

  task automatic hold_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    core.in_reset = 1;
    repeat (cycles) begin
      core.cycle = cycle_count;
      core.drive();
      @(negedge clk);
    end
  endtask

  // Leave reset with traffic in the first cycle
  task automatic release_reset();
    rst_n = 1'b1;
    core.in_reset = 0;
    core.cycle = cycle_count;
    core.drive();
    #1;
    if (!core_if.s_disp_ready) $fatal(1, "s_disp_ready low in the first cycle after reset");
    core.sample();
  endtask

  // Reset in the middle of traffic
  task automatic reset_mid_traffic();
    $display("[tb] cycle %0d: reset with %0d loads committed", cycle_count, core.loads_committed);
    core.flush_final(1);
    hold_reset(4 + $urandom_range(8));
    model.restart();
    sb.last_instant = cycle_count;
    core.restart();
    release_reset();
    $display("[tb] cycle %0d: out of reset", cycle_count);
  endtask

  // Pull dirty lines out of the L1 through other-agent reads
  task automatic flush_l1();
    bit lines[bit [47:0]];
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    l2.agent_permille = 0;
    foreach (model.cells[addr]) lines[{model.cells[addr].addr[47:6], 6'd0}] = 1;
    foreach (lines[line]) l2.agent_read(line);
    $display("[tb] cycle %0d: reading %0d lines back", cycle_count, lines.num());
    while (l2.directed_ops.size() > 0) step();
    repeat (2000) step();
  endtask

  function automatic void check_image();
    int checked = 0;
    foreach (model.cells[addr]) begin
      logic [7:0] seen = bsk_mem_pkg::shared_mem().read_byte(48'(addr));
      logic [7:0] expected = model.cells[addr].mem_now();
      if (seen != expected)
        tb_fail($sformatf("final memory byte %h is %h, model has %h", addr, seen, expected));
      checked++;
    end
    $display("[tb] final image: %0d bytes match", checked);
  endfunction

  task automatic read_counters();
    for (int i = 0; i < `BSK_CNT_N; i++) core.csr_read(`BSK_CSR_CNT_BASE + 12'(i));
    wait_csr();
  endtask

  task automatic wait_csr();
    while (!core.csr_idle()) step();
  endtask

  // Read one CSR and return the value
  task automatic csr_read_now(logic [11:0] addr, output logic [63:0] value, input bit error = 0);
    core.csr_read(addr, error);
    wait_csr();
    value = core.csr_done[$].rdata;
  endtask

  task automatic csr_expect(logic [11:0] addr, logic [63:0] expected, string what);
    logic [63:0] value;
    csr_read_now(addr, value);
    if (value != expected)
      tb_fail($sformatf("CSR %h (%s) reads %h, expected %h", addr, what, value, expected));
    $display("[tb] cycle %0d: CSR %h (%s) = %h", cycle_count, addr, what, value);
  endtask

  // Reset values, read and write, unknown addresses
  task automatic csr_register_test();
    logic [63:0] value;
    $display("[tb] cycle %0d: CSR reset values", cycle_count);
    csr_expect(`BSK_CSR_MODE, 64'(`BSK_MODE_RESET), "mode");
    csr_expect(`BSK_CSR_STATUS, 64'(`BSK_MODE_RESET), "status");
    for (int i = 0; i < `BSK_CNT_N; i++)
      csr_expect(`BSK_CSR_CNT_BASE + 12'(i), 64'd0, $sformatf("counter %0d", i));

    $display("[tb] cycle %0d: counters take writes", cycle_count);
    for (int i = 0; i < `BSK_CNT_N; i++)
      core.csr_write(`BSK_CSR_CNT_BASE + 12'(i), 64'h0123_4567_0000_0000 + 64'(i * 17));
    wait_csr();
    for (int i = 0; i < `BSK_CNT_N; i++)
      csr_expect(`BSK_CSR_CNT_BASE + 12'(i), 64'h0123_4567_0000_0000 + 64'(i * 17), $sformatf(
                 "counter %0d", i));
    for (int i = 0; i < `BSK_CNT_N; i++) core.csr_write(`BSK_CSR_CNT_BASE + 12'(i), 64'd0);
    wait_csr();

    $display("[tb] cycle %0d: unknown addresses answer with error", cycle_count);
    foreach (bad_csr[i]) begin
      core.csr_read(bad_csr[i], 1);
      core.csr_write(bad_csr[i], 64'hFFFF, 1);
    end
    wait_csr();

    $display("[tb] cycle %0d: BUS_ERROR is clear and ignores a write of 1", cycle_count);
    core.csr_write(`BSK_CSR_STATUS, 64'd1 << 34);
    wait_csr();
    csr_expect(`BSK_CSR_STATUS, 64'(`BSK_MODE_RESET), "status");
    if (core_if.m_err_irq) tb_fail("m_err_irq high with BUS_ERROR clear");

    $display("[tb] cycle %0d: mode write with nothing in flight", cycle_count);
    core.csr_write(`BSK_CSR_MODE, 64'(`BSK_MODE_RESET) | 64'h1);
    core.marker_request = 1;
    wait_csr();
    csr_expect(`BSK_CSR_MODE, 64'(`BSK_MODE_RESET) | 64'h1, "mode");
    repeat (100) step();
    csr_read_now(`BSK_CSR_STATUS, value);
    if (value[31:0] != (32'(`BSK_MODE_RESET) | 32'h1) || value[32])
      tb_fail($sformatf(
              "status %h 100 cycles after a mode write of SSBD, expected %h",
              value,
              32'(`BSK_MODE_RESET) | 32'h1
              ));
    core.csr_write(`BSK_CSR_MODE, 64'(`BSK_MODE_RESET));
    core.marker_request = 1;
    wait_csr();
    repeat (100) step();
    csr_expect(`BSK_CSR_STATUS, 64'(`BSK_MODE_RESET), "status");
    csr_expect(`BSK_CSR_CNT_BASE + 12'd9, 64'd2, "cnt_mode");
  endtask

  function automatic longint counter(int index);
    int addr = int'(`BSK_CSR_CNT_BASE) + index;
    if (!core.csr_value.exists(addr)) return -1;
    return longint'(core.csr_value[addr]);
  endfunction

  function automatic string verdict(bit pass);
    return pass ? "PASS" : "MISS";
  endfunction

  // Count loads that lose their data bank, and L1 misses, while the
  // throughput window is open
  bit measuring;
  longint bank_conflicts;
  longint window_misses;
  longint window_replays[8];
  longint window_sta_waits;
  longint window_std_waits;
  longint window_disp_waits;
  longint window_writebacks;
  longint window_wbb_busy;
  longint window_reexec;
  always @(posedge clk) begin
    if (measuring && rst_n) begin
      window_sta_waits <= window_sta_waits + longint'(core_if.s_sta_valid && !core_if.s_sta_ready);
      window_std_waits <= window_std_waits + longint'(core_if.s_std_valid && !core_if.s_std_ready);
      window_disp_waits <= window_disp_waits +
          longint'(core_if.s_disp_valid != 0 && !core_if.s_disp_ready);
      window_writebacks <= window_writebacks +
          longint'(m_cwb_valid && m_cwb_ready && !m_cwb_beat && m_cwb_op == `BSK_CWB_WRITEBACK);
`ifndef BSK_GLS
      // Leave these out of the flat netlist, which keeps no unit hierarchy
      bank_conflicts <= bank_conflicts +
          longint'($countones(dut.u_l1d.s_lp_s3_rd_valid & ~dut.u_l1d.s_lp_s3_grant));
      window_misses <= window_misses + longint'(dut.u_l1d.l1_miss_count);
      window_wbb_busy <= window_wbb_busy + longint'($countones(dut.u_l1d.u_wbb.wbb_pending));
      window_reexec <= window_reexec + longint'(dut.u_csr.u_counters.ev_reexec);
`endif
    end
  end

  // Figures against the targets of the specification
  task automatic report_measures(longint start_cycle, longint start_loads, longint start_stores,
                                 longint end_cycle, longint end_loads, longint end_stores);
    real loads_rate;
    real stores_rate;
    longint reexec;
    real percent;

    if (knobs.stream && end_cycle > start_cycle) begin
      loads_rate  = real'(end_loads - start_loads) / real'(end_cycle - start_cycle);
      stores_rate = real'(end_stores - start_stores) / real'(end_cycle - start_cycle);
      case (knobs.name)
        "stream_store": begin
          $display("MEASURE: throughput_store stores_per_cycle %0.3f", stores_rate);
          $display("MEASURE: target 1 store per cycle: %s", verdict(stores_rate >= 0.95));
        end
        "miss_stream", "miss_stream_dirty": begin
          if (knobs.name == "miss_stream") begin
            $display("MEASURE: %s lines_per_cycle %0.3f", knobs.name, loads_rate);
          end else begin
            // Bound the dirty stream by the response channel and the buffer
            // Each line takes two Data beats and a WritebackAck on the response
            // channel, and holds a buffer entry for the mean holding time.
            real holding = window_writebacks == 0 ? 0.0 :
                real'(window_wbb_busy) / real'(window_writebacks);
            real buffer_bound = holding == 0.0 ? 0.0 : real'(`BSK_WBB_N) / holding;
            $display("MEASURE: %s lines_per_cycle %0.3f, bounds: response channel %0.3f, writeback buffer %0.3f (%0d entries held %0.1f cycles)",
                     knobs.name, loads_rate, 1.0 / 3.0, buffer_bound, `BSK_WBB_N, holding);
          end
          $display("MEASURE: target 1 line per 2 response beats: %s", verdict(loads_rate >= 0.475));
          $display("MEASURE: Writebacks in the window %0d", window_writebacks);
          $display("MEASURE: loads re-executed in the window %0d of %0d committed", window_reexec,
                   end_loads - start_loads);
        end
        "stream_table": begin
          $display("MEASURE: throughput_table loads_per_cycle %0.3f stores_per_cycle %0.3f",
                   loads_rate, stores_rate);
          $display("MEASURE: target 2 loads and 1 store per cycle: %s", verdict(
                   loads_rate >= 1.95 && stores_rate >= 0.95));
          $display("MEASURE: loads replayed for a bank or set change %0d, for an MSHR %0d",
                   window_replays[`BSK_WAKE_NOW], window_replays[`BSK_WAKE_MSHR]);
          $display("MEASURE: store stream waited %0d cycles on store address, %0d on store data, %0d on dispatch",
                   window_sta_waits, window_std_waits, window_disp_waits);
        end
        default: begin
          $display("MEASURE: %s loads_per_cycle %0.3f stores_per_cycle %0.3f",
                   knobs.random_lines ? "throughput_random" : "throughput_stream", loads_rate,
                   stores_rate);
          $display("MEASURE: target 2 loads and 1 store per cycle: %s", verdict(
                   loads_rate >= 1.95 && stores_rate >= 0.95));
        end
      endcase
      $display("MEASURE: loads that lost their data bank in the window %0d", bank_conflicts);
      $display("MEASURE: in the window: L1 misses %0d, replays NOW %0d STORE %0d COMPLETE %0d FILL %0d MSHR %0d",
               window_misses, window_replays[`BSK_WAKE_NOW], window_replays[`BSK_WAKE_STORE],
               window_replays[`BSK_WAKE_COMPLETE], window_replays[`BSK_WAKE_FILL],
               window_replays[`BSK_WAKE_MSHR]);
    end

    if (knobs.name == "load_to_use") begin
      longint best = -1;
      foreach (core.hit_latency[i]) begin
        if (best < 0 || core.hit_latency[i] < best) best = core.hit_latency[i];
      end
      $display("MEASURE: load_to_use_cycles %0d", best);
      $display("MEASURE: target 4 cycles: %s", verdict(best == 4));
    end

    reexec = counter(2);
    if (knobs.name == "alias") begin
      longint loads = counter(0);
      percent = loads <= 0 ? 0.0 : 100.0 * real'(reexec) / real'(loads);
      $display("MEASURE: reexec_rate cnt_load %0d cnt_rexe %0d %0.2f%%", loads, reexec, percent);
      $display("MEASURE: target under 3%%: %s", verdict(percent < 3.0));
    end
  endtask

  // Knobs of the L2 and walker models for each test
  function automatic void configure_models();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    if (knobs.agent_permille != 0) l2.agent_permille = int'(knobs.agent_permille);
    if (knobs.err_load_pct + knobs.err_store_pct != 0) begin
      l2.err_base = knobs.err_base;
      l2.err_size = 48'h2000;
    end
    case (knobs.name)
      "mshr_full", "reset_busy", "mshr_full_device": begin
        l2.lat_min = 300;
        l2.lat_short = 400;
        l2.lat_max = 500;
        l2.creq_ready_pct = 100;
      end
      "wbb_full": begin
        l2.lat_min = 10;
        l2.lat_short = 30;
        l2.wb_lat_max = 400;
        l2.cwb_ready_pct = 40;
      end
      "s1_cross", "uc_irq": begin
        l2.lat_min   = 300;
        l2.lat_short = 300;
        l2.lat_max   = 300;
      end
      "uc_rollback", "amo_miss_sbfull": begin
        l2.lat_min   = 200;
        l2.lat_short = 300;
        l2.lat_max   = 300;
      end
      "sfence_walk": begin
        bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
        l2.lat_min = 150;
        l2.lat_short = 250;
        l2.lat_max = 250;
        walker.lat_min = 300;
        walker.lat_max = 400;
      end
      "sfence_stale": begin
        bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
        l2.lat_min = 150;
        l2.lat_short = 250;
        l2.lat_max = 250;
        walker.stale = 1;
      end
      "amo_snoop": l2.snoop_send_pct = 100;
      default: ;
    endcase
    if (modes != null) modes.configure_models();
  endfunction

  function automatic bit prog_committed(int prog);
    return core.committed_ssn.exists(prog) || core.committed_lq.exists(prog);
  endfunction

  // Second review case S1: the other agent writes the first line of a half-drained
  // crossing store and then a flag, before the younger loads may verify
  task automatic run_s1_rounds();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    foreach (core.source.s1_store_prog[round]) begin
      int store_prog = core.source.s1_store_prog[round];
      logic [47:0] line = 48'h8030_0000 + 48'(256 * round);
      while (!(prog_committed(store_prog - 1) && core.ssn_complete == core.ssn_verify)) step();
      core.gate_open = 2 * round + 1;
      $display("[tb] cycle %0d: S1 round %0d, crossing store issued", cycle_count, round);
      while (!prog_committed(store_prog)) step();
      repeat (20) step();
      l2.agent_write(line + 56, 64'hA5A5_5A5A_0000_0000 + 64'(round), 8'hF0);
      l2.agent_write(48'h8030_1000, 64'h0F1A_6000 + 64'(round), 8'hFF);
      while (l2.directed_ops.size() != 0 || l2.agents_active != 0) step();
      $display("[tb] cycle %0d: S1 round %0d, line and flag written", cycle_count, round);
      repeat (5) step();
      core.gate_open = 2 * round + 2;
      while (!prog_committed(core.source.s1_load_prog[round])) step();
    end
  endtask

  // Wait for the other agents, with a limit
  task automatic wait_agents(string what);
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    longint start = cycle_count;
    while (l2.directed_ops.size() != 0 || l2.agents_active != 0) begin
      step();
      if (cycle_count - start > 5000) tb_fail({"other agent never finished: ", what});
    end
  endtask

  // Program index of the LR whose SC opens with a steal round
  function automatic int steal_round_lr(int round, int gate_base = 0);
    foreach (core.source.ops[i]) begin
      if (core.source.ops[i].is_lr() && core.source.ops[i].gate == 0 &&
          i + 1 < core.source.ops.size() && core.source.ops[i+1].is_sc() &&
          core.source.ops[i+1].gate == gate_base + round + 1)
        return i;
    end
    return -1;
  endfunction

  // Steal the reservation of each gated SC: the LR commits, another agent writes
  // the line, and only then may the SC issue
  task automatic run_steal_rounds();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    bsk_atomic_gen gen = core.source.atomics;
    foreach (gen.steal_lines[round]) begin
      int lr_prog = steal_round_lr(round);
      if (lr_prog < 0) tb_fail($sformatf("steal round %0d has no LR", round));

      // A failed loop SC of an earlier round puts its LR and SC into the program
      // again and moves this round's LR, so look it up again every cycle
      while (!prog_committed(lr_prog)) begin
        step();
        lr_prog = steal_round_lr(round);
      end
      $display("[tb] cycle %0d: round %0d, LR committed, stealing line %h", cycle_count, round,
               gen.steal_lines[round]);
      l2.agent_write(gen.steal_lines[round] + 48'(8 * (round % 8)), {$urandom(), $urandom()},
                     8'hFF);
      wait_agents("steal of a reserved line");
      core.gate_open = round + 1;
    end
  endtask

  // Snoop hold rounds: snoops of a line while its burst of stores drains, then
  // snoops of a reserved line that its SC leaves held to the end of the hold
  task automatic run_hold_rounds();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    bsk_atomic_gen gen = core.source.atomics;
    foreach (gen.drain_first[round]) begin
      int first = gen.drain_first[round];
      logic [47:0] line = gen.drain_lines[round];
      int sent = 0;

      // Let the warm-up stores complete, so that the burst drains into lines in M
      while (!(prog_committed(first - 1) && core.ssn_complete == core.ssn_verify)) step();
      core.gate_open = round + 1;
      while (!prog_committed(first)) step();
      repeat (round % 4) step();

      // Send snoops while stores of the line are still to drain
      while (sent < 3 && drain_pending(line)) begin
        if ((round + sent) % 2 == 0)
          l2.agent_write(line + 48'(8 * sent), {$urandom(), $urandom()}, 8'hFF);
        else l2.agent_read(line);
        sent++;
        wait_agents("snoop of a draining line");
      end
      $display("[tb] cycle %0d: drain round %0d, %0d snoops of line %h", cycle_count, round, sent,
               line);
      while (!prog_committed(first + HoldBurst)) step();
    end

    foreach (gen.steal_lines[round]) begin
      int lr_prog = steal_round_lr(round, gen.resv_gate_base);
      if (lr_prog < 0) tb_fail($sformatf("reservation round %0d has no LR", round));
      while (!prog_committed(lr_prog)) begin
        step();
        lr_prog = steal_round_lr(round, gen.resv_gate_base);
      end
      $display("[tb] cycle %0d: reservation round %0d, LR committed, snooping line %h", cycle_count,
               round, gen.steal_lines[round]);
      hold_resv_line  = gen.steal_lines[round];
      hold_resv_armed = 1;
      l2.agent_write(gen.steal_lines[round] + 48'(8 * (round % 8)), {$urandom(), $urandom()},
                     8'hFF);
      wait_agents("snoop of a reserved line");
      hold_resv_armed = 0;
      core.gate_open  = gen.resv_gate_base + round + 1;
    end
  endtask

  // SFENCE.VMA rounds: remap the pages once the older accesses have committed
  task automatic run_sfence_rounds();
    bsk_atomic_gen gen = core.source.atomics;
    foreach (gen.phase_end[round]) begin
      if (round == gen.phase_end.size() - 1) break;
      while (!prog_committed(gen.phase_end[round] - 1)) step();
      gen.remap(round + 1);
      $display("[tb] cycle %0d: SFENCE.VMA round %0d, pages remapped", cycle_count, round + 1);
      core.gate_open = round + 1;
    end
  endtask

  // Stale-walk rounds: the walk of the round's page is taken under the old
  // mapping, the page is remapped while the walk is held, and the reply comes
  // after the SFENCE.VMA flush
  int stale_flush_prog = -1;

  task automatic run_stale_rounds();
    bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
    bsk_atomic_gen gen = core.source.atomics;
    foreach (gen.phase_end[round]) begin
      longint start;
      int held_before = walker.held_walks;
      int released_before = walker.released_by_flush;
      if (round == gen.phase_end.size() - 1) break;
      while (!prog_committed(gen.phase_end[round] - 1)) step();
      walker.hold_armed = 1;
      core.gate_open = round + 1;
      start = cycle_count;
      while (walker.held_walks == held_before) begin
        step();
        if (cycle_count - start > 3000) tb_fail($sformatf("stale round %0d sent no walk", round + 1));
      end
      walker.hold_armed = 0;
      if (walker.last_vpn != gen.stale_va[round+1][63:12])
        tb_fail($sformatf("stale round %0d held a walk of VPN %h, not of the round's page",
                          round + 1, walker.last_vpn));
      gen.remap_stale(round + 1, 1);
      $display("[tb] cycle %0d: stale round %0d, walk held, page remapped", cycle_count, round + 1);
      while (walker.released_by_flush == released_before) begin
        step();
        if (cycle_count - start > 8000)
          tb_fail($sformatf("stale round %0d: the held walk was not released by a flush", round + 1));
      end
      $display("[tb] cycle %0d: stale round %0d, held walk released after the flush", cycle_count,
               round + 1);
    end
  endtask

  // Report each SFENCE.VMA flush to the walker model once the operation shows
  // performed, which is after its flush
  function automatic void report_flushes();
    bsk_tb_op op;
    if (knobs.name != "sfence_stale" || core.atomics == null || !core_if.m_cmt_performed) return;
    op = core.atomics.op_at(core_if.m_cmt_lq_ptr);
    if (op == null || !op.is_sfence() || op.prog == stale_flush_prog) return;
    stale_flush_prog = op.prog;
    bsk_mem_pkg::walker_config().flushes++;
  endfunction

  // Reservation refetch rounds: write the LR's bytes once the L2 has absorbed
  // the Writeback of its line, and note when each LR commits
  longint refetch_written[int];
  longint refetch_committed[int];

  function automatic void refetch_traffic();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    if (knobs.name != "resv_refetch" || modes == null) return;
    foreach (modes.refetch_lines[round]) begin
      logic [47:0] line = modes.refetch_lines[round];
      if (!refetch_written.exists(round) && l2.writeback_seen.exists(line)) begin
        l2.agent_write(48'(modes.refetch_va[round]), {$urandom(), $urandom()}, 8'hFF);
        refetch_written[round] = cycle_count;
        $display("[tb] cycle %0d: refetch round %0d, line %h written back, LR bytes written",
                 cycle_count, round, line);
      end
      if (!refetch_committed.exists(round) && prog_committed(modes.refetch_lr_prog[round]))
        refetch_committed[round] = cycle_count;
    end
  endfunction

  // An eviction and write of each kind must land before the LR commits
  function automatic void refetch_checks();
    int landed[2] = '{0, 0};
    int rounds[2] = '{0, 0};
    bsk_reservation reservation = core.atomics.reservation;
    foreach (modes.refetch_lines[round]) begin
      int kind = int'(modes.refetch_by_flush[round]);
      bit ahead = refetch_written.exists(round) && refetch_committed.exists(round) &&
          refetch_written[round] < refetch_committed[round];
      rounds[kind]++;
      landed[kind] += int'(ahead);
      $display("[tb] refetch round %0d (%s): line written at %0d, LR committed at %0d", round,
               kind != 0 ? "way disable " : "set pressure",
               refetch_written.exists(round) ? refetch_written[round] : -1,
               refetch_committed.exists(round) ? refetch_committed[round] : -1);
    end
    $display("[tb] covers: writes before the LR commit %0d of %0d by set pressure, %0d of %0d by way disable, SCs %0d succeeded %0d failed",
             landed[0], rounds[0], landed[1], rounds[1], reservation.sc_success,
             reservation.sc_fail);
    if (landed[0] == 0 || landed[1] == 0)
      tb_fail("no eviction and other-agent write landed before an LR committed, for one of the kinds");
  endfunction

  // Per-cycle traffic of the atomics tests
  int amo_snoop_due[int];
  longint contend_next;
  longint contend_writes;

  function automatic void atomic_traffic();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    bsk_tb_op op;
    if (core.atomics == null) return;

    // Contending agent on the loop line
    if (knobs.contend_gap != 0 && cycle_count >= contend_next && l2.directed_ops.size() == 0) begin
      l2.agent_write(core.source.atomics.contend_line + 48'(8 * $urandom_range(7)),
                     {$urandom(), $urandom()}, 8'h0F);
      contend_writes++;
      contend_next = cycle_count + longint'(knobs.contend_gap) +
          longint'($urandom_range(knobs.contend_gap));
    end

    // Snoop of an AMO's line a few cycles after it reaches the commit point, or
    // after it is performed in every other round
    if (knobs.name == "amo_snoop") begin
      op = core.atomics.op_at(core_if.m_cmt_lq_ptr);
      if (op != null && op.is_amo() && !amo_snoop_due.exists(op.prog)) begin
        int round = op.prog / 3;
        if (round % 2 == 0) amo_snoop_due[op.prog] = int'(cycle_count) + round % 8;
        else if (core_if.m_cmt_performed) amo_snoop_due[op.prog] = int'(cycle_count) + round % 4;
      end
      foreach (amo_snoop_due[prog]) begin
        if (amo_snoop_due[prog] == int'(cycle_count)) begin
          bsk_tb_op amo_op = core.source.ops[prog];
          l2.agent_write({amo_op.byte_pa[0][47:3], 3'd0}, {$urandom(), $urandom()}, 8'hFF);
        end
      end
    end
  endfunction

  // Snoops at the dirty lines of one set while they are evicted
  function automatic void wbb_agents();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    logic [47:0] line = 48'h8020_0140 + 48'(4096 * $urandom_range(11));
    if (cycle_count % 40 != 0 || l2.directed_ops.size() > 2) return;
    if ($urandom_range(1) == 0) l2.agent_read(line);
    else l2.agent_write(line + 48'(8 * $urandom_range(7)), {$urandom(), $urandom()}, 8'hFF);
  endfunction

  // Covers of the atomics tests
  function automatic void atomic_checks();
    bsk_atomic_core atomics = core.atomics;
    bsk_reservation reservation = atomics.reservation;
    atomics.report();
    if (model.tentative.size() != 0)
      tb_fail($sformatf(
              "%0d unit writes to bytes of a performed AMO or SC were never resolved",
              model.tentative.size()
              ));
    $display(
        "[tb] covers: snoops while performed %0d, walks open at SFENCE.VMA %0d, contending writes %0d, longest snoop hold %0d",
        atomics.snoops_while_performed, walks_at_sfence, contend_writes, snoop_wait_max);
    case (knobs.name)
      "atomic_random": begin
        bsk_atomic_gen gen = core.source.atomics;
        $display("[tb] covers: faulting atomics drawn %0d misaligned, %0d read-only PMP, %0d device, %0d page without W, %0d page with D clear, traps %0d, %0d of them page faults of an AMO or SC (%0d without W), context switches %0d",
                 gen.faults_drawn[0], gen.faults_drawn[1], gen.faults_drawn[2],
                 gen.faults_drawn[3], gen.faults_drawn[4], core.traps, core.atomic_page_traps,
                 core.atomic_read_only_traps, core.ctx_switches);
        if (knobs.atomic_fault_pct != 0 && (gen.faults_drawn[0] == 0 || gen.faults_drawn[1] == 0 ||
                                            gen.faults_drawn[2] == 0 || core.traps == 0))
          tb_fail("the random mix drew no faulting atomic of some kind, or trapped on none");
        if (knobs.vm_phase_permille != 0 && core.atomic_read_only_traps == 0)
          tb_fail("no AMO or SC to a page without write permission trapped");
        if (atomics.amo_committed == 0 || atomics.sc_committed == 0 || atomics.lr_committed == 0 ||
            atomics.unc_loads_committed == 0 || atomics.sfence_committed == 0 ||
            atomics.refetches == 0)
          tb_fail("the random mix committed no AMO, LR, SC, device load or SFENCE.VMA");
      end
      "sc_stolen": begin
        if (reservation.sc_fail < 6 || reservation.sc_success < 6)
          tb_fail($sformatf(
                  "%0d SCs failed and %0d succeeded, expected a failure and a success per round",
                  reservation.sc_fail,
                  reservation.sc_success
                  ));
        if (snoop_wait_max > SnoopHoldLimit)
          tb_fail($sformatf(
                  "a snoop was held off for %0d cycles, the bound is %0d",
                  snoop_wait_max,
                  SnoopHoldLimit
                  ));
      end
      "vm_fault_group": begin
        int expected = bsk_core_pkg::FaultGroupRounds * int'(knobs.fault_group);
        $display("[tb] covers: %0d traps of %0d faulting loads, woken loads held %0d cycles",
                 core.traps, expected, knobs.wake_hold);
        if (core.traps != expected)
          tb_fail($sformatf("%0d traps, every one of the %0d faulting loads must trap", core.traps,
                            expected));
      end
      "sc_error": begin
        bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
        $display("[tb] covers: %0d SC ownership requests answered with Error, %0d traps, SCs %0d failed %0d succeeded",
                 l2.sc_errors, core.traps, reservation.sc_fail, reservation.sc_success);
        if (l2.sc_errors != bsk_core_pkg::ScErrorRounds || core.traps < sc_error_traps_expected)
          tb_fail($sformatf(
                  "%0d of %0d SC ownership requests answered with Error and %0d traps",
                  l2.sc_errors,
                  bsk_core_pkg::ScErrorRounds,
                  core.traps
                  ));
        if (reservation.sc_fail < longint'(bsk_core_pkg::ScErrorRounds))
          tb_fail($sformatf("%0d SCs failed, the SCs after each fault must fail",
                            reservation.sc_fail));
      end
      "lrsc_contend":
      if (reservation.sc_success != 24 || contend_writes == 0)
        tb_fail($sformatf(
                "%0d of 24 LR/SC loops succeeded with %0d contending writes",
                reservation.sc_success,
                contend_writes
                ));
      "amo_snoop":
      if (atomics.amo_committed != 24 || atomics.snoops_while_performed == 0)
        tb_fail("no snoop met a performed AMO on its line");
      "uc_irq":
      if (atomics.irq_before == 0 || atomics.irq_after == 0 || atomics.unc_loads_committed != 8)
        tb_fail("no interrupt just before or just after a performed device load");
      "sfence_walk":
      if (atomics.refetches < 2 || walks_at_sfence == 0)
        tb_fail("no SFENCE.VMA refetch, or no walk in flight at a flush");
      "sfence_stale": begin
        bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
        $display("[tb] covers: held walks %0d, released by a flush %0d, stale replies %0d, translations checked at commit %0d",
                 walker.held_walks, walker.released_by_flush, walker.stale_replies,
                 core.translations_checked);
        if (atomics.refetches < 2 || walker.released_by_flush < 2 || walker.stale_replies < 2 ||
            walker.released_by_limit != 0)
          tb_fail("fewer than two stale replies after an SFENCE.VMA flush");
      end
      "amo_miss_sbfull":
      if (atomics.max_sb_backlog < `BSK_SB_N)
        tb_fail($sformatf(
                "at most %0d committed stores were ahead of an AMO, the store buffer holds %0d",
                atomics.max_sb_backlog,
                `BSK_SB_N
                ));
      "amo_fwd":
      if (atomics.amo_committed < 40 || reservation.sc_fail < 8)
        tb_fail("the trained AMO loop or the stolen SCs did not run");
      "snoop_hold": begin
        $display("[tb] covers: snoops answered %0d while their line drained (longest %0d cycles), %0d on a reserved line (longest %0d, %0d held %0d cycles or more), %0d others (longest %0d)",
                 hold_count[1], hold_longest[1], hold_count[2], hold_longest[2],
                 hold_resv_reached, ResvHoldReached, hold_count[0], hold_longest[0]);
        if (hold_taken.size() != 0)
          tb_fail($sformatf("%0d snoops never answered", hold_taken.size()));
        if (hold_count[1] == 0 || hold_count[2] < longint'(core.source.atomics.steal_lines.size()))
          tb_fail("no snoop met a draining line, or a reservation round sent no snoop");
        if (hold_resv_reached == 0)
          tb_fail($sformatf("no snoop of a reserved line was held %0d cycles or more",
                            ResvHoldReached));
      end
      "uc_rollback":
      if (atomics.perf_rollbacks == 0 || atomics.silent_performed == 0)
        tb_fail("no rollback while an operation was performed");
      default: ;
    endcase
  endfunction

  // Test-specific checks after the traffic
  task automatic final_checks();
    logic [63:0] status;
    $display(
        "[tb] covers: traps %0d fault results %0d context switches %0d fences %0d held loads %0d",
        core.traps, core.fault_results, core.ctx_switches, core.fences_committed,
        core.fence_held_loads);
    $display("[tb] covers: second-part faults %0d, with the tval of the part %0d",
             core.traps_second_part, core.tval_of_part);
    $display(
        "[tb] covers: MSHR wakes %0d, writebacks %0d, most open %0d, snoops with the buffer full %0d",
        core.mshr_wakes, writebacks, wb_open_max, snoops_wbb_full);
    $display("[tb] covers: rollbacks behind completed stores %0d, snoops during replay %0d",
             core.rollbacks_behind_complete, snoops_in_replay);

    // With every walk held, some walk must be released by a satp change
    if (knobs.vm_mode != 0 && $test$plusargs("walk_hold_all")) begin
      bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
      $display("[tb] covers: held walks %0d, released by satp %0d, by the limit %0d, stale replies %0d",
               walker.held_walks, walker.released_by_satp, walker.released_by_limit,
               walker.stale_replies);
      if (walker.released_by_satp == 0) tb_fail("no held walk was released by a satp change");
    end
    if (knobs.vm_mode != 0 && knobs.name != "sfence_walk" && knobs.name != "sfence_stale" &&
        knobs.name != "vm_fault_group" && (core.traps == 0 || core.ctx_switches < 2))
      tb_fail("translation test reached no trap or fewer than two context switches");
    if (bsk_mem_pkg::l2_config().fill_snoop_pct != 0) begin
      $display("[tb] covers: snoops right behind the last beat of their line %0d",
               bsk_mem_pkg::l2_config().fill_snoops);
      if (bsk_mem_pkg::l2_config().fill_snoops == 0)
        tb_fail("no snoop came right behind the last beat of its line");
    end
    if ($test$plusargs("vm_many_pages")) begin
      bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
      $display("[tb] covers: extra pages drawn %0d, walks %0d", core.source.extra_pages_drawn.size(),
               walker.walks);
      if (core.source.extra_pages_drawn.size() <= `BSK_DTLB_N)
        tb_fail("the capacity test drew no more pages than the DTLB holds");
    end
    if ($test$plusargs("vm_device_misalign")) begin
      $display("[tb] covers: misaligned device stores trapped %0d", core.device_misalign_traps);
      if (core.device_misalign_traps == 0) tb_fail("no misaligned device store trapped");
    end
    if ($test$plusargs("vm_pma_gap")) begin
      $display("[tb] covers: access faults in the PMA gap %0d", core.pma_gap_traps);
      if (core.pma_gap_traps == 0) tb_fail("no access to the page outside the PMA table trapped");
    end
    if (knobs.fence_pct != 0 && (core.fence_held_loads == 0 || model.unc_seen == 0))
      tb_fail("fence test held no load behind a fence or sent no device write");
    if (knobs.check_mshr_wake && core.mshr_wakes == 0)
      tb_fail("no load was told to wait for a free MSHR");
    if (knobs.name == "mshr_full_device") begin
      $display("[tb] covers: device loads performed with no MSHR free %0d, device writes %0d",
               core.atomics.unc_performed_mshr_busy, model.unc_seen);
      if (core.atomics.unc_performed_mshr_busy == 0)
        tb_fail("no device load was performed while every MSHR was busy");
    end
    if (knobs.check_wbb && wb_open_max < `BSK_WBB_N)
      tb_fail($sformatf(
              "at most %0d writebacks were open, the buffer holds %0d", wb_open_max, `BSK_WBB_N));
    if (knobs.name == "replay_snoop" && (core.rollbacks_behind_complete == 0 ||
                                         snoops_in_replay == 0))
      tb_fail("no rollback behind completed stores with a snoop during replay");
    if (knobs.name == "s1_cross" && model.early_visible == 0)
      tb_fail("no crossing store was shown by the L1 before it completed");
    if (core.atomics != null) atomic_checks();
    if (knobs.name == "resv_refetch") refetch_checks();

    // A dropped store sets BUS_ERROR, which holds m_err_irq until written with 1
    if (knobs.err_store_pct != 0) begin
      csr_read_now(`BSK_CSR_STATUS, status);
      $display("[tb] cycle %0d: status %h, m_err_irq %0d, %0d stores dropped", cycle_count, status,
               core_if.m_err_irq, model.stores_dropped);
      if (model.stores_dropped == 0) tb_fail("no store was dropped on an ownership error");
      if (!status[34] || !core_if.m_err_irq)
        tb_fail("BUS_ERROR or m_err_irq low after a dropped store");
      core.csr_write(`BSK_CSR_STATUS, 64'(status[31:0]) | (64'd1 << 34));
      wait_csr();
      csr_read_now(`BSK_CSR_STATUS, status);
      if (status[34] || core_if.m_err_irq) tb_fail("BUS_ERROR not cleared by a write of 1");
    end
    if (knobs.err_load_pct != 0 && core.traps == 0) tb_fail("no load faulted on an L2 error");
  endtask

  initial begin : main
    automatic string test_name;
    automatic logic [63:0] mode_first;
    automatic longint start_cycle = 0;
    automatic longint start_loads = 0;
    automatic longint start_stores = 0;
    automatic longint end_cycle = 0;
    automatic longint end_loads = 0;
    automatic longint end_stores = 0;
    automatic bit reset_done = 0;
    automatic longint total_loads = 0;
    automatic longint total_stores = 0;
    automatic longint progress = 0;
    automatic longint total_progress = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    knobs = new();
    if (base_test(test_name) != "") begin
      knobs.setup(base_test(test_name));
      tune_knobs(knobs, test_name);
    end else knobs.setup(test_name);
    model = new();
    sb = new(model);
    observer = new(model);
    bsk_mem_pkg::shared_mem().add_observer(observer);
    core = new(core_if, knobs, model, sb);
    if (base_test(test_name) != "") begin
      modes = new(core_if, core, knobs, test_name);
      core.hooks = modes;
      modes.build();

      // Place an extra mode write ahead of the first operation, or give a test's
      // own write there the way mask and MSHR cap of the extra one
      if ($value$plusargs("mode_first=%h", mode_first)) begin
        if (modes.plan.exists(0)) begin
          bsk_mode_write first;
          first = modes.plan[0];
          first.value[`BSK_MODE_WAY_EN] = mode_first[`BSK_MODE_WAY_EN];
          first.value[`BSK_MODE_MSHR_CAP] = mode_first[`BSK_MODE_MSHR_CAP];
        end else begin
          void'(modes.add_write(0, mode_first));
          modes.order.push_front(modes.order.pop_back());
        end
        $display("[modes] mode %h written before traffic", mode_first);
      end
      mode_check = new(core_if, core, modes, model, knobs, test_name);

      // Refuse a reset in mid-traffic, because the mode model does not follow one
      if (knobs.reset_mid) tb_fail("+reset_mid is not supported by the mode tests");
    end

    rst_n = 1'b0;
    core.in_reset = 1;
    core.drive_idle();
    hold_reset(8);
    release_reset();
    configure_models();
    if (knobs.name == "csr_regs") csr_register_test();
    $display("[tb] cycle %0d: traffic starts", cycle_count);
    if (knobs.name == "s1_cross") run_s1_rounds();
    if (knobs.name == "sc_stolen" || knobs.name == "amo_fwd") run_steal_rounds();
    if (knobs.name == "sfence_walk") run_sfence_rounds();
    if (knobs.name == "snoop_hold") run_hold_rounds();
    if (knobs.name == "sfence_stale") run_stale_rounds();

    total_loads = 0;
    for (int i = 0; i < knobs.ops; i++) total_loads += longint'(core.source.get(i).is_load());
    for (int i = 0; i < knobs.ops; i++) total_stores += longint'(core.source.get(i).is_store());
    total_progress = (total_loads > 0) ? total_loads : total_stores;

    // Main traffic
    while (!core.idle() || (modes != null && !modes.idle())) begin
      step();
      if (cycle_count % 1000 == 0)
        $display(
            "[tb] cycle %0d: dispatched %0d/%0d, loads %0d stores %0d committed, rollbacks %0d",
            cycle_count,
            core.next_prog,
            knobs.ops,
            core.loads_committed,
            core.stores_verified,
            core.rollbacks
        );
      if (knobs.csr_poll && cycle_count % 500 == 0) begin
        core.csr_read(`BSK_CSR_CNT_BASE);
        core.csr_read(`BSK_CSR_CNT_BASE + 12'd2);
      end
      if (knobs.check_wbb) wbb_agents();
      atomic_traffic();
      refetch_traffic();
      if (knobs.reset_mid && !reset_done && core.loads_committed > total_loads / 3) begin
        reset_done = 1;
        reset_mid_traffic();
      end
      // Measure by loads, or by stores in a store-only program
      progress = (total_loads > 0) ? core.loads_committed : core.stores_verified;
      if (start_cycle == 0 && progress >= total_progress * 4 / 10) begin
        start_cycle  = cycle_count;
        start_loads  = core.loads_committed;
        start_stores = core.stores_verified;
        measuring    = 1;
        foreach (window_replays[k]) window_replays[k] = -core.replays_by_wake[k];
      end
      if (end_cycle == 0 && progress >= total_progress * 9 / 10) begin
        end_cycle  = cycle_count;
        end_loads  = core.loads_committed;
        end_stores = core.stores_verified;
        measuring  = 0;
        foreach (window_replays[k]) window_replays[k] += core.replays_by_wake[k];
      end
    end
    core.flush_final(1);
    $display("[tb] cycle %0d: program done, %0d loads and %0d stores committed, %0d rollbacks",
             cycle_count, core.loads_committed, core.stores_verified, core.rollbacks);

    // Drain and compare memory
    if (mode_check != null) mode_check.mark_readback();
    flush_l1();
    if (!model.drained()) tb_fail("committed stores never completed");
    check_image();

    read_counters();

    // Check against Spike's trace and image
    if (core.source.spike != null) core.source.spike.finish(core);

    if (!knobs.reset_mid) begin
      // A committed FENCE may count as a load or not. The atomics tests count every
      // LQ operation that lq_commit passes.
      automatic longint others = core.fences_committed;
      automatic longint least = core.loads_committed;
      if (core.atomics != null) begin
        others += core.atomics.lr_committed + core.atomics.sc_committed +
            core.atomics.amo_committed + core.atomics.sfence_committed;
        least = core.loads_committed + others;
      end
      if (counter(0) < least || counter(0) > core.loads_committed + others)
        tb_fail($sformatf(
                "cnt_load %0d, %0d loads and %0d fences and atomics committed",
                counter(
                    0
                ),
                core.loads_committed,
                others
                ));
      if (counter(10) != core.stores_verified)
        tb_fail($sformatf("cnt_stor %0d, %0d stores committed", counter(10), core.stores_verified));
    end
    final_checks();
    if (modes != null) modes.report();
    if (mode_check != null) mode_check.final_checks();
    if (modes != null) modes.verdict();
    sb.report();
    $display("[tb] issues %0d, replays %0d, silent loads %0d, rollback requests %0d", core.issues,
             core.replays, core.silent_loads, core.rbq_seen);
    report_measures(start_cycle, start_loads, start_stores, end_cycle, end_loads, end_stores);
    $display("TEST PASSED");
    $finish;
  end

endmodule
