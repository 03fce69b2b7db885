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

  // Cluster traffic and LQ turnover counts
  logic [`BSK_LQ_PTR_W-1:0] lq_commit_seen;
  logic [`BSK_LQ_PTR_W-1:0] lq_commit_step;
  longint lq_passed = 0;
  longint snoops_taken = 0;
  longint fills_taken = 0;
  longint error_answers = 0;
  longint writebacks_taken = 0;
  longint errors_with_writeback = 0;
  longint errors_with_snoop = 0;

  assign lq_commit_step = core_if.m_cmt_lq_ptr - lq_commit_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      lq_commit_seen <= '0;
    end else begin
      lq_passed <= lq_passed + longint'(lq_commit_step);
      lq_commit_seen <= core_if.m_cmt_lq_ptr;
      if (s_csnp_valid && s_csnp_ready) snoops_taken <= snoops_taken + 1;
      if (s_cresp_valid && s_cresp_op == `BSK_CRSP_DATA && !s_cresp_beat)
        fills_taken <= fills_taken + 1;
      if (s_cresp_valid && s_cresp_op == `BSK_CRSP_ERROR) begin
        error_answers <= error_answers + 1;
        if (wb_open > 0) errors_with_writeback <= errors_with_writeback + 1;
        if (bsk_mem_pkg::l2_config().snoop_open_shown >= 0)
          errors_with_snoop <= errors_with_snoop + 1;
      end
      if (m_cwb_valid && m_cwb_ready && m_cwb_op == `BSK_CWB_WRITEBACK && !m_cwb_beat)
        writebacks_taken <= writebacks_taken + 1;
    end
  end

  // Time each line fill from its last Data beat to its fill wake
  // The fill wakes of other MSHRs in between count the lines installed ahead of
  // it. Fills are kept apart by kind: ReadShared, other ownership requests, and
  // ownership requests for the line of a committed store that has not
  // completed, which are those of a drain lane.
  localparam int ClIds = 1 << `BSK_CL_ID_W;
  longint fill_beat_at[ClIds];
  longint fill_beat_wakes[ClIds];
  bit fill_beat_open[ClIds];
  int fill_kind_by_id[ClIds];
  int fill_beat_kind[ClIds];
  longint fill_wakes_seen = 0;
  longint fill_wait_max[3] = '{-1, -1, -1};
  longint fill_wait_passed[3];
  string fill_wait_at[3] = '{"none", "none", "none"};
  longint fills_timed[3] = '{0, 0, 0};
  longint wbb_full_cycles = 0;
  longint owner_requests = 0;
  longint drain_requests = 0;

  function automatic bit committed_store_line(logic [`BSK_PA_W-1:0] line);
    foreach (core.window[i]) begin
      bsk_tb_op op = core.window[i];
      if (op.is_store() && op.committed && !op.wrong_path &&
          ssn_before(core.ssn_complete, op.ssn) && op.va[47:6] == line[47:6])
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (fill_beat_open[i]) fill_beat_open[i] = 0;
    end else begin
      if (m_creq_valid && m_creq_ready) begin
        fill_kind_by_id[m_creq_id] = 0;
        if (m_creq_op == `BSK_CREQ_READ_UNIQUE || m_creq_op == `BSK_CREQ_CLEAN_UNIQUE) begin
          owner_requests++;
          fill_kind_by_id[m_creq_id] = 1;
          if (starve_test() && committed_store_line(m_creq_addr)) begin
            drain_requests++;
            fill_kind_by_id[m_creq_id] = 2;
          end
        end
      end
      if (core_if.m_wake_fill_valid) begin
        int id;
        int kind;
        longint waited;
        id = int'(core_if.m_wake_fill_mshr);
        if (fill_beat_open[id]) begin
          kind = fill_beat_kind[id];
          waited = cycle_count - fill_beat_at[id];
          fills_timed[kind]++;
          if (waited > fill_wait_max[kind]) begin
            fill_wait_max[kind] = waited;
            fill_wait_passed[kind] = fill_wakes_seen - fill_beat_wakes[id];
            fill_wait_at[kind] = $sformatf("MSHR %0d, cycles %0d to %0d", id, fill_beat_at[id],
                                           cycle_count);
          end
          fill_beat_open[id] = 0;
        end
        fill_wakes_seen++;
      end
      if (s_cresp_valid && s_cresp_op == `BSK_CRSP_DATA && s_cresp_beat) begin
        fill_beat_at[s_cresp_id] = cycle_count;
        fill_beat_wakes[s_cresp_id] = fill_wakes_seen;
        fill_beat_kind[s_cresp_id] = fill_kind_by_id[s_cresp_id];
        fill_beat_open[s_cresp_id] = 1;
      end
`ifndef BSK_GLS
      if ($countones(dut.u_l1d.u_wbb.wbb_pending) == `BSK_WBB_N) wbb_full_cycles++;
`endif
    end
  end

  // Record the cycle of every completed ReadShared fill
  // The response carries only the MSHR index, so the opcode is kept per index
  // from the accepted request.
  logic [`BSK_CREQ_W-1:0] request_op_by_id[1 << `BSK_CL_ID_W];
  longint load_fill_cycles[$];
  longint total_loads_measured;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_creq_valid && m_creq_ready) request_op_by_id[m_creq_id] <= m_creq_op;
      if (s_cresp_valid && s_cresp_op == `BSK_CRSP_DATA && s_cresp_beat &&
          request_op_by_id[s_cresp_id] == `BSK_CREQ_READ_SHARED)
        load_fill_cycles.push_back(cycle_count);
    end
  end

  // Print every cluster transfer with +cluster_trace
  bit cluster_trace;
  initial cluster_trace = $test$plusargs("cluster_trace");

  always @(posedge clk) begin
    if (rst_n && cluster_trace) begin
      if (m_creq_valid && m_creq_ready)
        $display("[cl] %0d: request op %0d id %0d addr %012h", cycle_count, m_creq_op, m_creq_id,
                 m_creq_addr);
      if (s_cresp_valid)
        $display("[cl] %0d: response op %0d id %0d beat %0d state %0d", cycle_count, s_cresp_op,
                 s_cresp_id, s_cresp_beat, s_cresp_state);
      if (s_csnp_valid && s_csnp_ready)
        $display("[cl] %0d: snoop op %0d id %0d addr %012h", cycle_count, s_csnp_op, s_csnp_id,
                 s_csnp_addr);
      if (m_cwb_valid && m_cwb_ready)
        $display("[cl] %0d: writeback op %0d id %0d addr %012h beat %0d", cycle_count, m_cwb_op,
                 m_cwb_id, m_cwb_addr, m_cwb_beat);
      if (core_if.m_wake_fill_valid)
        $display("[cl] %0d: fill wake mshr %0d", cycle_count, core_if.m_wake_fill_mshr);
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

  // Line events and cluster messages of the eviction ordering lines
  // The log keeps the kind, the line and the cycle of each event in the
  // ordering region, and the rounds search it.
  localparam int OrderRowWrite = 0;
  localparam int OrderWritebackShown = 1;
  localparam int OrderWritebackDone = 2;
  localparam int OrderSnoopTaken = 3;
  localparam int OrderRequest = 4;
  localparam int OrderLineEvent = 5;
  int order_log_kind[$];
  logic [47:0] order_log_line[$];
  longint order_log_cycle[$];

  function automatic bit order_region(logic [47:0] addr);
    return addr[47:20] == 28'h0000_808;
  endfunction

  always @(posedge clk) begin
    if (rst_n && knobs != null && knobs.name == "order_evict") begin
      if (m_cwb_valid && m_cwb_op == `BSK_CWB_WRITEBACK && order_region(m_cwb_addr) &&
          (m_cwb_ready || !m_cwb_beat)) begin
        order_log_kind.push_back(m_cwb_beat ? OrderWritebackDone : OrderWritebackShown);
        order_log_line.push_back({m_cwb_addr[47:6], 6'd0});
        order_log_cycle.push_back(cycle_count);
      end
      if (s_csnp_valid && s_csnp_ready && order_region(s_csnp_addr)) begin
        order_log_kind.push_back(OrderSnoopTaken);
        order_log_line.push_back({s_csnp_addr[47:6], 6'd0});
        order_log_cycle.push_back(cycle_count);
      end
      if (m_creq_valid && m_creq_ready && order_region(m_creq_addr)) begin
        order_log_kind.push_back(OrderRequest);
        order_log_line.push_back({m_creq_addr[47:6], 6'd0});
        order_log_cycle.push_back(cycle_count);
      end
`ifndef BSK_GLS
      if (dut.u_ssbf.s_rw_valid && order_region({dut.u_ssbf.s_rw_line, 6'd0})) begin
        order_log_kind.push_back(OrderRowWrite);
        order_log_line.push_back({dut.u_ssbf.s_rw_line, 6'd0});
        order_log_cycle.push_back(cycle_count);
      end
      if (dut.u_l1d.m_ev_valid && order_region({dut.u_l1d.m_ev_line, 6'd0})) begin
        order_log_kind.push_back(OrderLineEvent);
        order_log_line.push_back({dut.u_l1d.m_ev_line, 6'd0});
        order_log_cycle.push_back(cycle_count);
      end
`endif
    end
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

  // Cycles without a commit before the watchdog stops the run
  longint commit_limit = 20000;
  initial void'($value$plusargs("commit_limit=%d", commit_limit));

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
    if (starve_test() && (cycle_count > longint'(knobs.max_cycles) ||
                          (!core.in_reset && cycle_count - core.last_progress > commit_limit)))
      report_starvation();
    if (cycle_count > longint'(knobs.max_cycles))
      $fatal(
          1,
          "watchdog: cycle limit %0d reached, %0d loads committed",
          knobs.max_cycles,
          core.loads_committed
      );
    watch_snoops();
    if (!core.in_reset && cycle_count - core.last_progress > commit_limit) begin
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
    if (!core.in_reset && cycle_count - core.last_progress > commit_limit)
      $fatal(
          1,
          "watchdog: no commit for %0d cycles at cycle %0d, lq_commit %h lq_tail %h",
          commit_limit,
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
  // A rollback is held off in that cycle, because the core may not dispatch beside one
  task automatic release_reset();
    rst_n = 1'b1;
    core.in_reset = 0;
    core.cycle = cycle_count;
    core.reset_exit = 1;
    core.drive();
    core.reset_exit = 0;
    #1;
    if (!core_if.s_disp_ready) $fatal(1, "s_disp_ready low in the first cycle after reset");
    core.sample();
  endtask

  // Reset in the middle of traffic
  task automatic reset_mid_traffic();
    $display("[tb] cycle %0d: reset with %0d loads committed", cycle_count, core.loads_committed);
    core.flush_final(1);
    if (core.reset_one_cycle) hold_reset(1);
    else hold_reset(4 + $urandom_range(8));
    model.restart();
    sb.last_instant = cycle_count;
    core.restart();
    release_reset();
    $display("[tb] cycle %0d: out of reset", cycle_count);
  endtask

  // Resets under cluster traffic
  // Each reset waits for its own kind of moment on the cluster port and takes
  // the next cycle after ResetWaitLimit cycles without one.
  localparam int ResetKinds = 4;
  localparam int ResetWaitLimit = 4000;
  int resets_done;
  int resets_late;
  int reset_hits[ResetKinds];
  int reset_after_prog = 300;
  longint reset_armed_at = -1;
  longint dropped_at_reset;

  function automatic string reset_kind_name(int kind);
    case (kind)
      0: return "writeback open";
      1: return "snoop open";
      2: return "Error answer";
      default: return "fill beat";
    endcase
  endfunction

  function automatic bit reset_moment(int kind);
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    case (kind)
      0: return wb_open > 0 && l2.in_flight > 0;
      1: return l2.snoop_open_shown >= 0 && l2.in_flight > 0;
      2: return s_cresp_valid && s_cresp_op == `BSK_CRSP_ERROR;
      default: return s_cresp_valid && s_cresp_op == `BSK_CRSP_DATA && !s_cresp_beat;
    endcase
  endfunction

  task automatic reset_under_traffic();
    int kind = resets_done % ResetKinds;
    bit hit;
    string late;
    if (core.next_prog < reset_after_prog) return;
    if (reset_armed_at < 0) reset_armed_at = cycle_count;
    hit = reset_moment(kind);
    if (!hit && cycle_count - reset_armed_at < longint'(ResetWaitLimit)) return;

    // Reset in the next cycle, while the transfer seen now is taken
    if (hit) reset_hits[kind]++;
    else resets_late++;
    late = hit ? "" : " (not met, late)";
    $display("[tb] cycle %0d: reset %0d on %s%s, %0d requests and %0d writebacks open", cycle_count,
             resets_done + 1, reset_kind_name(kind), late, bsk_mem_pkg::l2_config().in_flight,
             wb_open);
    resets_done++;
    dropped_at_reset = model.stores_dropped;
    reset_mid_traffic();

    // Drop the snoops that the reset took away, so that answer times pair up
    snoop_taken.delete();
    reset_after_prog = core.next_prog + 300 + $urandom_range(500);
    reset_armed_at = -1;

    // End the program 1,000 operations after the last reset
    if (resets_done == int'(knobs.resets)) knobs.ops = core.next_prog + 1000;
  endtask

  // Resets at random cycles, 200 to 1,200 cycles apart
  int reset_random;
  int reset_random_done;
  longint reset_random_at = -1;

  task automatic reset_at_random();
    if (reset_random_at < 0) reset_random_at = cycle_count + 200 + longint'($urandom_range(1000));
    if (cycle_count < reset_random_at) return;
    reset_random_done++;
    $display("[tb] cycle %0d: random reset %0d of %0d", cycle_count, reset_random_done, reset_random);
    reset_mid_traffic();
    reset_random_at = -1;
  endtask

  function automatic void reset_checks();
    $display("[tb] covers: resets %0d, on writeback open %0d, snoop open %0d, Error answer %0d, fill beat %0d, late %0d",
             resets_done, reset_hits[0], reset_hits[1], reset_hits[2], reset_hits[3], resets_late);
    $display("[tb] covers: fills %0d, writebacks %0d, snoops %0d, Error answers %0d", fills_taken,
             writebacks_taken, snoops_taken, error_answers);
    $display("[tb] covers: Error answers with a Writeback open %0d, with a snoop open %0d",
             errors_with_writeback, errors_with_snoop);
    if (errors_with_writeback == 0 || errors_with_snoop == 0)
      tb_fail("no Error answer came while a Writeback or a snoop was open");
    if (resets_done < int'(knobs.resets))
      tb_fail($sformatf("%0d resets planned, %0d made", knobs.resets, resets_done));
    for (int kind = 0; kind < ResetKinds; kind++)
    if (reset_hits[kind] == 0)
      tb_fail({"no reset landed on its moment: ", reset_kind_name(kind)});
  endfunction

  // LQ turnover, evictions, snoops and way flushes of the ordering test
  // About two operations in three take an LQ entry, so the program must wrap
  // lq_commit at least once per 500 operations.
  function automatic void order_random_checks();
    longint wraps = lq_passed / `BSK_LQ_N;
    longint wraps_min = longint'(knobs.ops / 500);
    $display("[tb] covers: LQ entries passed %0d (%0d wraps), fills %0d, writebacks %0d, snoops %0d, way flushes %0d",
             lq_passed, wraps, fills_taken, writebacks_taken, snoops_taken, modes.flushes);
    if (wraps < wraps_min)
      tb_fail($sformatf("lq_commit wrapped %0d times, fewer than %0d", wraps, wraps_min));
    if (writebacks_taken == 0 || snoops_taken == 0 || modes.flushes == 0)
      tb_fail("no writeback, no snoop or no way flush in the ordering mix");

    // Check the SC results when the mix has LR/SC pairs
    if (core.atomics != null) begin
      bsk_reservation reservation = core.atomics.reservation;
      $display("[tb] covers: SCs succeeded %0d, failed %0d", reservation.sc_success,
               reservation.sc_fail);
      if (knobs.lrsc_pct != 0 && reservation.sc_success == 0)
        tb_fail("no SC succeeded in the ordering mix");
    end
  endfunction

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

    // Read the delayed-load counter, which lies outside the block of the others
    if (knobs.name == "counters" || knobs.name == "pred_sets") core.csr_read(CsrCntDlay);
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

  // Write WAY_EN while dispatch is held at the first operation
  bsk_start_hold start_hold;
  task automatic write_way_en();
    logic [63:0] value = 64'(`BSK_MODE_RESET);
    logic [63:0] status;
    value[`BSK_MODE_WAY_EN] = knobs.way_en;
    core.csr_write(`BSK_CSR_MODE, value);
    core.marker_request = 1;
    wait_csr();
    // Wait for the flush of the disabled ways
    repeat (10) step();
    for (int polls = 0; polls < 1000; polls++) begin
      csr_read_now(`BSK_CSR_STATUS, status);
      if (!status[33]) break;
      repeat (20) step();
    end
    if (status[`BSK_MODE_WAY_EN] != knobs.way_en || status[32] || status[33])
      tb_fail($sformatf("status %h after the write of WAY_EN %h", status, knobs.way_en));
    start_hold.hold = 0;
    core.hooks = null;
    $display("[tb] cycle %0d: WAY_EN %h written before traffic", cycle_count, knobs.way_en);
  endtask

  // Name to the L2 model the line of the oldest load that has no value yet
  function automatic void chase_oldest_load();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    l2.chase_valid = 0;
    foreach (core.window[i]) begin
      bsk_tb_op op = core.window[i];
      if (op.wrong_path || op.committed || !op.is_load() || op.have_value) continue;
      l2.chase_line = {op.va[47:6], 6'd0};
      l2.chase_valid = 1;
      return;
    end
  endfunction

  function automatic bit starve_test();
    return knobs.name == "starve_set" || knobs.name == "starve_wbb";
  endfunction

  // Figures of the starvation probes
  // No bound on these waits is given in the interface specification, so they
  // are printed and only the watchdog fails the test.
  function automatic void report_starvation();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    $display("MEASURE: longest load wait %0d cycles from first issue to DATA, %0d REPLAY results, %0d with wake FILL, %0d other loads given DATA meanwhile (%s)",
             core.load_wait_max, core.load_wait_replays, core.load_wait_fills,
             core.load_wait_others, core.load_wait_op);
    $display("MEASURE: most FILL replays of one load %0d, waiting %0d cycles (%s)",
             core.fill_replays_max, core.fill_replays_wait, core.fill_replays_op);
    if (knobs.watch_prog >= 0)
      $display("MEASURE: watched load prog %0d waited %0d cycles, %0d REPLAY results, %0d with wake FILL",
               knobs.watch_prog, core.watch_wait, core.watch_replays, core.watch_fills);
    foreach (core.window[i]) begin
      bsk_tb_op op = core.window[i];
      if (op.wrong_path || !op.is_load() || op.have_value || !core.load_first_issue.exists(op.dseq))
        continue;
      $display("MEASURE: load still waiting %0d cycles since its first issue, %0d REPLAY results, %0d with wake FILL, %0d other loads given DATA meanwhile (%s)",
               cycle_count - core.load_first_issue[op.dseq], core.load_replay_count[op.dseq],
               core.load_fill_replays[op.dseq],
               core.load_data_results - core.load_data_first[op.dseq], op.describe());
      break;
    end
    $display("MEASURE: longest store wait %0d cycles from commit to completion (SSN %h, completed at cycle %0d)",
             core.store_wait_max, core.store_wait_ssn, core.store_wait_at);
    $display("MEASURE: longest commit stall %0d cycles (%s)", core.commit_stall_max,
             core.commit_stall_at);
    $display("MEASURE: longest ReadShared fill from last beat to fill wake %0d cycles, %0d lines installed ahead (%s), %0d fills timed",
             fill_wait_max[0], fill_wait_passed[0], fill_wait_at[0], fills_timed[0]);
    $display("MEASURE: longest ownership fill from last beat to fill wake %0d cycles, %0d lines installed ahead (%s), %0d fills timed",
             fill_wait_max[1], fill_wait_passed[1], fill_wait_at[1], fills_timed[1]);
    $display("MEASURE: longest drain-lane ownership fill from last beat to fill wake %0d cycles, %0d lines installed ahead (%s), %0d fills timed",
             fill_wait_max[2], fill_wait_passed[2], fill_wait_at[2], fills_timed[2]);
    $display("MEASURE: writeback buffer full in %0d cycles, %0d Writebacks, %0d ownership requests (%0d for committed stores), %0d fill wakes, %0d REPLAY results with wake NOW, %0d with wake MSHR",
             wbb_full_cycles, writebacks_taken, owner_requests, drain_requests, fill_wakes_seen,
             core.replays_by_wake[`BSK_WAKE_NOW], core.replays_by_wake[`BSK_WAKE_MSHR]);
    if (l2.chase_wait != 0)
      $display("MEASURE: chased fills %0d with a partner of their set behind them, %0d alone",
               l2.chase_pairs, l2.chase_alone);
    $display("MEASURE: no bound on these waits is stated, so only the watchdog fails the test");
  endfunction

  function automatic longint counter(int index);
    int addr = int'(`BSK_CSR_CNT_BASE) + index;
    if (!core.csr_value.exists(addr)) return -1;
    return longint'(core.csr_value[addr]);
  endfunction

  // Print the verdict of a target and remember a miss
  string missed_targets[$];
  function automatic void judge_target(string target, bit met);
    $display("MEASURE: target %s: %s", target, met ? "PASS" : "MISS");
    if (!met) missed_targets.push_back(target);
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

`ifndef BSK_GLS
  // Count split lookups whose first part misses or faults at the walk while the second hits
  logic [2:0] first_unanswered;
  longint split_first_waits[2] = '{0, 0};
  always @(posedge clk) begin
    if (!rst_n) begin
      first_unanswered <= '0;
    end else begin
      first_unanswered <= dut.u_dtlb.u_wait.s2_first_reg & dut.u_dtlb.s2_valid_reg &
          (dut.u_dtlb.lk_miss | (dut.u_dtlb.wait_fault & ~dut.u_dtlb.lk_any_hit));
      split_first_waits[0] <= split_first_waits[0] + longint'($countones(
          first_unanswered[1:0] & dut.u_dtlb.u_wait.s2_part2_reg[1:0] & dut.u_dtlb.lk_hit[1:0]));
      split_first_waits[1] <= split_first_waits[1] + longint'(
          first_unanswered[2] && dut.u_dtlb.u_wait.s2_part2_reg[2] && dut.u_dtlb.lk_hit[2]);
    end
  end
`endif

  // Figures against the targets of the specification
  task automatic report_measures(longint start_cycle, longint start_loads, longint start_stores,
                                 longint end_cycle, longint end_loads, longint end_stores);
    longint cycles = end_cycle - start_cycle;
    longint loads = end_loads - start_loads;
    longint stores = end_stores - start_stores;
    real loads_rate;
    real stores_rate;
    longint reexec;
    real percent;

    if (knobs.stream && end_cycle > start_cycle) begin
      loads_rate  = real'(loads) / real'(cycles);
      stores_rate = real'(stores) / real'(cycles);
      $display("MEASURE: window of %0d cycles, %0d loads and %0d stores committed", cycles, loads,
               stores);
      case (knobs.name)
        "stream_store": begin
          $display("MEASURE: throughput_store stores_per_cycle %0.3f", stores_rate);
          judge_target("1 store per cycle", stores >= cycles);
        end
        "miss_stream", "miss_stream_dirty": begin
          int fills = load_fill_cycles.size();
          int first_line = fills * 4 / 10;
          int last_line = fills * 9 / 10;
          longint lines = longint'(last_line) - longint'(first_line);
          longint fill_cycles = 0;
          real lines_rate = 0.0;

          // Rate the stream by line fills between its 40% and 90% lines
          // Committed loads overstate the stream when commit catches up on a
          // backlog of loads that already hold their data, so they are only
          // printed beside it.
          if (fills > 0) fill_cycles = load_fill_cycles[last_line] - load_fill_cycles[first_line];
          if (fill_cycles > 0) lines_rate = real'(lines) / real'(fill_cycles);
          $display("MEASURE: fill window of %0d cycles, %0d lines filled from line %0d to line %0d of %0d ReadShared lines (%0d loads)",
                   fill_cycles, lines, first_line, last_line, fills, total_loads_measured);
          $display("MEASURE: %s lines_per_cycle %0.3f", knobs.name, lines_rate);
          $display("MEASURE: %s committed_loads_per_cycle %0.3f", knobs.name, loads_rate);
          if (longint'(fills) < total_loads_measured)
            tb_fail($sformatf("%0d ReadShared lines filled for %0d loads that each open a line",
                              fills, total_loads_measured));
          if (fill_cycles <= 0) tb_fail("the fill window of the miss stream never opened");
          if (knobs.name == "miss_stream_dirty") begin
            // Bound the dirty stream by the response channel and the buffer
            // Each line takes two Data beats and a WritebackAck on the response
            // channel, and holds a buffer entry for the mean holding time.
            real holding = window_writebacks == 0 ? 0.0 :
                real'(window_wbb_busy) / real'(window_writebacks);
            real buffer_bound = holding == 0.0 ? 0.0 : real'(`BSK_WBB_N) / holding;
            $display("MEASURE: bounds beside the target: response channel %0.3f, writeback buffer %0.3f (%0d entries held %0.1f cycles)",
                     1.0 / 3.0, buffer_bound, `BSK_WBB_N, holding);
          end
          judge_target("1 line per 2 response beats", 2 * lines >= fill_cycles);
          $display("MEASURE: Writebacks in the window %0d", window_writebacks);
          $display("MEASURE: loads re-executed in the window %0d of %0d committed", window_reexec,
                   loads);
        end
        "stream_table": begin
          $display("MEASURE: throughput_table loads_per_cycle %0.3f stores_per_cycle %0.3f",
                   loads_rate, stores_rate);
          judge_target("2 loads and 1 store per cycle", loads >= 2 * cycles && stores >= cycles);
          $display("MEASURE: loads replayed for a bank or set change %0d, for an MSHR %0d",
                   window_replays[`BSK_WAKE_NOW], window_replays[`BSK_WAKE_MSHR]);
          $display("MEASURE: store stream waited %0d cycles on store address, %0d on store data, %0d on dispatch",
                   window_sta_waits, window_std_waits, window_disp_waits);
        end
        default: begin
          if (knobs.random_lines) begin
            // The aliasing stream is not held to the all-hit target
            $display("MEASURE: throughput_random loads_per_cycle %0.3f stores_per_cycle %0.3f, reported beside the target",
                     loads_rate, stores_rate);
          end else begin
            $display("MEASURE: throughput_stream loads_per_cycle %0.3f stores_per_cycle %0.3f",
                     loads_rate, stores_rate);
            judge_target("2 loads and 1 store per cycle", loads >= 2 * cycles && stores >= cycles);
          end
        end
      endcase
      $display("MEASURE: loads that lost their data bank in the window %0d", bank_conflicts);
      $display("MEASURE: in the window: L1 misses %0d, replays NOW %0d STORE %0d COMPLETE %0d FILL %0d MSHR %0d",
               window_misses, window_replays[`BSK_WAKE_NOW], window_replays[`BSK_WAKE_STORE],
               window_replays[`BSK_WAKE_COMPLETE], window_replays[`BSK_WAKE_FILL],
               window_replays[`BSK_WAKE_MSHR]);
    end else if (knobs.stream) begin
      tb_fail("the throughput window of the stream never closed");
    end

    if (knobs.name == "load_to_use") begin
      longint best = -1;
      foreach (core.hit_latency[i]) begin
        if (best < 0 || core.hit_latency[i] < best) best = core.hit_latency[i];
      end
      $display("MEASURE: load_to_use_cycles %0d", best);
      judge_target("4 cycles", best > 0 && best <= 4);
    end

    // The stress program is not one of the aliasing-heavy programs of the target
    reexec = counter(2);
    if (knobs.name == "alias") begin
      longint committed = counter(0);
      percent = committed <= 0 ? 0.0 : 100.0 * real'(reexec) / real'(committed);
      $display("MEASURE: reexec_rate cnt_load %0d cnt_rexe %0d %0.2f%%, reported beside the target",
               committed, reexec, percent);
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

      // Keep random agents off the reserved lines
      // A random write between the LR's fill and its commit clears the
      // reservation, so the round's own snoop finds nothing to hold.
      "snoop_hold":
      foreach (core.source.atomics.steal_lines[round])
        l2.agent_avoid_sets[core.source.atomics.steal_lines[round][11:6]] = 1'b1;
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

  // Eviction ordering rounds
  localparam longint OrderRoundLimit = 20000;

  function automatic longint order_event(int kind, logic [47:0] line, longint after);
    foreach (order_log_kind[i]) begin
      if (order_log_kind[i] == kind && order_log_line[i] == line && order_log_cycle[i] > after)
        return order_log_cycle[i];
    end
    return -1;
  endfunction

  // Correct-path copy of an operation in the window
  function automatic bsk_tb_op order_op(int prog);
    foreach (core.window[i])
    if (core.window[i].prog == prog && !core.window[i].wrong_path) return core.window[i];
    return null;
  endfunction

  task automatic order_step(bsk_order_round round, longint start, string what);
    step();
    if (cycle_count - start > OrderRoundLimit)
      tb_fail($sformatf("ordering round at line %h (%s, %s) stalled: %s", round.line, round.kind,
                        round.shape(), what));
  endtask

  // The line has left the L1: its Writeback is in for a dirty line, the L1's
  // line event was seen for a clean one, and the snoop round acts on whichever
  // comes first while the Writeback is still on its way. The line event is
  // taken rather than the SSBF row write, so that a round goes on to the
  // other agent's write when an eviction writes no row.
  function automatic longint order_left(bsk_order_round round);
    longint row = order_event(OrderLineEvent, round.line, round.read_at);
    longint shown = order_event(OrderWritebackShown, round.line, round.read_at);
    longint done = order_event(OrderWritebackDone, round.line, round.read_at);
    if (round.kind == "wb_snoop") begin
      if (row >= 0 && (shown < 0 || row <= shown)) return row;
      return shown;
    end
    return round.dirty ? done : row;
  endfunction

  task automatic run_order_rounds();
    bsk_mem_pkg::bsk_l2_config l2 = bsk_mem_pkg::l2_config();
    foreach (modes.order_rounds[index]) begin
      bsk_order_round round = modes.order_rounds[index];
      longint start = cycle_count;
      bsk_tb_op op;

      // Let the warm-up stores complete and every mode change and flush end
      while (!(prog_committed(round.warm_last) && core.ssn_complete == core.ssn_verify &&
               modes.busy == null && modes.flushing.size() == 0))
        order_step(round, start, "warm-up");
      core.gate_open = round.gate + 1;
      $display("[tb] cycle %0d: ordering round %0d, %s %s, line %h", cycle_count, index,
               round.kind, round.shape(), round.line);

      // The LR commits, or the younger load reads the line
      if (round.resv) begin
        while (!prog_committed(round.lr_prog)) order_step(round, start, "LR commit");
      end else begin
        do begin
          order_step(round, start, "first value of the younger load");
          op = order_op(round.load_prog);
        end while (op == null || !op.have_value);
        round.first_value = op.value;
      end
      round.read_at = cycle_count;

      // A forwarding round notes whether the value came before the store
      // completed, then lets the store's bytes reach the line before it leaves
      if (round.store_prog >= 0) begin
        bsk_tb_op store = order_op(round.store_prog);
        if (store == null) tb_fail($sformatf("ordering round %0d lost its store", index));
        round.forwarded = round.first_value == round.store_value &&
            ssn_before(core.ssn_complete, store.ssn);
        while (ssn_before(core.ssn_complete, store.ssn))
          order_step(round, start, "completion of the store");
      end
      core.gate_open = round.gate + 2;

      // The line leaves the L1
      while (order_left(round) < 0) order_step(round, start, "the line never left the L1");
      round.left_at = order_left(round);

      // The other agent writes the line, then the flag
      round.data_value = {$urandom(), $urandom()};
      round.data_issued = cycle_count;
      l2.agent_write(48'(round.va), round.data_value, 8'hFF);
      wait_agents("write of the line that left");
      round.data_written = cycle_count;
      if (!round.resv && !round.corr) begin
        round.flag_value = {$urandom(), $urandom()};
        l2.agent_write(48'(round.flag_va), round.flag_value, 8'hFF);
        wait_agents("write of the flag");
        round.flag_written = cycle_count;
      end
      $display("[tb] cycle %0d: ordering round %0d, read at %0d, left at %0d, written at %0d",
               cycle_count, index, round.read_at, round.left_at, round.data_written);

      // Release the rest of the round and wait for its last operation
      core.gate_open = round.gate + 3;
      while (!prog_committed(round.resv ? round.sc_prog + 1 : round.load_prog))
        order_step(round, start, "commit of the round");
      round.done_at = cycle_count;
      round.snoop_at = order_event(OrderSnoopTaken, round.line, round.data_issued);
      round.wb_done_at = order_event(OrderWritebackDone, round.line, round.read_at);
      round.request_at = order_event(OrderRequest, round.line, round.data_issued);
      round.event_at = order_event(OrderLineEvent, round.line, round.read_at);
      round.row_at = order_event(OrderRowWrite, round.line, round.event_at - 2);
    end
  endtask

  // AMO slot test: release the load behind the AMO once the store that shares
  // the AMO's SQ slot holds its address and data, then the probe load once the
  // AMO's checkpoint has retired and the store buffer has had time to drain
  localparam longint SlotStepLimit = 20000;
  localparam int SlotDrainCycles = 1000;
  ssn_t slot_amo_ssn;
  ssn_t slot_store_ssn;

  task automatic slot_step(longint start, string what);
    step();
    if (cycle_count - start > SlotStepLimit) tb_fail({"AMO slot test stalled: ", what});
  endtask

  task automatic run_amo_slot();
    longint start = cycle_count;
    bsk_tb_op store;
    while (!prog_committed(modes.slot_amo_prog)) slot_step(start, "commit of the AMO");
    slot_amo_ssn = core.committed_ssn[modes.slot_amo_prog];
    $display("[tb] cycle %0d: AMO slot, AMO prog %0d committed with SSN %h", cycle_count,
             modes.slot_amo_prog, slot_amo_ssn);

    // Wait for the store in the AMO's slot
    do begin
      slot_step(start, "address and data of the store in the AMO's slot");
      store = order_op(modes.slot_store_prog);
    end while (store == null || !store.sta_sent || !store.std_sent);
    slot_store_ssn = store.ssn;
    if (slot_store_ssn != slot_amo_ssn + ssn_t'(`BSK_SQ_N))
      tb_fail($sformatf("AMO slot: store SSN %h does not share the slot of AMO SSN %h",
                        slot_store_ssn, slot_amo_ssn));
    repeat (20) step();
    core.gate_open = 1;
    $display("[tb] cycle %0d: AMO slot, store prog %0d SSN %h in the slot, load released",
             cycle_count, modes.slot_store_prog, slot_store_ssn);

    // Let the AMO's checkpoint retire, then probe the store's bytes
    while (core.ckpts[0].mark_prog != modes.slot_probe_prog)
      slot_step(start, "retirement of the AMO's checkpoint");
    repeat (SlotDrainCycles) step();
    core.gate_open = 2;
    $display("[tb] cycle %0d: AMO slot, checkpoint retired, probe load released", cycle_count);
    while (!prog_committed(modes.slot_probe_prog)) slot_step(start, "commit of the probe load");
  endtask

  // Each round against the memory model, and each kind and shape reached
  function automatic void order_checks();
    int rounds[string];
    int reached[string];
    int resv_rounds = 0;
    int store_rounds = 0;
    int forwarded = 0;
    int line_events = 0;
    int rowless_events = 0;
    foreach (modes.order_rounds[index]) begin
      bsk_order_round round = modes.order_rounds[index];
      string name = {round.kind, " ", round.shape()};
      bit hit;
      if (!rounds.exists(name)) begin
        rounds[name]  = 0;
        reached[name] = 0;
      end
      rounds[name]++;
      if (round.resv) begin
        resv_rounds++;

        // The LR committed, its line left, was written and was fetched again
        // before the SC
        hit = round.left_at > round.read_at && round.data_written > round.left_at &&
            round.request_at > round.data_issued && round.request_at < round.done_at;
        $display("[tb] ordering round %0d (%s): LR committed at %0d, line left at %0d, written at %0d, fetched again at %0d, SC committed by %0d",
                 index, name, round.read_at, round.left_at, round.data_written, round.request_at,
                 round.done_at);
      end else begin
        logic [63:0] value = core.committed_value[round.load_prog];
        logic [63:0] newer;
        bit newer_seen;
        if (round.corr) newer = core.committed_value[round.older_prog];
        else newer = core.committed_value[round.flag_prog];
        newer_seen = round.corr ? newer == round.data_value : newer == round.flag_value;

        // Memory ordering: an older load that saw the write binds the younger one
        if (newer_seen && value != round.data_value)
          tb_fail($sformatf(
                  "ordering round %0d (%s): the older load committed %h, written after the line at %0d, but the younger load of %h committed the stale %h instead of %h",
                  index, name, newer, round.data_written, round.va, value, round.data_value));
        hit = newer_seen && round.first_value != round.data_value &&
            round.left_at > round.read_at && round.data_written >= round.left_at;
        if (round.store_prog >= 0) begin
          store_rounds++;
          forwarded += int'(hit && round.forwarded);
        end
        if (round.kind == "wb_snoop")
          hit = hit && round.snoop_at >= 0 && round.wb_done_at >= 0 &&
              round.snoop_at <= round.wb_done_at;
        $display("[tb] ordering round %0d (%s): first value %h at %0d, line left at %0d, written at %0d, older load %h, younger load committed %h, snoop %0d, Writeback in at %0d",
                 index, name, round.first_value, round.read_at, round.left_at,
                 round.data_written, newer, value, round.snoop_at, round.wb_done_at);
      end
      reached[name] += int'(hit);

      // Every eviction of a line that an uncommitted load read writes its SSBF row
      if (!round.resv && round.event_at >= 0 &&
          (round.row_at < 0 || round.row_at > round.event_at + 2))
        tb_fail($sformatf(
                "ordering round %0d (%s): line %h left the L1 at %0d while the load that read it at %0d was uncommitted, and its SSBF row was not written",
                index, name, round.line, round.event_at, round.read_at));
    end
    // Count the line events of the region that wrote no SSBF row
    foreach (order_log_kind[i]) begin
      if (order_log_kind[i] == OrderLineEvent) begin
        line_events++;
        if (order_event(OrderRowWrite, order_log_line[i], order_log_cycle[i] - 3) < 0 ||
            order_event(OrderRowWrite, order_log_line[i], order_log_cycle[i] - 3) >
            order_log_cycle[i] + 2)
          rowless_events++;
      end
    end
    $display("[tb] covers: ordering line events %0d, of them without an SSBF row write %0d",
             line_events, rowless_events);
    foreach (rounds[name]) begin
      $display("[tb] covers: ordering %s reached in %0d of %0d rounds", name, reached[name],
               rounds[name]);
      if (reached[name] == 0) tb_fail({"no ordering round reached ", name});
    end
    if (store_rounds != 0) begin
      $display("[tb] covers: ordering loads forwarded from their store %0d of %0d rounds", forwarded,
               store_rounds);
      if (forwarded == 0) tb_fail("no younger load of an ordering round forwarded from its store");
    end
    if (resv_rounds != 0 && (modes.sc_fail_expected.size() != 0 ||
                             modes.sc_failed_as_expected != longint'(resv_rounds)))
      tb_fail($sformatf("%0d of %0d SCs after an eviction of the reserved line failed",
                        modes.sc_failed_as_expected, resv_rounds));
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
        if (core.source.atomics.traps_expected >= 0) expected = core.source.atomics.traps_expected;
        $display("[tb] covers: %0d traps of %0d faulting accesses, woken loads held %0d cycles",
                 core.traps, expected, knobs.wake_hold);
        if (core.traps != expected)
          tb_fail($sformatf("%0d traps, every one of the %0d faulting accesses must trap",
                            core.traps, expected));
        if (core.traps_second_part != core.source.atomics.second_part_expected)
          tb_fail($sformatf("%0d traps in a second part, %0d expected", core.traps_second_part,
                            core.source.atomics.second_part_expected));
        if ($test$plusargs("split_io")) begin
          int missed = core.source.atomics.io_report();
          if (missed != 0)
            tb_fail($sformatf("%0d shapes or contexts of the split I/O test not reached in full",
                              missed));
        end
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
    $display("[tb] covers: loads issued in a rollback cycle %0d, rollback cycles with s_disp_ready low %0d of %0d",
             core.rollback_cycle_issues, core.rollback_cycles_not_ready, core.rollbacks);
    if (core.keep_squashed_pct != 0) begin
      $display("[tb] covers: rollbacks over a refused issue %0d, squashed issues taken after their rollback: loads %0d, store addresses %0d",
               core.kept_rollbacks, core.kept_loads_taken, core.kept_stas_taken);
      if (core.kept_loads_taken + core.kept_stas_taken == 0)
        tb_fail("no squashed issue was taken after its rollback");
    end
    if (core.keep_std_pct != 0) begin
      $display("[tb] covers: squashed store data taken after its rollback %0d, SSN dispatched again in the next cycle %0d, rollbacks over owed data %0d",
               core.kept_stds_taken, core.kept_std_meets, core.keep_std_rollbacks);
      if (core.kept_stds_taken == 0) tb_fail("no squashed store data was taken after its rollback");
      if (core.keep_std_next && core.kept_std_meets == 0)
        tb_fail("no SSN was dispatched again in the cycle after its squashed data was taken");
    end
    if (core.rollback_split_pct != 0) begin
      $display("[tb] covers: rollbacks behind a split access %0d", core.split_rollbacks);
      if (core.split_rollbacks == 0) tb_fail("no rollback came behind a split access");
    end
    if (core.double_rollback_same) begin
      $display("[tb] covers: rollbacks to the checkpoint of a rollback in the cycle before %0d",
               core.same_rollback_pairs);
      if (core.same_rollback_pairs == 0)
        tb_fail("no two rollbacks to one checkpoint came in consecutive cycles");
    end
    if (reset_random != 0) begin
      $display("[tb] covers: random resets %0d of %0d", reset_random_done, reset_random);
      if (reset_random_done == 0) tb_fail("no random reset was made");
    end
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
    // Translation pressure: placed rollbacks, held walks and page-crossing accesses
    if (knobs.vm_mode != 0) begin
      bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
      $display("[tb] covers: walks %0d, held %0d, rollbacks at walker replies %0d, squashes of translations in flight %0d (%0d page-crossing)",
               walker.walks, walker.held_walks, core.walk_rollbacks, core.tlb_squashes,
               core.tlb_squashes_cross);
      $display("[tb] covers: page-crossing loads committed %0d, stores committed %0d, traps %0d",
               core.cross_loads_committed, core.cross_stores_committed, core.cross_traps);
      if (core.walk_rollback_pct != 0 && core.walk_rollbacks == 0)
        tb_fail("no rollback met a walker reply");
      if (core.tlb_squash_permille != 0 && core.tlb_squashes == 0)
        tb_fail("no rollback squashed a translation in flight");
      if (walker.hold_pct != 0 && walker.held_walks == 0) tb_fail("no walk was held");
      if (knobs.name == "vm_split_kinds" && (core.cross_loads_committed == 0 ||
                                             core.cross_stores_committed == 0 ||
                                             core.cross_traps == 0))
        tb_fail("no page-crossing load or store committed, or none trapped");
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
`ifndef BSK_GLS
    if ($test$plusargs("cross_first")) begin
      $display("[tb] covers: split loads with an unanswered first part and a hit %0d, stores %0d",
               split_first_waits[0], split_first_waits[1]);
      if (split_first_waits[0] == 0 || split_first_waits[1] == 0)
        tb_fail("no split load or store met an unanswered first part and a second part hit");
    end
`endif
    if ($test$plusargs("vm_device_misalign")) begin
      $display("[tb] covers: misaligned device stores trapped %0d", core.device_misalign_traps);
      if (core.device_misalign_traps == 0) tb_fail("no misaligned device store trapped");
    end
    if ($test$plusargs("vm_pma_gap")) begin
      $display("[tb] covers: access faults in the PMA gap %0d", core.pma_gap_traps);
      if (core.pma_gap_traps == 0) tb_fail("no access to the page outside the PMA table trapped");
    end
    if ($test$plusargs("vm_walk_reserved")) begin
      $display("[tb] covers: access faults on the page with the reserved walk answer %0d",
               core.walk_reserved_traps);
      if (core.walk_reserved_traps == 0)
        tb_fail("no access to the page with the reserved walk answer trapped");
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
    if (knobs.name == "order_evict") order_checks();
    if (knobs.name == "order_random") order_random_checks();
    if (knobs.resets != 0) reset_checks();

    // A dropped store sets BUS_ERROR, which holds m_err_irq until written with 1
    if (knobs.err_store_pct != 0) begin
      csr_read_now(`BSK_CSR_STATUS, status);
      $display("[tb] cycle %0d: status %h, m_err_irq %0d, %0d stores dropped", cycle_count, status,
               core_if.m_err_irq, model.stores_dropped);
      if (model.stores_dropped == 0) tb_fail("no store was dropped on an ownership error");

      // A reset clears BUS_ERROR, so only a store dropped after the last one must show
      if (model.stores_dropped > dropped_at_reset && (!status[34] || !core_if.m_err_irq))
        tb_fail("BUS_ERROR or m_err_irq low after a dropped store");
      core.csr_write(`BSK_CSR_STATUS, 64'(status[31:0]) | (64'd1 << 34));
      wait_csr();
      csr_read_now(`BSK_CSR_STATUS, status);
      if (status[34] || core_if.m_err_irq) tb_fail("BUS_ERROR not cleared by a write of 1");
    end
    if (knobs.err_load_pct != 0 && core.traps == 0) tb_fail("no load faulted on an L2 error");
  endtask

  // Store-set predictor test
  localparam logic [47:0] SetsBase = 48'h8040_0000;
  localparam int SetsWaitLimit = 5000;
  localparam int SetsDrainLimit = 200000;
  localparam int SetsDecayPeriod = 8192;

  // One load result of a watched operation
  typedef struct {
    longint cycle;
    logic [1:0] status;
    logic [2:0] wake;
    ssn_t arg;
    logic [63:0] data;
    ssn_t complete;
  } sets_result_t;

  int sets_gate;
  logic [63:0] sets_value[longint];
  bit sets_watched[int];
  bit sets_pred_seen[int];
  bit sets_pred_hit[int];
  ssn_t sets_pred_ssn[int];
  ssn_t sets_store_ssn[int];
  ssn_t sets_older[int];
  sets_result_t sets_results[int][$];
  longint sets_flush_loads;
  int sets_checks;

  // PCs of the test: loads L1 to L7, the blocking load, two filler loads, and
  // stores S1 to S7 and an unrelated store
  localparam logic [63:0] PcL1 = 64'h9000;
  localparam logic [63:0] PcL2 = 64'h900C;
  localparam logic [63:0] PcL4 = 64'h9008;
  localparam logic [63:0] PcL5 = 64'h9010;
  localparam logic [63:0] PcL6 = 64'h9018;
  localparam logic [63:0] PcL7 = 64'h9004;
  localparam logic [63:0] PcBlock = 64'h9050;
  localparam logic [63:0] PcFill0 = 64'h9040;
  localparam logic [63:0] PcFill1 = 64'h9044;
  localparam logic [63:0] PcS1 = 64'h9100;
  localparam logic [63:0] PcS3 = 64'h9104;
  localparam logic [63:0] PcS4 = 64'h9108;
  localparam logic [63:0] PcS5 = 64'h910C;
  localparam logic [63:0] PcS6 = 64'h9110;
  localparam logic [63:0] PcS7 = 64'h9114;
  localparam logic [63:0] PcOther = 64'h9180;

  // Folds of PC[16:1] as the predictor takes them
  function automatic int sets_load_index(logic [63:0] pc);
    logic [15:0] h = pc[16:1];
    return int'(h[8:0] ^ 9'(h[15:9]));
  endfunction

  function automatic int sets_store_index(logic [63:0] pc);
    logic [15:0] h = pc[16:1];
    return int'(h[6:0] ^ h[13:7] ^ 7'(h[15:14]));
  endfunction

  function automatic int sets_new_id(logic [63:0] pc);
    logic [15:0] h = pc[16:1];
    return int'(h[5:0] ^ h[11:6] ^ 6'(h[15:12]));
  endfunction

  // Training lines, scratch lines that only stores write, filler lines and the blocking line
  function automatic logic [63:0] sets_line(int index);
    return {16'd0, SetsBase} + 64'(64 * index);
  endfunction

  function automatic logic [63:0] sets_scratch(int index);
    return {16'd0, SetsBase} + 64'h1000 + 64'(64 * (index % 32));
  endfunction

  function automatic logic [63:0] sets_filler(int index);
    return {16'd0, SetsBase} + 64'h2000 + 64'(64 * (index % 8));
  endfunction

  function automatic logic [63:0] sets_block_line();
    return {16'd0, SetsBase} + 64'h3000;
  endfunction

  function automatic void sets_fail(string msg);
    tb_fail({"pred_sets: ", msg});
  endfunction

  // Append one doubleword access to the program
  function automatic int sets_op(bit store, logic [63:0] va, logic [63:0] pc, int gate,
                                 logic [63:0] data = 0);
    bsk_tb_op op = new();
    op.prog = core.source.ops.size();
    core.source.fill(op, store, 3, va);
    op.pc = pc;
    op.gate = gate;
    if (store) begin
      op.data = data;
      sets_value[longint'(va)] = data;
    end
    core.source.ops.push_back(op);
    sets_watched[op.prog] = 1;
    return op.prog;
  endfunction

  // Record predictions, store SSNs and results of the watched operations
  function automatic void sets_watch();
    foreach (core.window[i]) begin
      bsk_tb_op op = core.window[i];
      if (op.wrong_path || op.silent || !sets_watched.exists(op.prog)) continue;
      if (op.takes_sq() && !sets_store_ssn.exists(op.prog)) sets_store_ssn[op.prog] = op.ssn;
      if (op.is_load() && !sets_pred_seen.exists(op.prog) && op.state != OP_WAIT_PRED) begin
        sets_pred_seen[op.prog] = 1;
        sets_pred_hit[op.prog]  = op.pred_hit;
        sets_pred_ssn[op.prog]  = op.pred_ssn;
        sets_older[op.prog]     = op.ssn_older;
      end
    end
    for (int pipe = 0; pipe < 2; pipe++) begin
      if (!core_if.m_ldr_valid[pipe]) continue;
      for (int i = core.window.size() - 1; i >= 0; i--) begin
        bsk_tb_op op = core.window[i];
        if (op.is_load() && !op.silent && !op.wrong_path && !op.committed &&
            op.lq_ptr[7:0] == core_if.m_ldr_lq_idx[8*pipe+:8]) begin
          sets_result_t result;
          result.cycle = cycle_count;
          result.status = core_if.m_ldr_status[2*pipe+:2];
          result.wake = core_if.m_ldr_wake[3*pipe+:3];
          result.arg = core_if.m_ldr_wake_arg[SsnW*pipe+:SsnW];
          result.data = core_if.m_ldr_data[64*pipe+:64];
          result.complete = core_if.m_cmt_ssn_complete;
          if (sets_watched.exists(op.prog)) sets_results[op.prog].push_back(result);
          break;
        end
      end
    end
  endfunction

  // Step through one process of its own. Verilator inlines every task call,
  // and a step at each wait of the test made the build too large to compile.
  bit sets_step_request;

  initial begin : sets_stepper
    forever begin
      wait (sets_step_request);
      step();
      sets_watch();
      sets_step_request = 0;
    end
  end

  task automatic sets_step();
    sets_step_request = 1;
    wait (!sets_step_request);
  endtask

  task automatic sets_csr_read(logic [11:0] addr, output logic [63:0] value);
    core.csr_read(addr);
    while (!core.csr_idle()) sets_step();
    value = core.csr_done[$].rdata;
  endtask

  // Let the program run up to its end and open a gate
  task automatic sets_open(int gate);
    knobs.ops = core.source.ops.size();
    core.gate_open = gate;
  endtask

  task automatic sets_wait_pred(int prog);
    int waited = 0;
    while (!sets_pred_seen.exists(prog)) begin
      sets_step();
      if (++waited > SetsWaitLimit) sets_fail($sformatf("no prediction for prog %0d", prog));
    end
  endtask

  task automatic sets_wait_broadcast(int prog);
    int waited = 0;
    while (!sets_store_ssn.exists(prog) || !core.st_bcast.exists(sets_store_ssn[prog])) begin
      sets_step();
      if (++waited > SetsWaitLimit) sets_fail($sformatf("store prog %0d never broadcast", prog));
    end
  endtask

  task automatic sets_wait_result(int prog, int count = 1);
    int waited = 0;
    while (!sets_results.exists(prog) || sets_results[prog].size() < count) begin
      sets_step();
      if (++waited > SetsWaitLimit) sets_fail($sformatf("no result %0d for prog %0d", count, prog));
    end
  endtask

  // Wait for a DATA result, taking replays for other reasons on the way
  task automatic sets_wait_data(int prog);
    int waited = 0;
    forever begin
      if (sets_results.exists(prog))
        foreach (sets_results[prog][i]) if (sets_results[prog][i].status == `BSK_RES_DATA) return;
      sets_step();
      if (++waited > SetsWaitLimit) sets_fail($sformatf("no DATA result for prog %0d", prog));
    end
  endtask

  // Run until everything released has committed and every store has completed
  task automatic sets_drain();
    int waited = 0;
    int held = 0;
    while (!(core.program_done() && !core.group_driven && core.lq_commit == core.lq_tail &&
             core.ssn_verify == core.ssn_disp && core.ssn_complete == core.ssn_verify)) begin
      sets_step();
      if (++waited > SetsDrainLimit) sets_fail("the program did not drain");

      // Open a checkpoint once everything has committed. With DSC off the last
      // stores complete only when their checkpoint retires.
      if (core.program_done() && core.lq_commit == core.lq_tail &&
          core.ssn_verify == core.ssn_disp && ++held == 50)
        core.marker_request = 1;
    end
    repeat (8) sets_step();
  endtask

  task automatic sets_counts(output longint reexec, output longint misses, output longint delays);
    logic [63:0] value;
    sets_csr_read(`BSK_CSR_CNT_BASE + 12'd2, value);
    reexec = longint'(value);
    sets_csr_read(`BSK_CSR_CNT_BASE + 12'd5, value);
    misses = longint'(value);
    sets_csr_read(CsrCntDlay, value);
    delays = longint'(value);
  endtask

  task automatic sets_mode(logic [63:0] value, string what);
    core.csr_write(`BSK_CSR_MODE, value);
    core.marker_request = 1;
    while (!core.csr_idle()) sets_step();
    repeat (100) sets_step();
    $display("[sets] cycle %0d: mode %h (%s)", cycle_count, value, what);
  endtask

  function automatic void sets_expect_pred(int load, int store, string what);
    sets_checks++;
    if (!sets_pred_seen.exists(load)) begin
      sets_fail($sformatf("%s: no prediction recorded for prog %0d", what, load));
      return;
    end
    if (store < 0) begin
      if (sets_pred_hit[load])
        sets_fail($sformatf("%s: prog %0d predicted SSN %h, expected no hit", what, load,
                            sets_pred_ssn[load]));
    end else if (!sets_pred_hit[load] || sets_pred_ssn[load] != sets_store_ssn[store]) begin
      sets_fail($sformatf("%s: prog %0d predicts hit %0d SSN %h, expected store prog %0d SSN %h",
                          what, load, sets_pred_hit[load], sets_pred_ssn[load], store,
                          sets_store_ssn[store]));
    end
    $display("[sets] cycle %0d: %s: prog %0d hit %0d SSN %h", cycle_count, what, load,
             sets_pred_hit[load], sets_pred_ssn[load]);
  endfunction

  function automatic void sets_expect_first(int prog, logic [1:0] status, logic [2:0] wake,
                                            ssn_t arg, string what);
    sets_result_t first;
    sets_checks++;
    if (!sets_results.exists(prog) || sets_results[prog].size() == 0) begin
      sets_fail($sformatf("%s: no result for prog %0d", what, prog));
      return;
    end
    first = sets_results[prog][0];
    if (first.status != status || (status == `BSK_RES_REPLAY &&
                                   (first.wake != wake || first.arg != arg)))
      sets_fail($sformatf(
                "%s: prog %0d first result status %0d wake %0d arg %h in cycle %0d, expected status %0d wake %0d arg %h",
                what, prog, first.status, first.wake, first.arg, first.cycle, status, wake, arg));
    $display("[sets] cycle %0d: %s: prog %0d first result status %0d wake %0d arg %h", cycle_count,
             what, prog, first.status, first.wake, first.arg);
  endfunction

  function automatic void sets_expect_count(string name, longint start, longint finish,
                                            longint expected, string what);
    sets_checks++;
    if (finish - start != expected)
      sets_fail($sformatf("%s: %s rose by %0d, expected %0d", what, name, finish - start, expected
                ));
  endfunction

  // A load reads its line before the store to that line has its address, so
  // that the store's stamp re-executes it. The store writes the value the line
  // holds, so that the re-execution matches and no rollback follows.
  task automatic sets_train(logic [63:0] load_pc, logic [63:0] store_pc, int line, string what);
    longint rexe0, pmis0, dlay0, rexe1, pmis1, dlay1;
    int store;
    int load;
    logic [63:0] va = sets_line(line);
    sets_counts(rexe0, pmis0, dlay0);
    store = sets_op(1, va, store_pc, sets_gate + 1, sets_value[longint'(va)]);
    load = sets_op(0, va, load_pc, sets_gate);
    sets_open(sets_gate);
    sets_wait_data(load);
    sets_open(sets_gate + 1);
    sets_gate += 2;
    sets_drain();
    sets_counts(rexe1, pmis1, dlay1);
    $display("[sets] cycle %0d: %s: load pc %h re-executed on store pc %h", cycle_count, what,
             load_pc, store_pc);
    sets_expect_pred(load, -1, what);
    sets_expect_count("cnt_rexe", rexe0, rexe1, 1, what);
    sets_expect_count("cnt_dlay", dlay0, dlay1, 0, what);
  endtask

  // Stores of the given PCs to scratch lines, then loads of the given PCs, all
  // held until every load has its prediction. Returns the progs in order.
  task automatic sets_probe(logic [63:0] store_pcs[$], logic [63:0] load_pcs[$], output int progs[$]);
    progs.delete();
    foreach (store_pcs[i])
    progs.push_back(sets_op(1, sets_scratch(sets_gate + i), store_pcs[i], sets_gate + 1,
                            64'h5E75_0000 + 64'(sets_gate)));
    foreach (load_pcs[i]) progs.push_back(sets_op(0, sets_line(20 + i), load_pcs[i], sets_gate + 1));
    sets_open(sets_gate);
    foreach (load_pcs[i]) sets_wait_pred(progs[store_pcs.size()+i]);
  endtask

  task automatic sets_probe_end();
    sets_open(sets_gate + 1);
    sets_gate += 2;
    sets_drain();
  endtask

  // A load of L1 behind two stores of its set and ahead of a younger one, all
  // held behind a blocking load so that no store completes. The stores touch
  // none of the load's bytes unless covering is set. Returns the load's prog
  // and the prog of its candidate.
  task automatic sets_delay_round(string what, bit covering, bit other_store, output int load,
                                  output int candidate);
    int block;
    int first;
    int other;
    int younger;
    logic [63:0] va = sets_line(0);
    int gate = sets_gate;
    sets_gate += 3;
    block = sets_op(0, sets_block_line(), PcBlock, gate + 2);
    first = sets_op(1, sets_scratch(gate), PcS3, gate, 64'h5E75_1000 + 64'(gate));
    if (covering) candidate = sets_op(1, va, PcS1, gate, 64'h0C0F_0000 + 64'(gate));
    else candidate = sets_op(1, sets_scratch(gate + 1), PcS1, gate, 64'h5E75_2000 + 64'(gate));
    if (other_store)
      other = sets_op(1, sets_scratch(gate + 2), PcOther, gate, 64'h5E75_3000 + 64'(gate));
    load = sets_op(0, va, PcL1, gate + 1);
    younger = sets_op(1, sets_scratch(gate + 3), PcS1, gate, 64'h5E75_4000 + 64'(gate));

    // Stores in the SQ with address and data, then the load
    sets_open(gate);
    sets_wait_pred(load);
    sets_wait_broadcast(first);
    sets_wait_broadcast(candidate);
    if (other_store) sets_wait_broadcast(other);
    sets_open(gate + 1);
    sets_wait_result(load);
    repeat (30) sets_step();
    if (!ssn_before(core_if.m_cmt_ssn_complete, sets_store_ssn[first]))
      sets_fail($sformatf("%s: the blocking load did not hold the stores back", what));

    // Release the blocking load and let everything drain
    sets_open(gate + 2);
    sets_drain();
    $display("[sets] cycle %0d: %s: load prog %0d, candidate prog %0d SSN %h, younger store SSN %h",
             cycle_count, what, load, candidate, sets_store_ssn[candidate],
             sets_store_ssn[younger]);
  endtask

  // The delayed load waits for exactly its candidate and reads the L1 once
  // ssn_complete has reached it
  function automatic void sets_expect_delayed(int load, int candidate, string what);
    ssn_t p = sets_store_ssn[candidate];
    sets_expect_pred(load, candidate, what);
    sets_expect_first(load, `BSK_RES_REPLAY, `BSK_WAKE_COMPLETE, p, what);
    foreach (sets_results[load][i]) begin
      sets_result_t result = sets_results[load][i];
      if (i == 0) continue;
      if (result.status == `BSK_RES_REPLAY && result.wake == `BSK_WAKE_COMPLETE)
        sets_fail($sformatf("%s: prog %0d delayed again in cycle %0d", what, load, result.cycle));
      if (ssn_before(result.complete, p))
        sets_fail($sformatf("%s: prog %0d issued again before ssn_complete reached %h", what,
                            load, p));
    end
    if (sets_results[load][sets_results[load].size()-1].status != `BSK_RES_DATA)
      sets_fail($sformatf("%s: prog %0d ended without a DATA result", what, load));
  endfunction

  // Filler loads that hit the L1 and never meet a store, up to a count of
  // committed loads since the flush
  task automatic sets_fill_to(longint target);
    logic [63:0] value;
    longint since;
    sets_csr_read(`BSK_CSR_CNT_BASE, value);
    since = longint'(value) - sets_flush_loads;
    if (since >= target) sets_fail($sformatf("already %0d loads since the flush", since));
    $display("[sets] cycle %0d: %0d filler loads to reach %0d since the flush", cycle_count,
             target - since, target);
    for (longint i = 0; i < target - since; i++)
    void'(sets_op(0, sets_filler(int'(i)) + 64'(8 * (i % 8)), i % 2 == 0 ? PcFill0 : PcFill1,
                  0));
    sets_open(sets_gate);
    sets_drain();
    sets_csr_read(`BSK_CSR_CNT_BASE, value);
    $display("[sets] cycle %0d: %0d loads committed since the flush", cycle_count,
             longint'(value) - sets_flush_loads);
  endtask

  task automatic run_pred_sets();
    logic [63:0] load_pcs[$] = '{PcL1, PcL2, PcL4, PcL5, PcL6, PcL7, PcBlock, PcFill0, PcFill1};
    logic [63:0] store_pcs[$] = '{PcS1, PcS3, PcS4, PcS5, PcS6, PcS7, PcOther};
    logic [63:0] value;
    longint rexe0, pmis0, dlay0, rexe1, pmis1, dlay1;
    int progs[$];
    int load;
    int candidate;
    int seen[int];
    logic [63:0] mode_base = 64'(`BSK_MODE_RESET);

    // The PCs must not share a table entry
    foreach (load_pcs[i]) begin
      if (seen.exists(sets_load_index(load_pcs[i]))) sets_fail("two load PCs share an entry");
      seen[sets_load_index(load_pcs[i])] = 1;
    end
    seen.delete();
    foreach (store_pcs[i]) begin
      if (seen.exists(sets_store_index(store_pcs[i]))) sets_fail("two store PCs share an entry");
      seen[sets_store_index(store_pcs[i])] = 1;
    end
    if (!(sets_new_id(PcL4) < sets_new_id(PcL5) && sets_new_id(PcL7) < sets_new_id(PcL6)))
      sets_fail("the set ids of L4 to L7 are not ordered as the merge rounds need");
    $display("[sets] new set ids: L1 %0d, L4 %0d, L5 %0d, L6 %0d, L7 %0d", sets_new_id(PcL1),
             sets_new_id(PcL4), sets_new_id(PcL5), sets_new_id(PcL6), sets_new_id(PcL7));

    // Write every line of the test once, so that they sit in the L1 with known values
    sets_gate = 1;
    for (int i = 0; i < 32; i++) begin
      void'(sets_op(1, sets_line(i), PcOther, 0, 64'hA5A5_0000_0000_0000 + sets_line(i)));
      void'(sets_op(1, sets_scratch(i), PcOther, 0, 64'h5A5A_0000_0000_0000 + sets_scratch(i)));
    end
    for (int i = 0; i < 8; i++)
    void'(sets_op(1, sets_filler(i), PcOther, 0, 64'h3C3C_0000_0000_0000 + sets_filler(i)));
    void'(sets_op(1, sets_block_line(), PcOther, 0, 64'h7E7E_0000_0000_0000));
    sets_open(sets_gate);
    sets_drain();
    $display("[sets] cycle %0d: lines written", cycle_count);

    // A new set from two invalid entries
    sets_train(PcL1, PcS1, 0, "L1 on S1, neither valid");
    sets_probe('{PcS1}, '{PcL1}, progs);
    sets_expect_pred(progs[1], progs[0], "L1 predicts S1");
    sets_probe_end();

    // A load joins the store's set
    sets_train(PcL2, PcS1, 1, "L2 on S1, store valid");
    sets_probe('{PcS1}, '{PcL1, PcL2}, progs);
    sets_expect_pred(progs[1], progs[0], "L1 predicts S1");
    sets_expect_pred(progs[2], progs[0], "L2 predicts S1");
    sets_probe_end();

    // A store joins the load's set, and L2 sees it through the set
    sets_train(PcL1, PcS3, 2, "L1 on S3, load valid");
    sets_probe('{PcS1, PcS3}, '{PcL2}, progs);
    sets_expect_pred(progs[2], progs[1], "L2 predicts the younger S3");
    sets_probe_end();
    sets_probe('{PcS3, PcS1}, '{PcL2}, progs);
    sets_expect_pred(progs[2], progs[1], "L2 predicts the younger S1");
    sets_probe_end();

    // Two valid entries take the smaller id, here the store's. Each new set
    // gets a last-store instance first, because a confident load whose set has
    // none predicts its own ssn_older and would forward from the training store.
    sets_train(PcL4, PcS4, 3, "L4 on S4, neither valid");
    sets_train(PcL5, PcS5, 4, "L5 on S5, neither valid");
    sets_probe('{PcS4, PcS5}, '{PcL4, PcL5}, progs);
    sets_expect_pred(progs[2], progs[0], "L4 predicts S4");
    sets_expect_pred(progs[3], progs[1], "L5 predicts S5");
    sets_probe_end();
    sets_train(PcL5, PcS4, 5, "L5 on S4, both valid");
    sets_probe('{PcS5, PcS4}, '{PcL5, PcL4}, progs);
    sets_expect_pred(progs[2], progs[1], "L5 predicts S4");
    sets_expect_pred(progs[3], progs[1], "L4 predicts S4");
    sets_probe_end();
    sets_probe('{PcS4, PcS5}, '{PcL5}, progs);
    sets_expect_pred(progs[2], progs[0], "L5 predicts S4, not the younger S5");
    sets_probe_end();

    // Two valid entries take the smaller id, here the load's
    sets_train(PcL6, PcS6, 6, "L6 on S6, neither valid");
    sets_train(PcL7, PcS7, 7, "L7 on S7, neither valid");
    sets_probe('{PcS6, PcS7}, '{PcL6, PcL7}, progs);
    sets_expect_pred(progs[2], progs[0], "L6 predicts S6");
    sets_expect_pred(progs[3], progs[1], "L7 predicts S7");
    sets_probe_end();
    sets_train(PcL7, PcS6, 8, "L7 on S6, both valid");
    sets_probe('{PcS7, PcS6}, '{PcL7, PcL6}, progs);
    sets_expect_pred(progs[2], progs[1], "L7 predicts S6");
    sets_expect_pred(progs[3], -1, "L6 lost S6");
    sets_probe_end();
    sets_probe('{PcS6, PcS7}, '{PcL7}, progs);
    sets_expect_pred(progs[2], progs[1], "L7 predicts the younger S7");
    sets_probe_end();

    // A delayed load waits for exactly its candidate
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("delay", 0, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_delayed(load, candidate, "delay");
    sets_expect_count("cnt_rexe", rexe0, rexe1, 0, "delay");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 1, "delay");
    sets_expect_count("cnt_pmis", pmis0, pmis1, 0, "delay");

    // A covering candidate forwards
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("forward", 1, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_pred(load, candidate, "forward");
    sets_expect_first(load, `BSK_RES_DATA, 0, 0, "forward");
    if (sets_results[load][0].data != sets_value[longint'(sets_line(0))])
      sets_fail($sformatf("forward: data %h, the covering store wrote %h",
                          sets_results[load][0].data, sets_value[longint'(sets_line(0))]));
    sets_expect_count("cnt_rexe", rexe0, rexe1, 0, "forward");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 0, "forward");
    sets_expect_count("cnt_pmis", pmis0, pmis1, 0, "forward");

    // Prediction off: no hit, so no delay and no forwarding
    sets_mode(mode_base | (64'd1 << `BSK_MODE_PRED_OFF), "PRED_OFF");
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("prediction off", 0, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_pred(load, -1, "prediction off");
    sets_expect_first(load, `BSK_RES_DATA, 0, 0, "prediction off");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 0, "prediction off");
    sets_expect_count("cnt_pmis", pmis0, pmis1, 0, "prediction off");
    sets_expect_count("cnt_rexe", rexe0, rexe1, 0, "prediction off");
    sets_mode(mode_base, "PRED_OFF clear");
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("prediction on again", 0, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_delayed(load, candidate, "prediction on again");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 1, "prediction on again");

    // DSC off: the load is not delayed and counts as a prediction miss
    sets_mode(mode_base | (64'd1 << `BSK_MODE_DSC_OFF), "DSC_OFF");
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("DSC off", 0, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_pred(load, candidate, "DSC off");
    sets_expect_first(load, `BSK_RES_DATA, 0, 0, "DSC off");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 0, "DSC off");
    sets_expect_count("cnt_pmis", pmis0, pmis1, 1, "DSC off");
    sets_expect_count("cnt_rexe", rexe0, rexe1, 0, "DSC off");
    sets_mode(mode_base, "DSC_OFF clear");

    // SSBD: the load waits for its ssn_older, not for its candidate
    sets_mode(mode_base | (64'd1 << `BSK_MODE_SSBD), "SSBD");
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("SSBD", 0, 1, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_pred(load, candidate, "SSBD");
    sets_expect_first(load, `BSK_RES_REPLAY, `BSK_WAKE_COMPLETE, sets_older[load],
                      "SSBD");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 0, "SSBD");
    sets_expect_count("cnt_pmis", pmis0, pmis1, 0, "SSBD");
    sets_expect_count("cnt_rexe", rexe0, rexe1, 0, "SSBD");
    sets_mode(mode_base, "SSBD clear");

    // A flush clears the sets of every PC
    sets_mode(mode_base | (64'd1 << `BSK_MODE_PRED_FLUSH), "PRED_FLUSH");
    sets_csr_read(`BSK_CSR_CNT_BASE, value);
    sets_flush_loads = longint'(value);
    sets_probe('{PcS4, PcS1, PcS6}, '{PcL1, PcL2, PcL5, PcL7}, progs);
    sets_expect_pred(progs[3], -1, "L1 after the flush");
    sets_expect_pred(progs[4], -1, "L2 after the flush");
    sets_expect_pred(progs[5], -1, "L5 after the flush");
    sets_expect_pred(progs[6], -1, "L7 after the flush");
    sets_probe_end();
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("after the flush", 0, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_pred(load, -1, "after the flush");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 0, "after the flush");

    // Decay: trained right after the flush, L1 still waits after two periods
    // and no longer waits after three, while its set stays
    sets_train(PcL1, PcS1, 9, "L1 on S1 after the flush");
    sets_fill_to(2 * SetsDecayPeriod + SetsDecayPeriod / 3);
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("two periods on", 0, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_delayed(load, candidate, "two periods on");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 1, "two periods on");
    sets_fill_to(3 * SetsDecayPeriod + SetsDecayPeriod / 6);
    sets_counts(rexe0, pmis0, dlay0);
    sets_delay_round("three periods on", 0, 0, load, candidate);
    sets_counts(rexe1, pmis1, dlay1);
    sets_expect_pred(load, candidate, "three periods on");
    sets_expect_first(load, `BSK_RES_DATA, 0, 0, "three periods on");
    sets_expect_count("cnt_dlay", dlay0, dlay1, 0, "three periods on");
    sets_expect_count("cnt_pmis", pmis0, pmis1, 1, "three periods on");
    sets_expect_count("cnt_rexe", rexe0, rexe1, 0, "three periods on");

    $display("[sets] cycle %0d: %0d checks done", cycle_count, sets_checks);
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
    if (!$value$plusargs("reset_random=%d", reset_random)) reset_random = 0;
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
    if (knobs.way_en != 0) begin
      if (base_test(test_name) != "") tb_fail("+way_en is not supported by the mode tests");
      start_hold = new();
      core.hooks = start_hold;
    end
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
      if (knobs.reset_mid || knobs.resets != 0 || reset_random != 0)
        tb_fail("+reset_mid is not supported by the mode tests");
    end

    rst_n = 1'b0;
    core.in_reset = 1;
    core.drive_idle();
    hold_reset(8);
    release_reset();
    configure_models();
    if (knobs.way_en != 0) write_way_en();
    if (knobs.name == "csr_regs") csr_register_test();
    $display("[tb] cycle %0d: traffic starts", cycle_count);
    if (knobs.name == "s1_cross") run_s1_rounds();
    if (knobs.name == "sc_stolen" || knobs.name == "amo_fwd") run_steal_rounds();
    if (knobs.name == "sfence_walk") run_sfence_rounds();
    if (knobs.name == "snoop_hold") run_hold_rounds();
    if (knobs.name == "sfence_stale") run_stale_rounds();
    if (knobs.name == "pred_sets") run_pred_sets();
    if (knobs.name == "order_evict") run_order_rounds();
    if (knobs.name == "amo_slot") run_amo_slot();

    total_loads = 0;
    for (int i = 0; i < knobs.ops; i++) total_loads += longint'(core.source.get(i).is_load());
    for (int i = 0; i < knobs.ops; i++) total_stores += longint'(core.source.get(i).is_store());
    total_progress = (total_loads > 0) ? total_loads : total_stores;
    total_loads_measured = total_loads;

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
      if (bsk_mem_pkg::l2_config().chase_wait != 0) chase_oldest_load();
      atomic_traffic();
      refetch_traffic();
      if (knobs.reset_mid && !reset_done && core.loads_committed > total_loads / 3 &&
          (!core.reset_one_cycle || (core.request_held() &&
                                     bsk_mem_pkg::l2_config().in_flight > 0))) begin
        reset_done = 1;
        if (core.reset_one_cycle)
          $display("[tb] cycle %0d: one-cycle reset on rollback request kind %0d, %0d requests and %0d writebacks open",
                   cycle_count, core_if.m_rbq_kind, bsk_mem_pkg::l2_config().in_flight, wb_open);
        reset_mid_traffic();
      end
      if (resets_done < int'(knobs.resets)) reset_under_traffic();
      if (reset_random_done < reset_random) reset_at_random();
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

    if (!knobs.reset_mid && knobs.resets == 0 && reset_random_done == 0) begin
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
    if (knobs.reset_mid && !reset_done) tb_fail("the reset in mid-traffic never came");
    if (core.now_reissue >= 0)
      $display("MEASURE: longest run of NOW replays of one load %0d (%s)", core.now_run_max,
               core.now_run_op);
    if (core.mshr_reissue >= 0) begin
      $display("MEASURE: longest run of MSHR replays of one load %0d (%s)", core.mshr_run_max,
               core.mshr_run_op);
      $display("MEASURE: longest commit stall %0d cycles (%s)", core.commit_stall_max,
               core.commit_stall_at);
    end
    report_measures(start_cycle, start_loads, start_stores, end_cycle, end_loads, end_stores);
    if (starve_test()) report_starvation();

    // Hold each aliasing program to the re-execution target on its own
    if (core.source.spike != null && core.source.spike.measure)
      judge_target("under 3% of committed loads re-executed",
                   core.source.spike.reexec_percent < 3.0);

    // Fail on a missed target
    if (missed_targets.size() != 0)
      tb_fail($sformatf("%0d targets missed, first: %s", missed_targets.size(), missed_targets[0]));
    $display("TEST PASSED");
    $finish;
  end

endmodule
